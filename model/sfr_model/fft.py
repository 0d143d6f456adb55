"""Fixed-point FFT of the specification and its floating-point twin."""

import math

import numpy as np

DATA_WIDTH = 20
TWIDDLE_FRAC = 16


def rnd(v, s):
    """Round half up and shift right arithmetically by s (v unchanged for s = 0)."""
    if s <= 0:
        return v
    if isinstance(v, np.ndarray):
        return (v + (np.int64(1) << (s - 1))) >> s
    return (v + (1 << (s - 1))) >> s


def sat(v, w):
    """Clamp v to the w-bit two's complement range."""
    lo = -(1 << (w - 1))
    hi = (1 << (w - 1)) - 1
    if isinstance(v, np.ndarray):
        return np.clip(v, lo, hi)
    return min(max(v, lo), hi)


def sat_flag(v, w):
    """Return (sat(v, w), whether any element was clamped)."""
    lo = -(1 << (w - 1))
    hi = (1 << (w - 1)) - 1
    if isinstance(v, np.ndarray):
        clipped = bool(np.any((v < lo) | (v > hi)))
        return np.clip(v, lo, hi), clipped
    return min(max(v, lo), hi), (v < lo or v > hi)


def bitrev(k, m):
    """Reverse the m low bits of k."""
    r = 0
    for _ in range(m):
        r = (r << 1) | (k & 1)
        k >>= 1
    return r


def bitrev_perm(m):
    """Positions 0..2^m-1 mapped through bitrev."""
    return np.array([bitrev(k, m) for k in range(1 << m)], dtype=np.int64)


_TWIDDLES = {}


def twiddle(L, e):
    """T(L, e) as a pair of Python ints (18-bit real and imaginary parts)."""
    key = (L, e)
    if key not in _TWIDDLES:
        angle = 2.0 * math.pi * e / L
        re = math.floor(65536.0 * math.cos(angle) + 0.5)
        im = math.floor(-65536.0 * math.sin(angle) + 0.5)
        _TWIDDLES[key] = (re, im)
    return _TWIDDLES[key]


def _twiddle_arrays(L, e):
    pairs = [twiddle(L, int(k)) for k in e]
    tr = np.array([p[0] for p in pairs], dtype=np.int64)
    ti = np.array([p[1] for p in pairs], dtype=np.int64)
    return tr, ti


def _split(x):
    """Accept a complex array or a (re, im) pair and return int64 copies."""
    if isinstance(x, tuple):
        re = np.array(x[0], dtype=np.int64)
        im = np.array(x[1], dtype=np.int64)
    else:
        x = np.asarray(x)
        if np.iscomplexobj(x):
            re = np.real(x)
            im = np.imag(x)
            if np.any(re != np.round(re)) or np.any(im != np.round(im)):
                raise ValueError("fft_fixed takes integer-valued samples")
            re = re.astype(np.int64)
            im = im.astype(np.int64)
        else:
            re = np.array(x, dtype=np.int64)
            im = np.zeros_like(re)
    return re.copy(), im.copy()


class _Stage:
    """Saturation bookkeeping for one transform."""

    def __init__(self):
        self.mask = 0

    def sat(self, v, stage):
        out, hit = sat_flag(v, DATA_WIDTH)
        if hit:
            self.mask |= 1 << stage
        return out


