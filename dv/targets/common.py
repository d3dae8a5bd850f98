# Shared helpers of the target runs

import concurrent.futures
import fcntl
import math
import os
import re
import struct
import subprocess
import sys
import time
import zlib
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from kdmodel import cases, channel, mac, phy, tables, tx  # noqa: E402

VERILATOR = os.environ.get("VERILATOR", "verilator")
TABLES = ROOT / "dv" / "tables" / "kd_tables.txt"
DEFAULT_BUILD = str(ROOT / "build" / "targets")
SIMULATIONS_AT_ONCE = 2

OWN_ADDRESS = "02:00:00:00:00:01"
PEER_ADDRESS = "02:00:00:00:00:10"
FOREIGN_ADDRESS = "02:00:00:00:00:77"
OWN_ID = 0x05A
FOREIGN_ID = 0x0AB
GROUP_ID = 0x1E0

CTRL_RX_ENABLE = 1
CTRL_ID_FILTER = 2
CTRL_RA_FILTER = 4
CTRL_AGC_ENABLE = 16
CTRL_LDPC_ENABLE = 32

AGC_TARGET_DB = 51
MANUAL_GAIN = 64
ED_MARGIN_DB = 8

CYCLES_PER_SAMPLE = {2: 16, 4: 8, 8: 4}
UNITS = ["agc", "ring", "det", "sync", "fft", "chest", "eq", "demap", "dint", "vit", "sig", "mpdu",
         "ldpc"]
POST_FFT_UNITS = UNITS[5:]
COUNTER_WAIT_CYCLES = 20000
LATENCY_LIMIT_CYCLES = 768


def say(text):
    print(text, flush=True)


def symbol_samples(width):
    plan = phy.PLANS[width]
    return plan.n_fft + plan.guard


def add_options(parser):
    parser.add_argument("--gain", choices=["loop", "manual"], default="loop",
                        help="run with the gain loop on (CTRL.AGC_EN) or at the manual gain index 64")
    parser.add_argument("--reuse-bench", action="store_true",
                        help="run the bench already built even if a source is newer")
    parser.add_argument("--echo", action="store_true",
                        help="let the testbench's behavioural receiver answer, to check this script")


def bench_plusargs(args, width, cycles):
    """Cycle budget, padding long enough for the counter readout, and the echo switch."""
    cps = CYCLES_PER_SAMPLE[width]
    plusargs = [f"+max_cycles={int(cycles * 1.1) + 400000}",
                f"+post_lines={(COUNTER_WAIT_CYCLES + 4000) // cps}",
                f"+counter_wait={COUNTER_WAIT_CYCLES}"]
    return plusargs + (["+echo"] if args.echo else [])


def antenna_db(power):
    """Antenna-referred dB (1 ADC LSB squared at gain index 64) of a power in unit-signal terms."""
    return 10 * math.log10(power * (cases.SCALE / cases.FILE_UNITS_PER_LSB) ** 2)


def ed_threshold(noise_power):
    """Energy-detect threshold set as a user does, a margin above the antenna-referred noise."""
    return min(127, max(0, math.ceil(antenna_db(noise_power) + ED_MARGIN_DB)))


def config_writes(width, ctrl, group_id=False, gain="loop", ed_threshold_db=None):
    own = mac.mac_bytes(OWN_ADDRESS)
    if gain == "loop":
        ctrl |= CTRL_AGC_ENABLE
    writes = [
        (0x008, phy.WIDTH_CODE[width], f"CHAN {width} MHz"),
        (0x00C, (1 << 10) | OWN_ID, f"ID_MATCH0 ID {OWN_ID}, downlink, enabled"),
    ]
    if ed_threshold_db is not None:
        writes.append((0x020, AGC_TARGET_DB | (ed_threshold_db << 8) | (MANUAL_GAIN << 16),
                       f"AGC_CFG energy-detect threshold {ed_threshold_db} dB"))
    if group_id:
        writes.append((0x010, (1 << 10) | GROUP_ID, f"ID_MATCH1 group ID {GROUP_ID}, downlink, enabled"))
    writes += [
        (0x014, int.from_bytes(own[:4], "little"), "MAC_LO"),
        (0x018, int.from_bytes(own[4:], "little"), "MAC_HI"),
        (0x004, ctrl, "CTRL"),
    ]
    return writes


@dataclass
class Placed:
    ppdu: tx.Ppdu
    result: tx.TxResult
    start: int
    end: int
    reason: str
    mpdus: list
    label: str = ""


