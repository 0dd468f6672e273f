"""Completion record layout."""

from dataclasses import dataclass, fields as dataclass_fields

RECORD_BYTES = 16

FLAG_SCREENED = 1 << 0
FLAG_RETRIED = 1 << 1
FLAG_POISONED = 1 << 2
FLAG_TIMEOUT = 1 << 3
FLAG_LENGTH_ERROR = 1 << 4
FLAG_BUS_ERROR = 1 << 5
FLAG_COMBINED = 1 << 6

FLAG_NAMES = ("screened", "retried", "poisoned", "timeout", "length_error", "bus_error", "combined")

# (name, lsb, width)
FIELDS = (
    ("seq", 0, 32),
    ("tag", 32, 16),
    ("cw", 48, 3),
    ("profile", 52, 4),
    ("status", 56, 2),
    ("path", 58, 2),
    ("copies", 60, 3),
    ("flags", 64, 7),
    ("ext_valid", 71, 1),
    ("corrected", 72, 8),
    ("list_size", 80, 3),
    ("passes", 84, 4),
    ("k", 88, 8),
    ("erased", 96, 8),
    ("erase_limit", 104, 1),
    ("tp_route", 105, 2),
    ("tp_found", 107, 5),
)
DEFINED_MASK = sum(((1 << width) - 1) << lsb for _, lsb, width in FIELDS)


@dataclass
class Record:
    seq: int = 0
    tag: int = 0
    cw: int = 0
    profile: int = 0
    status: int = 0
    path: int = 0
    copies: int = 0
    flags: int = 0
    ext_valid: int = 0
    corrected: int = 0
    list_size: int = 0
    passes: int = 0
    k: int = 0
    erased: int = 0
    erase_limit: int = 0
    # 0 unless the test-pattern fallback produced the result, else its route (1 bypass, 2 list size 0,
    # 3 engine failure)
    tp_route: int = 0
    # distinct codewords the fallback found, 0 to 16
    tp_found: int = 0

    def pack(self):
        value = 0
        for name, lsb, width in FIELDS:
            item = getattr(self, name)
            if item >> width:
                raise ValueError(f"record field {name} = {item} is wider than {width} bits")
            value |= item << lsb
        return value

    def to_bytes(self):
        return self.pack().to_bytes(RECORD_BYTES, "little")

    @classmethod
    def unpack(cls, value):
        if isinstance(value, (bytes, bytearray)):
            value = int.from_bytes(value, "little")
        return cls(**{name: value >> lsb & ((1 << width) - 1) for name, lsb, width in FIELDS})

    def flag_names(self):
        return [name for bit, name in enumerate(FLAG_NAMES) if self.flags >> bit & 1]

    def __str__(self):
        items = [f"{item.name}={getattr(self, item.name)}" for item in dataclass_fields(self) if item.name != "flags"]
        return "Record(" + ", ".join(items) + f", flags={'|'.join(self.flag_names()) or '-'})"


def reserved_bits(value):
    """Bits of a packed record outside every field, which must be 0."""
    if isinstance(value, (bytes, bytearray)):
        value = int.from_bytes(value, "little")
    return value & ~DEFINED_MASK & ((1 << 128) - 1)
