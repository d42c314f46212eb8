# =============================================================================
# records.py : descriptor and frame record layout
# =============================================================================

from dataclasses import dataclass, field

DESC_BYTES = 128
RECORD_OFFSET = 64

OWN = 1 << 0
DONE = 1 << 1
DROPPED = 1 << 2

# record fields: name -> (byte offset, bit lsb, width)
RECORD_FIELDS = {
    "seq": (64, 0, 32),
    "reason": (68, 0, 4),
    "stage": (68, 4, 2),
    "dropped": (68, 6, 1),
    "start_kept": (68, 7, 1),
    "quality": (68, 16, 16),
    "t_start": (72, 0, 64),
    "t_last": (80, 0, 64),
    "list_count": (88, 0, 16),
    "det_count": (88, 16, 11),
    "ego_speed": (92, 0, 24),
    "ego_heading": (96, 0, 16),
    "ego_health": (96, 16, 16),
    "missing": (100, 0, 10),
    "crc": (100, 10, 10),
    "short_long": (100, 20, 10),
    "duplicate": (104, 0, 10),
    "sat_rx": (104, 10, 10),
    "rfft_sat": (108, 0, 16),
    "dfft_sat": (108, 16, 16),
    "itfm_bursts": (112, 0, 16),
}


@dataclass
class Descriptor:
    """Host-written part of a descriptor."""
    own: bool = True
    image_addr: int = 0
    grid_addr: int = 0
    list_addr: int = 0
    list_cap: int = 0

    def to_bytes(self):
        data = bytearray(DESC_BYTES)
        data[0:4] = (OWN if self.own else 0).to_bytes(4, "little")
        data[8:16] = self.image_addr.to_bytes(8, "little")
        data[16:24] = self.grid_addr.to_bytes(8, "little")
        data[24:32] = self.list_addr.to_bytes(8, "little")
        data[32:36] = (self.list_cap & 0xFFFF).to_bytes(4, "little")
        return bytes(data)

    def refused(self):
        aligned = all((a & 0xFF) == 0 for a in (self.image_addr, self.grid_addr, self.list_addr))
        return not self.own or not aligned


@dataclass
class Record:
    seq: int = 0
    reason: int = 0
    stage: int = 0
    dropped: int = 0
    start_kept: int = 1
    quality: int = 0
    t_start: int = 0
    t_last: int = 0
    list_count: int = 0
    det_count: int = 0
    ego_speed: int = 0
    ego_heading: int = 0
    ego_health: int = 0
    missing: int = 0
    crc: int = 0
    short_long: int = 0
    duplicate: int = 0
    sat_rx: int = 0
    rfft_sat: int = 0
    dfft_sat: int = 0
    itfm_bursts: int = 0
    # fields the model cannot predict (timing or a section not yet specified)
    unknown: set = field(default_factory=set)
    # quality bits the model cannot predict
    quality_unknown: int = 0

    def body(self):
        """Bytes 64 to 127 as the block writes them."""
        data = bytearray(DESC_BYTES)
        for name, (offset, lsb, width) in RECORD_FIELDS.items():
            value = getattr(self, name) & ((1 << width) - 1)
            word_bytes = 8 if width > 32 else 4
            word = int.from_bytes(data[offset:offset + word_bytes], "little")
            word |= value << lsb
            data[offset:offset + word_bytes] = word.to_bytes(word_bytes, "little")
        return bytes(data[RECORD_OFFSET:])

    def word0(self):
        return DONE | (DROPPED if self.dropped else 0)


def parse_record(desc):
    """Record fields from 128 descriptor bytes."""
    out = {}
    for name, (offset, lsb, width) in RECORD_FIELDS.items():
        word_bytes = 8 if width > 32 else 4
        word = int.from_bytes(desc[offset:offset + word_bytes], "little")
        out[name] = (word >> lsb) & ((1 << width) - 1)
    out["word0"] = int.from_bytes(desc[0:4], "little")
    return out


def compare_record(expected, seen_bytes):
    """List of mismatching fields (name, expected, seen) between a Record and descriptor bytes."""
    seen = parse_record(seen_bytes)
    bad = []
    for name in RECORD_FIELDS:
        if name in expected.unknown:
            continue
        want = getattr(expected, name)
        got = seen[name]
        if name == "quality":
            mask = 0xFFFF & ~expected.quality_unknown
            want &= mask
            got &= mask
        if want != got:
            bad.append((name, want, got))
    if seen["word0"] != expected.word0():
        bad.append(("word0", expected.word0(), seen["word0"]))
    if bytes(seen_bytes[114:128]) != bytes(14):
        bad.append(("bytes 114-127", 0, bytes(seen_bytes[114:128]).hex()))
    return bad
