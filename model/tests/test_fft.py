"""FFT model self-test against a literal transcription and NumPy."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from sfr_model.fft import bitrev, fft_fixed, fft_float, rnd, sat, to_natural, twiddle  # noqa: E402


def literal_fft(x, m, sc):
    """The specification's pseudocode, one element at a time."""
    n = 1 << m
    x = [(int(v.real), int(v.imag)) for v in x]
    mask = 0

    def s20(v, stage):
        nonlocal mask
        out = sat(v, 20)
        if out != v:
            mask |= 1 << stage
        return out

    def bf(v, s):
        return (s20(rnd(v[0], (sc >> s) & 1), s), s20(rnd(v[1], (sc >> s) & 1), s))

    def add(a, c):
        return (a[0] + c[0], a[1] + c[1])

    def sub(a, c):
        return (a[0] - c[0], a[1] - c[1])

    def mj(v, s):
        return (v[1], s20(-v[0], s))

    def tw(v, L, e, s):
        tr, ti = twiddle(L, e)
        return (s20(rnd(v[0] * tr - v[1] * ti, 16), s), s20(rnd(v[0] * ti + v[1] * tr, 16), s))

    s = 0
    if m % 2 == 1:
        for p in range(n // 2):
            a, c = x[p], x[p + n // 2]
            x[p] = bf(add(a, c), s)
            x[p + n // 2] = tw(bf(sub(a, c), s), n, p, s)
        s = 1
        L = n // 2
    else:
        L = n
    while L >= 4:
        q = L // 4
        for b in range(0, n, L):
            for j in range(L // 2):
                a, c = x[b + j], x[b + j + L // 2]
                x[b + j] = bf(add(a, c), s)
                x[b + j + L // 2] = bf(sub(a, c), s)
            for j in range(3 * q, 4 * q):
                x[b + j] = mj(x[b + j], s)
            for h in (0, L // 2):
                for j in range(q):
                    a, c = x[b + h + j], x[b + h + j + q]
                    x[b + h + j] = bf(add(a, c), s + 1)
                    x[b + h + j + q] = bf(sub(a, c), s + 1)
            if L > 4:
                for p in range(L):
                    k1 = p // (L // 2)
                    k2 = (p // q) % 2
                    n3 = p % q
                    x[b + p] = tw(x[b + p], L, n3 * (k1 + 2 * k2), s + 1)
        s += 2
        L //= 4
    return np.array([complex(a, b) for a, b in x]), mask


def sqnr_db(ref, got):
    noise = np.sum(np.abs(got - ref) ** 2)
    if noise == 0:
        return float("inf")
    return 10.0 * np.log10(np.sum(np.abs(ref) ** 2) / np.sum(np.abs(got - ref) ** 2))


def main():
    rng = np.random.default_rng(7)
    passed = failed = 0

    def check(name, ok, detail=""):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
        print(f"{'PASS' if ok else 'FAIL'} {name} {detail}")

    # bitrev and twiddle corners
    check("bitrev", bitrev(1, 10) == 512 and bitrev(6, 3) == 3)
    check("twiddle", twiddle(4, 1) == (0, -65536) and twiddle(8, 0) == (65536, 0))

    # vectorized against literal, random and full scale
    for m in range(0, 11):
        n = 1 << m
        for trial in range(3):
            amp = 1 << 19 if trial == 2 else 1 << 15
            x = rng.integers(-amp, amp, n) + 1j * rng.integers(-amp, amp, n)
            sc = int(rng.integers(0, 1 << max(m, 1))) if trial else (1 << m) - 1
            y, mask = fft_fixed(x, m, sc)
            if m <= 8:
                yl, ml = literal_fft(x, m, sc)
                check(f"literal m={m} sc={sc:#x}", np.array_equal(y, yl) and mask == ml,
                      f"sat={mask:#x}")

    # NumPy as the independent check of both twins
    for m in range(2, 11):
        n = 1 << m
        x = rng.integers(-(1 << 15), 1 << 15, n) + 1j * rng.integers(-(1 << 15), 1 << 15, n)
        ref = np.fft.fft(x) / n
        yf = to_natural(fft_float(x, (1 << m) - 1), m)
        check(f"float twin m={m}", np.allclose(yf, ref, atol=1e-6))
        # keep |x| inside full scale so a rotation cannot clip
        y, mask = fft_fixed(x * 11, m, (1 << m) - 1)
        q = sqnr_db(ref * 11, to_natural(y, m))
        check(f"fixed sqnr m={m}", q > 66.0 and mask == 0, f"{q:.1f} dB")

    # full-scale tone with every scale bit set never saturates
    for m in range(2, 11):
        n = 1 << m
        t = np.arange(n)
        x = np.round((2 ** 19 - 1) * np.exp(2j * np.pi * 3 * t / n) * 0.999)
        x = np.clip(x.real, -(2 ** 19), 2 ** 19 - 1) + 1j * np.clip(x.imag, -(2 ** 19), 2 ** 19 - 1)
        _, mask = fft_fixed(x, m, (1 << m) - 1)
        check(f"full-scale tone m={m}", mask == 0)
        _, mask = fft_fixed(x, m, 0)
        check(f"unscaled tone saturates m={m}", mask != 0, f"sat={mask:#x}")

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