@dataclass
class Stimulus:
    """Sample stream of one simulation with the PPDUs placed in it."""
    width: int
    chains: int = 1
    pieces: list = field(default_factory=list)
    placed: list = field(default_factory=list)
    length: int = 0

    def add(self, samples):
        samples = np.asarray(samples, dtype=complex)
        if samples.ndim == 1:
            samples = np.repeat(samples[:, None], self.chains, axis=1)
        self.pieces.append(samples)
        self.length += len(samples)

    def add_ppdu(self, ppdu, result, samples, lead, reason, mpdus, ppm=0.0, label=""):
        """Append samples that hold the PPDU lead samples after their start."""
        start = self.length + lead
        end = start + int(round(len(result.samples) * (1 + ppm * 1e-6)))
        self.placed.append(Placed(ppdu, result, start, end, reason, mpdus, label))
        self.add(samples)

    def samples(self):
        return np.concatenate(self.pieces)

    def write(self, stem, header, writes):
        stem = Path(stem)
        stem.parent.mkdir(parents=True, exist_ok=True)
        values = self.samples() * cases.SCALE
        columns = []
        for chain in range(self.chains):
            columns += [np.round(values[:, chain].real), np.round(values[:, chain].imag)]
        table = np.stack(columns, axis=1).astype(np.int64)
        lines = ["# " + line for line in header]
        lines.append(f"# {len(table)} sample lines of {self.chains} chains follow, written by "
                     f"dv/targets, 1/16 ADC LSB at gain index 64")
        with open(stem.with_suffix(".smp"), "w", encoding="ascii") as handle:
            handle.write("\n".join(lines) + "\n")
            np.savetxt(handle, table, fmt="%d")
        cases.write_writes(str(stem.with_suffix(".cfg")), header[:1], writes)
        expected = []
        for index, item in enumerate(self.placed):
            ppdu = item.ppdu
            expected.append(cases.ExpectedPpdu(
                index, item.start, item.reason, ppdu.fmt, ppdu.width, ppdu.mcs, item.result.length,
                ppdu.aggregation, ppdu.sgi, ppdu.id, ppdu.uplink, item.result.n_sym, item.end,
                item.mpdus))
        cases.write_expected(str(stem.with_suffix(".exp")), header[:1], expected)
        return len(table)


def plain(frame, index=0):
    return cases.ExpectedMpdu(index, False, False, True, False, frame)


# Bench build and runs

def build_bench(build, variant, reuse=False):
    """Compile the testbench with the counter readout; return the binary or None."""
    work = Path(build).resolve() / f"bench_{variant}"
    (work / "obj").mkdir(parents=True, exist_ok=True)

    # Hold a lock so that two target runs never compile into one folder at once
    with open(work / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        return compile_bench(work, variant, reuse)


def build_benches(build, variants, reuse=False):
    """Compile the benches of several builds side by side; return each binary or None."""
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(variants))) as pool:
        futures = {variant: pool.submit(build_bench, build, variant, reuse) for variant in variants}
        return {variant: future.result() for variant, future in futures.items()}


def compile_bench(work, variant, reuse):
    binary = work / "obj" / "Vkd_target_top"
    log = work / "build.log"
    sources = [ROOT / f"rtl/kd_rx_{variant}.f", ROOT / "rtl/kd_check.f", ROOT / "dv/tb/tb.f"]
    newest = max(p.stat().st_mtime for f in sources for p in listed_files(f))
    newest = max(newest, (ROOT / "dv/targets/kd_target_top.sv").stat().st_mtime)
    if binary.exists() and (reuse or binary.stat().st_mtime > newest):
        say(f"bench {variant}: {'reused' if reuse else 'up to date'}")
        return binary
    say(f"bench {variant}: building with {VERILATOR}, log in {log}")
    command = [VERILATOR, "--binary", "--assert", "--timing", "-j", "2", "-Wno-fatal",
               "--top-module", "kd_target_top", "-Mdir", str(work / "obj"),
               "-MAKEFLAGS", "OPT_FAST=-O2 OPT_GLOBAL=-O2"]
    if variant == "sta":
        command.append("+define+KD_BUILD_STA")
    for listing in sources:
        command += ["-f", str(listing)]
    command.append(str(ROOT / "dv/targets/kd_target_top.sv"))
    started = time.time()
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0 or not binary.exists():
        say(f"bench {variant}: BUILD FAILED, see {log}")
        return None
    say(f"bench {variant}: built in {time.time() - started:.0f} s")
    return binary


