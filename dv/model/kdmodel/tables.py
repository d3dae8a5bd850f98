# Boot table file reader

import os
from dataclasses import dataclass, field

FIELDS = ("MU_SU", "STBC", "UPLINK", "BW", "NSTS", "ID", "SGI", "CODING", "LDPC_EXTRA", "MCS",
          "SMOOTHING", "AGGREGATION", "LENGTH", "RESPONSE", "TRAVELING", "NDP", "CRC", "TAIL",
          "RESERVED")
FORMATS = ("short", "long", "1m")

SIG_LAYOUT = {"short": 0x400, "long": 0x480, "1m": 0x580}
SIG_CRC = {"short": 0x500, "long": 0x500, "1m": 0x504}
SIG_BITS = {"short": 48, "long": 48, "1m": 36}
TP_COUNT_BASE = 0x600
TP_PILOTS_BASE = 0x800
TP_PILOTS_PER_WIDTH = {0: 4, 1: 6, 2: 8, 3: 2}

DEFAULT_PATH = os.path.normpath(
    os.path.join(os.path.dirname(__file__), "..", "..", "tables", "kd_tables.txt"))


def read_writes(path):
    """Return the (address, data) pairs of a boot or configuration file."""
    writes = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            parts = text.split()
            if len(parts) != 2:
                raise ValueError(f"{path}:{number}: expected '<addr> <data>'")
            writes.append((int(parts[0], 16), int(parts[1], 16)))
    return writes


def _signed9(value):
    value &= 0x1FF
    return value - 0x200 if value & 0x100 else value


@dataclass
class CrcConfig:
    polynomial: int = 0
    init: int = 0
    xor: int = 0
    bits: int = 0


@dataclass
class Tables:
    layout: dict = field(default_factory=dict)
    crc: dict = field(default_factory=dict)
    tp_patterns: dict = field(default_factory=dict)

    def field_position(self, fmt, name):
        """(offset, width) of a field; width 0 if the format has no such field."""
        return self.layout[fmt][name]

    def crc_result(self, bits, fmt="short"):
        config = self.crc[fmt]
        register = config.init
        for bit in bits[: config.bits]:
            feedback = int(bit) ^ (register >> 7)
            register = (register << 1) & 0xFF
            if feedback:
                register ^= config.polynomial
        return register ^ config.xor

    def crc_field_bits(self, fmt, bits):
        width = self.layout[fmt]["CRC"][1]
        result = self.crc_result(bits, fmt)
        return [(result >> (7 - i)) & 1 for i in range(width)]

    def pack_sig(self, fmt, values, reserved=1):
        """Build the SIG bits from a field dictionary, CRC and tail included."""
        bits = [reserved] * SIG_BITS[fmt]
        for name in FIELDS:
            offset, width = self.layout[fmt][name]
            if width == 0 or name in ("CRC", "TAIL", "RESERVED"):
                continue
            value = values.get(name, 0)
            for i in range(width):
                bits[offset + i] = (value >> i) & 1
        offset, width = self.layout[fmt]["TAIL"]
        for i in range(width):
            bits[offset + i] = 0
        offset, width = self.layout[fmt]["CRC"]
        for i, bit in enumerate(self.crc_field_bits(fmt, bits)):
            bits[offset + i] = bit
        return bits

    def unpack_sig(self, fmt, bits):
        """Return (fields, crc_ok) for decoded SIG bits."""
        values = {}
        for name in FIELDS:
            offset, width = self.layout[fmt][name]
            if width == 0 or name in ("CRC", "TAIL", "RESERVED"):
                continue
            values[name] = sum(int(bits[offset + i]) << i for i in range(width))
        offset, width = self.layout[fmt]["CRC"]
        expected = self.crc_field_bits(fmt, bits)
        crc_ok = [int(b) for b in bits[offset:offset + width]] == expected
        return values, crc_ok

    def pilots(self, width_code, n):
        patterns = self.tp_patterns[width_code]
        return patterns[n % len(patterns)]


def load(path=DEFAULT_PATH):
    tables = Tables()
    memory = dict(read_writes(path))
    for fmt in FORMATS:
        entries = {}
        for field_index, name in enumerate(FIELDS):
            data = memory.get(SIG_LAYOUT[fmt] + field_index * 4, 0)
            entries[name] = (data & 0x3F, (data >> 8) & 0xF)
        tables.layout[fmt] = entries
        crc = memory.get(SIG_CRC[fmt], 0)
        tables.crc[fmt] = CrcConfig(crc & 0xFF, (crc >> 8) & 0xFF, (crc >> 16) & 0xFF,
                                    (crc >> 24) & 0x3F)
    for width_code, n_pilots in TP_PILOTS_PER_WIDTH.items():
        count = memory.get(TP_COUNT_BASE + width_code * 4, 0) & 0x3F
        patterns = []
        for m in range(count):
            positions = []
            for j in range(n_pilots // 2):
                data = memory.get(TP_PILOTS_BASE + width_code * 0x200 + m * 0x10 + j * 4, 0)
                positions.append(_signed9(data))
                positions.append(_signed9(data >> 16))
            patterns.append(tuple(positions))
        tables.tp_patterns[width_code] = patterns
    return tables
