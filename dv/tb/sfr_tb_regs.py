"""Register offsets read from the C register header, as software sees them."""

import re

# header macros that take an index, as offset plus stride
INDEXED = {
    "WEIGHT": (0x020, 4), "WIN_BASE_LO": (0x040, 16), "WIN_BASE_HI": (0x044, 16),
    "WIN_SIZE_LO": (0x048, 16), "WIN_SIZE_HI": (0x04C, 16), "DROP_COUNT": (0x060, 4),
    "STREAM_BUCKET": (0x080, 16), "STREAM_DEPTH": (0x084, 16), "JOB_BUCKET": (0x088, 16),
    "JOB_DEPTH": (0x08C, 16),
}


class RegisterMap:
    def __init__(self, header):
        self.offsets = {}
        pattern = re.compile(r"#define\s+SFR_(\w+)\s+(0x[0-9A-Fa-f]+)u\s*$")
        indexed = re.compile(r"#define\s+SFR_(\w+)\((\w+)\)\s+\((0x[0-9A-Fa-f]+)u\s*\+\s*(\d+)u\s*\*")
        self.page_size = None
        seen = set()
        with open(header) as f:
            for line in f:
                m = pattern.match(line.strip())
                if m:
                    self.offsets[m.group(1)] = int(m.group(2), 16)
                m = indexed.match(line.strip())
                if m:
                    name = m.group(1)
                    base, stride = int(m.group(3), 16), int(m.group(4))
                    if name in INDEXED and INDEXED[name] != (base, stride):
                        raise ValueError(f"register {name} moved in the header")
                    seen.add(name)
        if set(INDEXED) - seen:
            raise ValueError(f"registers {sorted(set(INDEXED) - seen)} missing from the header")
        self.page_size = self.offsets["PAGE_SIZE"]

    def sup(self, name, index=None):
        if index is not None:
            base, stride = INDEXED[name]
            return base + stride * index
        return self.offsets[name]

    def head(self, h, name, index=None):
        page = 0x1000 + h * self.page_size
        if index is not None:
            base, stride = INDEXED[name]
            return page + base + stride * index
        return page + self.offsets[name]

    def write_sup(self, name, index, value):
        return [f"apb_w {self.sup(name, index):x} {value & 0xFFFFFFFF:x}"]

    def write_head(self, h, name, value):
        return [f"apb_w {self.head(h, name):x} {value & 0xFFFFFFFF:x}"]