def listed_files(listing):
    """Files named in a .f list, nested lists included."""
    out = [Path(listing)]
    for line in Path(listing).read_text().splitlines():
        words = line.split("//", 1)[0].split()
        if not words:
            continue
        if words[0] == "-f" and len(words) > 1:
            out += listed_files(ROOT / words[1])
        elif not words[0].startswith(("+", "-")):
            path = ROOT / words[0]
            if path.exists():
                out.append(path)
    return out


@dataclass
class Run:
    name: str
    log: Path
    completed: bool = False
    why: str = ""
    wall: float = 0.0
    summary: str = ""
    starts: dict = field(default_factory=dict)
    ends: dict = field(default_factory=dict)
    byte_latency: dict = field(default_factory=dict)
    errors: dict = field(default_factory=dict)
    duty: dict = field(default_factory=dict)
    events: dict = field(default_factory=dict)
    rx_start_count: int = -1
    frames: list = field(default_factory=list)
    falls: dict = field(default_factory=dict)


def simulate(binary, stem, name, out, plusargs=(), timeout=3600):
    """Run one case through the testbench and parse what it printed."""
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    log = out / f"{name}.log"
    command = [str(binary), f"+test={name}", f"+case={stem}", f"+tables={TABLES}", f"+out={out}"]
    command += list(plusargs)
    run = Run(name, log)
    started = time.time()
    with open(log, "w") as handle:
        try:
            subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            handle.write(f"\ntarget run: wall-clock limit of {timeout} s reached\n")
    run.wall = time.time() - started
    parse_log(run)
    parse_pcap(run, out / f"{name}.pcap")
    return run


def simulate_all(jobs, progress=say):
    """Run (binary, stem, name, out, plusargs, timeout) jobs, two at a time."""
    runs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=SIMULATIONS_AT_ONCE) as pool:
        futures = {pool.submit(simulate, *job): job[2] for job in jobs}
        for future in concurrent.futures.as_completed(futures):
            run = future.result()
            runs[run.name] = run
            state = "completed" if run.completed else f"DID NOT COMPLETE ({run.why})"
            progress(f"  {run.name}: {state} in {run.wall:.0f} s, {run.summary or 'no summary line'}")
    return runs


PATTERNS = {
    "start": re.compile(r"rx_start for PPDU (\d+) of play (\d+), (-?\d+) cycles"),
    "end": re.compile(r"rx_end for PPDU (\d+) of play (\d+), reason (\w+), (-?\d+) cycles"),
    "byte": re.compile(r"MPDU \d+ of PPDU (\d+): last byte (-?\d+) cycles after the last sample$"),
    "error": re.compile(r"ERROR check (\w+):"),
    "tally": re.compile(r"check (\w+) failed (\d+) times"),
    "summary": re.compile(r"^\S+: (\d+) passed, (\d+) failed"),
    "duty": re.compile(r"counter duty (\d+) (\d+)"),
    "event": re.compile(r"counter event (\d+) (\d+)"),
    "rx_start": re.compile(r"counter rx_start (\d+)"),
    "drain": re.compile(r"drain finished at cycle \d+,\s+(settled|not settled)"),
    "fall": re.compile(r"cca_busy fell for PPDU (\d+) of play \d+, (-?\d+) cycles from the strobe"),
}


def parse_log(run):
    text = run.log.read_text(errors="replace") if run.log.exists() else ""
    drained = None
    for line in text.splitlines():
        body = re.sub(r"^\[\d+\] ", "", line)
        if match := PATTERNS["start"].search(body):
            run.starts[int(match[1])] = int(match[3])
        elif match := PATTERNS["end"].search(body):
            run.ends[int(match[1])] = (match[3], int(match[4]))
        elif match := PATTERNS["byte"].search(body):
            run.byte_latency[int(match[1])] = int(match[2])
        elif match := PATTERNS["tally"].match(body):
            run.errors[match[1]] = int(match[2])
        elif match := PATTERNS["summary"].match(body):
            run.summary = f"{match[1]} checks passed, {match[2]} failed"
        elif match := PATTERNS["duty"].search(body):
            run.duty[UNITS[int(match[1])]] = int(match[2])
        elif match := PATTERNS["event"].search(body):
            run.events[int(match[1])] = int(match[2])
        elif match := PATTERNS["rx_start"].search(body):
            run.rx_start_count = int(match[1])
        elif match := PATTERNS["drain"].search(body):
            drained = match[1]
        elif match := PATTERNS["fall"].search(body):
            run.falls[int(match[1])] = int(match[2])
        elif match := PATTERNS["error"].search(body):
            run.errors.setdefault(match[1], 0)

    # A run completes when the bench printed its summary with no watchdog, time-out or assertion.
    # Skip the bench's closing fatal on failed checks, because those are counted per check above.
    assertions = [line for line in text.splitlines()
                  if "Assertion failed" in line and ".finish_run:" not in line]
    if "wall-clock limit" in text:
        run.why = "wall-clock limit"
    elif "watchdog" in run.errors:
        run.why = "cycle watchdog"
    elif assertions:
        run.why = f"{len(assertions)} assertion failures, first: {assertions[0][:160]}"
    elif not run.summary:
        last = [line for line in text.splitlines() if line.strip()][-1:] or ["empty log"]
        run.why = "no summary line, last line: " + last[0][:160]
    elif drained is None:
        run.why = "the drain never finished"
    run.completed = not run.why


