# Case file reading and writing

from dataclasses import dataclass, field

import numpy as np

from .tables import read_writes

FULL_SCALE = 2048
LEVEL_DBFS = -15.0
FILE_UNITS_PER_LSB = 16

# Unit-power complex baseband to file units: each rail sits LEVEL_DBFS below full scale
SCALE = FULL_SCALE * 10 ** (LEVEL_DBFS / 20) * np.sqrt(2) * FILE_UNITS_PER_LSB


@dataclass
class ExpectedMpdu:
    index: int
    aggregated: bool
    resync: bool
    fcs_ok: bool
    truncated: bool
    data: bytes


@dataclass
class ExpectedQuality:
    snr_db: float
    snr_tolerance_db: float
    sfo_ppm: float
    sfo_tolerance_ppm: float

    def record(self):
        return (f"quality snr {self.snr_db:.2f} {self.snr_tolerance_db:.2f} "
                f"sfo {self.sfo_ppm:.2f} {self.sfo_tolerance_ppm:.2f}")


@dataclass
class ExpectedLdpc:
    codewords_min: int
    codewords_max: int
    failed_min: int
    failed_max: int
    cap: int

    def record(self):
        return (f"ldpc codewords {self.codewords_min} {self.codewords_max} "
                f"failed {self.failed_min} {self.failed_max} cap {self.cap}")


@dataclass
class ExpectedVector:
    rssi_db: float
    rssi_tolerance_db: float
    cfo_hz: float
    cfo_tolerance_hz: float

    def record(self):
        return (f"vector rssi {self.rssi_db:.2f} {self.rssi_tolerance_db:.2f} "
                f"cfo {self.cfo_hz:.1f} {self.cfo_tolerance_hz:.1f}")


@dataclass
class ExpectedPpdu:
    index: int
    start: int
    reason: str
    fmt: str
    width: int
    mcs: int
    length: int
    aggregation: bool
    sgi: bool
    id: int
    uplink: bool
    n_sym: int
    end: int
    mpdus: list = field(default_factory=list)
    quality: "ExpectedQuality" = None
    ldpc: "ExpectedLdpc" = None
    vector: "ExpectedVector" = None
    smoothing: bool = False

    def record(self):
        lines = [
            f"ppdu {self.index} start {self.start} reason {self.reason} fmt {self.fmt} "
            f"bw {self.width} mcs {self.mcs} length {self.length} agg {int(self.aggregation)} "
            f"sgi {int(self.sgi)} id {self.id} uplink {int(self.uplink)} nsym {self.n_sym} "
            f"end {self.end}" + (" smooth 1" if self.smoothing else "")
        ]
        for mpdu in self.mpdus:
            lines.append(
                f"mpdu {mpdu.index} agg {int(mpdu.aggregated)} resync {int(mpdu.resync)} "
                f"fcs {int(mpdu.fcs_ok)} trunc {int(mpdu.truncated)} {mpdu.data.hex()}")
        if self.quality is not None:
            lines.append(self.quality.record())
        if self.ldpc is not None:
            lines.append(self.ldpc.record())
        if self.vector is not None:
            lines.append(self.vector.record())
        lines.append("endppdu")
        return lines


def write_samples(path, header, i_values, q_values):
    """Write one chain from 1-D arrays, or one column per chain from 2-D arrays."""
    with open(path, "w", encoding="ascii") as handle:
        for line in header:
            handle.write(f"# {line}\n" if line else "#\n")
        if np.ndim(i_values) == 1:
            for i_value, q_value in zip(i_values.astype(np.int64), q_values.astype(np.int64)):
                handle.write(f"{i_value} {q_value}\n")
            return
        pairs = np.stack((i_values, q_values), axis=2).reshape(len(i_values), -1).astype(np.int64)
        for row in pairs:
            handle.write(" ".join(str(value) for value in row) + "\n")


def read_samples(path):
    """Return an array of shape (samples, chains) of complex file values."""
    rows = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#"):
                continue
            parts = line.split()
            if not parts or len(parts) % 2:
                raise ValueError(f"{path}:{number}: expected I Q pairs")
            values = [int(v) for v in parts]
            rows.append([complex(values[c], values[c + 1]) for c in range(0, len(values), 2)])
    return np.array(rows, dtype=complex)


def write_writes(path, header, writes):
    with open(path, "w", encoding="ascii") as handle:
        for line in header:
            handle.write(f"# {line}\n" if line else "#\n")
        for address, data, note in writes:
            handle.write(f"{address:04x} {data:08x}" + (f"  # {note}" if note else "") + "\n")


def read_config(path):
    return read_writes(path)


def write_expected(path, header, ppdus):
    with open(path, "w", encoding="ascii") as handle:
        for line in header:
            handle.write(f"# {line}\n" if line else "#\n")
        for ppdu in ppdus:
            for line in ppdu.record():
                handle.write(line + "\n")


def read_expected(path):
    ppdus = []
    current = None
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split()
            if words[0] == "ppdu":
                pairs = dict(zip(words[2::2], words[3::2]))
                current = ExpectedPpdu(
                    int(words[1]), int(pairs["start"]), pairs["reason"], pairs["fmt"],
                    int(pairs["bw"]), int(pairs["mcs"]), int(pairs["length"]),
                    pairs["agg"] == "1", pairs["sgi"] == "1", int(pairs["id"]),
                    pairs["uplink"] == "1", int(pairs["nsym"]), int(pairs["end"]),
                    smoothing=pairs.get("smooth") == "1")
            elif words[0] == "mpdu" and current is not None:
                pairs = dict(zip(words[2:10:2], words[3:10:2]))
                current.mpdus.append(ExpectedMpdu(
                    int(words[1]), pairs["agg"] == "1", pairs["resync"] == "1",
                    pairs["fcs"] == "1", pairs["trunc"] == "1", bytes.fromhex(words[10])))
            elif words[0] == "quality" and current is not None and len(words) == 7:
                current.quality = ExpectedQuality(float(words[2]), float(words[3]),
                                                  float(words[5]), float(words[6]))
            elif words[0] == "ldpc" and current is not None and len(words) == 9:
                current.ldpc = ExpectedLdpc(int(words[2]), int(words[3]), int(words[5]),
                                            int(words[6]), int(words[8]))
            elif words[0] == "vector" and current is not None and len(words) == 7:
                current.vector = ExpectedVector(float(words[2]), float(words[3]),
                                                float(words[5]), float(words[6]))
            elif words[0] == "endppdu" and current is not None:
                ppdus.append(current)
                current = None
            else:
                raise ValueError(f"{path}:{number}: unexpected line")
    return ppdus
