"""Point and summary record packing (128 bits, little-endian)."""

REC_POINT = 1
REC_SUMMARY = 2

POINT_FIELDS = (
    ("type", 0, 2), ("head", 2, 2), ("shift", 4, 4), ("frame", 8, 16),
    ("range_bin", 24, 10), ("doppler", 34, 9), ("az", 43, 12), ("el", 55, 10),
    ("power", 65, 32), ("snr", 97, 8), ("reserved", 105, 23),
)

SUMMARY_FIELDS = (
    ("type", 0, 2), ("head", 2, 2), ("reserved_low", 4, 4), ("frame", 8, 16),
    ("points_written", 24, 13), ("points_dropped", 37, 13), ("saturated", 50, 1),
    ("truncated", 51, 1), ("ring_drop", 52, 1), ("deadline", 53, 1),
    ("intf_wide", 54, 14), ("reserved", 68, 60),
)


def _pack(fields, values):
    word = 0
    for name, lsb, width in fields:
        v = int(values.get(name, 0))
        if v < 0 or v >= 1 << width:
            raise ValueError(f"{name}={v} does not fit {width} bits")
        word |= v << lsb
    return word


def unpack(word):
    """Decode a record into a dict with its type's fields."""
    kind = word & 3
    fields = POINT_FIELDS if kind == REC_POINT else SUMMARY_FIELDS
    return {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in fields}


def pack_point(head, frame, cell):
    return _pack(POINT_FIELDS, {
        "type": REC_POINT, "head": head, "shift": cell.shift, "frame": frame & 0xFFFF,
        "range_bin": cell.range_bin, "doppler": cell.doppler, "az": cell.az,
        "el": cell.el, "power": cell.power, "snr": cell.snr,
    })


def pack_summary(head, frame, points_written, points_dropped, saturated,
                 truncated, ring_drop, deadline, intf_wide=0):
    return _pack(SUMMARY_FIELDS, {
        "type": REC_SUMMARY, "head": head, "frame": frame & 0xFFFF,
        "points_written": points_written, "points_dropped": min(points_dropped, 8191),
        "saturated": int(saturated), "truncated": int(truncated),
        "ring_drop": int(ring_drop), "deadline": int(deadline), "intf_wide": intf_wide,
    })


def describe(word):
    f = unpack(word)
    if f["type"] == REC_POINT:
        return ("point r={range_bin} dopp={doppler} shift={shift} az={az} el={el} "
                "power={power} snr={snr} frame={frame}").format(**f)
    if f["type"] == REC_SUMMARY:
        return ("summary frame={frame} written={points_written} dropped={points_dropped} "
                "sat={saturated} trunc={truncated} ringdrop={ring_drop} deadline={deadline} "
                "wide={intf_wide}").format(**f)
    return f"unknown {word:032x}"