def parse_pcap(run, path):
    """MPDUs of the capture as (bytes, FCS flag good) in delivery order."""
    if not path.exists():
        return
    data = path.read_bytes()
    offset = 24
    while offset + 16 <= len(data):
        length = struct.unpack_from("<I", data, offset + 8)[0]
        record = data[offset + 16:offset + 16 + length]
        offset += 16 + length
        if len(record) < 9:
            break
        header = struct.unpack_from("<H", record, 2)[0]
        flags = record[8]
        run.frames.append((bytes(record[header:]), not flags & 0x40))


def fcs_good(frame):
    return len(frame) >= 4 and zlib.crc32(frame[:-4]).to_bytes(4, "little") == frame[-4:]


def verdict(ok):
    return "PASS" if ok else "FAIL"


# LDPC runs

CTRL_LDPC_ENABLE = 32


def ldpc_reset_caps():
    """Reset caps of LDPC_CFG by width in MHz, read from the register header."""
    text = (ROOT / "sw" / "kd_regs.h").read_text()
    caps = {}
    for width in (2, 4, 8):
        match = re.search(rf"#define KD_LDPC_CFG_CAP_{width}MHZ_RESET (\d+)u", text)
        if match is None:
            raise RuntimeError(f"sw/kd_regs.h gives no reset cap for {width} MHz")
        caps[width] = int(match.group(1))
    return caps


# Caps that the latency requirement is given for
LDPC_DEFAULT_CAPS = ldpc_reset_caps()

LDPC_PATTERNS = {
    "codeword": re.compile(r"^\[(\d+)\] ldpc codeword (\d+) done, parity (\d), (\d+) iterations"),
    "start": re.compile(r"^\[(\d+)\] .*rx_start for PPDU (\d+) of play"),
    "end": re.compile(r"^\[(\d+)\] .*rx_end for PPDU (\d+) of play"),
    "counter": re.compile(r"counter (ldpc_beats|ldpc_stalls|eq_stalls) (\d+)"),
}


@dataclass
class LdpcRun:
    codewords: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)
    start_cycles: dict = field(default_factory=dict)
    end_cycles: dict = field(default_factory=dict)

    def codewords_of(self, index):
        """(cycle, parity, iterations) of the codewords decoded between a PPDU's start and end."""
        if index not in self.start_cycles or index not in self.end_cycles:
            return []
        first, last = self.start_cycles[index], self.end_cycles[index]
        return [word for word in self.codewords if first <= word[0] <= last]


def parse_ldpc(run):
    """Codeword reports, stall counters and PPDU start and end cycles from a run's log."""
    out = LdpcRun()
    text = run.log.read_text(errors="replace") if run.log.exists() else ""
    for line in text.splitlines():
        if match := LDPC_PATTERNS["codeword"].match(line):
            out.codewords.append((int(match[1]), int(match[3]), int(match[4])))
        elif match := LDPC_PATTERNS["start"].match(line):
            out.start_cycles[int(match[2])] = int(match[1])
        elif match := LDPC_PATTERNS["end"].match(line):
            out.end_cycles[int(match[2])] = int(match[1])
        elif match := LDPC_PATTERNS["counter"].search(line):
            out.counters[match[1]] = int(match[2])
    return out


def psdu_of_length(length, sequence, fill=0x30):
    """(PSDU, FCS good) of any length: a QoS data frame from 30 bytes, bytes and a CRC-32
    from 4, and bytes alone below that."""
    if length >= 30:
        return mac.frame_with_length(OWN_ADDRESS, PEER_ADDRESS, length, sequence, fill), True
    body = bytes((fill + 7 * k + sequence) & 0xFF for k in range(max(0, length - 4)))
    if length >= 4:
        return body + zlib.crc32(body).to_bytes(4, "little"), True
    return bytes((fill + 7 * k + sequence) & 0xFF for k in range(length)), False