def fft_fixed_parts(re, im, log2n, scale):
    """Spec algorithm on int64 parts. Returns (re, im, sat_mask)."""
    n = 1 << log2n
    if re.shape[-1] != n or im.shape[-1] != n:
        raise ValueError("input length must be 2^log2n")
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    lead = re.shape[:-1]
    flags = _Stage()
    if log2n == 0:
        return re, im, 0

    def bf(v, s):
        return flags.sat(rnd(v, (scale >> s) & 1), s)

    def tw(vr, vi, L, e, s):
        tr, ti = _twiddle_arrays(L, e)
        pr = vr * tr - vi * ti
        pi = vr * ti + vi * tr
        return (flags.sat(rnd(pr, TWIDDLE_FRAC), s),
                flags.sat(rnd(pi, TWIDDLE_FRAC), s))

    s = 0

    # first radix-2 stage for odd sizes
    if log2n % 2 == 1:
        h = n // 2
        ar, ai = re[..., :h].copy(), im[..., :h].copy()
        cr, ci = re[..., h:].copy(), im[..., h:].copy()
        re[..., :h] = bf(ar + cr, s)
        im[..., :h] = bf(ai + ci, s)
        dr = bf(ar - cr, s)
        di = bf(ai - ci, s)
        re[..., h:], im[..., h:] = tw(dr, di, n, np.arange(h), s)
        s = 1
        L = n // 2
    else:
        L = n

    # radix-2^2 stage pairs
    while L >= 4:
        q = L // 4
        xr = re.reshape(lead + (n // L, L))
        xi = im.reshape(lead + (n // L, L))

        # first butterfly, span L/2
        ar, ai = xr[..., :L // 2].copy(), xi[..., :L // 2].copy()
        cr, ci = xr[..., L // 2:].copy(), xi[..., L // 2:].copy()
        xr[..., :L // 2] = bf(ar + cr, s)
        xi[..., :L // 2] = bf(ai + ci, s)
        xr[..., L // 2:] = bf(ar - cr, s)
        xi[..., L // 2:] = bf(ai - ci, s)

        # multiply the last quarter by -j
        vr = xr[..., 3 * q:].copy()
        vi = xi[..., 3 * q:].copy()
        xr[..., 3 * q:] = vi
        xi[..., 3 * q:] = flags.sat(-vr, s)

        # second butterfly, span L/4
        yr = xr.reshape(lead + (n // L, 2, 2, q))
        yi = xi.reshape(lead + (n // L, 2, 2, q))
        ar, ai = yr[..., 0, :].copy(), yi[..., 0, :].copy()
        cr, ci = yr[..., 1, :].copy(), yi[..., 1, :].copy()
        yr[..., 0, :] = bf(ar + cr, s + 1)
        yi[..., 0, :] = bf(ai + ci, s + 1)
        yr[..., 1, :] = bf(ar - cr, s + 1)
        yi[..., 1, :] = bf(ai - ci, s + 1)

        # pair twiddle
        if L > 4:
            p = np.arange(L)
            k1 = p // (L // 2)
            k2 = (p // q) % 2
            n3 = p % q
            e = n3 * (k1 + 2 * k2)
            tr, ti = _twiddle_arrays(L, e)
            pr = xr * tr - xi * ti
            pi = xr * ti + xi * tr
            xr[...] = flags.sat(rnd(pr, TWIDDLE_FRAC), s + 1)
            xi[...] = flags.sat(rnd(pi, TWIDDLE_FRAC), s + 1)

        s += 2
        L //= 4

    return re, im, flags.mask


def fft_fixed(x, log2n, scale):
    """Spec fixed-point FFT.

    x is a complex array of integers (or a (re, im) pair of integer arrays)
    whose last axis has length 2^log2n in natural order; leading axes are
    independent transforms. Returns (y, sat) with y a complex
    array of integers where position p holds bin bitrev(p), exactly as the
    in-place algorithm leaves it, and sat the stage saturation mask. The
    multiply by -j is counted with the first stage of its pair.
    """
    re, im = _split(x)
    yr, yi, mask = fft_fixed_parts(re, im, log2n, scale)
    return yr.astype(np.float64) + 1j * yi.astype(np.float64), mask


def to_natural(y, log2n):
    """Reorder a bit-reversed position array into bin order (last axis)."""
    return np.asarray(y)[..., bitrev_perm(log2n)]


def fft_float(x, scale=0):
    """Floating-point twin: the same in-place algorithm with exact twiddles.

    Each stage with its scale bit set divides by two. Returns the array in
    the same bit-reversed position order as fft_fixed.
    """
    x = np.array(x, dtype=np.complex128)
    n = x.shape[-1]
    lead = x.shape[:-1]
    log2n = n.bit_length() - 1
    if n != 1 << log2n:
        raise ValueError("length must be a power of two")
    if log2n == 0:
        return x

    def bf(v, s):
        return v / 2.0 if (scale >> s) & 1 else v

    def w(L, e):
        return np.exp(-2j * np.pi * np.asarray(e) / L)

    s = 0

    # first radix-2 stage for odd sizes
    if log2n % 2 == 1:
        h = n // 2
        a, c = x[..., :h].copy(), x[..., h:].copy()
        x[..., :h] = bf(a + c, s)
        x[..., h:] = bf(a - c, s) * w(n, np.arange(h))
        s = 1
        L = n // 2
    else:
        L = n

    # radix-2^2 stage pairs
    while L >= 4:
        q = L // 4
        xv = x.reshape(lead + (n // L, L))
        a, c = xv[..., :L // 2].copy(), xv[..., L // 2:].copy()
        xv[..., :L // 2] = bf(a + c, s)
        xv[..., L // 2:] = bf(a - c, s)
        xv[..., 3 * q:] *= -1j
        yv = xv.reshape(lead + (n // L, 2, 2, q))
        a, c = yv[..., 0, :].copy(), yv[..., 1, :].copy()
        yv[..., 0, :] = bf(a + c, s + 1)
        yv[..., 1, :] = bf(a - c, s + 1)
        if L > 4:
            p = np.arange(L)
            e = (p % q) * (p // (L // 2) + 2 * ((p // q) % 2))
            xv *= w(L, e)
        s += 2
        L //= 4
    return x
