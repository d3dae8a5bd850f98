#!/usr/bin/env python3
"""Write tones of BCC and LDPC PPDUs and the beats expected on each demapper port."""

import importlib.util
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
SEED = 2718
EQ_LIMIT = 32767
MODULATION_CODE = {1: 0, 2: 1, 4: 2, 6: 3, 8: 4}
SYM_SIG1, SYM_SIG2, SYM_DATA = 2, 3, 7
SIG_1M_SYMBOLS = [2, 3, 10, 11, 12, 13]
BW_2MHZ, BW_1MHZ = 0, 4
TONES_1M = 24
BLOCK = 12
REPEAT_MASK = [1, 0, 0, 0, 0, 1, 0, 1, 0, 1, 1, 1]
MCS_OF_BITS = {1: 0, 2: 1, 4: 3, 6: 5, 8: 8}
SIG_TONES = 12
DATA_TONES = 26
PPDUS = 14
LATE_PPDUS = 5


def load_model():
    """Take the demapper arithmetic model of the chain bench."""
    spec = importlib.util.spec_from_file_location("dint_gen", HERE.parent / "dint" / "gen.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.demap


def main():
    build = Path(sys.argv[1])
    build.mkdir(parents=True, exist_ok=True)
    demap = load_model()
    rng = np.random.default_rng(SEED)

    # Draw the PPDUs. The last ones alternate their coding, and all but the final one hand the
    # context to the next PPDU as their own last data symbol starts.
    ppdus = []
    for ppdu in range(PPDUS + LATE_PPDUS):
        if ppdu < PPDUS:
            ldpc = ppdu % 2 if ppdu < 4 else int(rng.integers(0, 2))
        else:
            ldpc = (ppdu - PPDUS + 1) % 2
        bits = [1, 2, 4, 6, 8][int(rng.integers(0, 5))]
        late = PPDUS <= ppdu < PPDUS + LATE_PPDUS - 1
        n_sym = int(rng.integers(2, 4)) if late else int(rng.integers(1, 4))
        early = bool(rng.integers(0, 2))
        ppdus.append((ppdu % 16, ldpc, bits, n_sym, early, late))

    # 1 MHz PPDUs: MCS 10 with both codes, then the other modulations
    wide = len(ppdus)
    narrow = [(1, 1, 10), (0, 1, 10), (1, 1, 10), (0, 1, 10)]
    narrow += [(int(rng.integers(0, 2)), bits, MCS_OF_BITS[bits]) for bits in (1, 2, 4, 6, 8)]
    for ldpc, bits, mcs in narrow:
        ppdus.append((len(ppdus) % 16, ldpc, bits, int(rng.integers(1, 4)), False, False, mcs))

    tones = []
    beats = []
    summary = []
    context = (0, 0, 0, BW_2MHZ)
    for ppdu, (tag, ldpc, bits, n_sym, early, late, *rest) in enumerate(ppdus):
        one_mhz = ppdu >= wide
        mcs = rest[0] if one_mhz else 0
        bw = BW_1MHZ if one_mhz else BW_2MHZ
        repeat_data = one_mhz and mcs == 10

        # Switch the context at the first SIG tone or at the first data tone
        ldpc_llrs = 0
        if one_mhz:
            symbols = [(symbol, 0, True) for symbol in SIG_1M_SYMBOLS]
        else:
            symbols = [(SYM_SIG1, 0, True), (SYM_SIG2, 0, True)]
        symbols += [(SYM_DATA, index, False) for index in range(n_sym)]
        for symbol_type, data_index, sig in symbols:
            count = (TONES_1M if one_mhz else SIG_TONES if sig else DATA_TONES)
            tone_bits = 1 if sig else bits
            repeat = one_mhz and (sig or repeat_data)
            first_copy = []
            for position in range(count):
                if (early and symbol_type == SYM_SIG1) or (not sig and data_index == 0):
                    context = (tag, ldpc, mcs, bw)
                if late and not sig and data_index == n_sym - 1 and position == 0:
                    context = tuple(ppdus[ppdu + 1][:2]) + (0, BW_2MHZ)
                re = int(rng.integers(-EQ_LIMIT, EQ_LIMIT + 1)) // int(rng.integers(1, 8))
                im = int(rng.integers(-EQ_LIMIT, EQ_LIMIT + 1)) // int(rng.integers(1, 8))
                csi = int(rng.integers(40, 5000))
                last = int(position == count - 1)
                tones.append(f"{re} {im} {csi} {MODULATION_CODE[bits]} {int(sig)} {last} "
                             f"{symbol_type} {data_index} {tag} {context[1]} {context[0]} "
                             f"{context[2]} {context[3]} {bw}")
                llrs = demap(re, im, csi, tone_bits)
                port = 1 if (ldpc and not sig) else 0

                # Keep the first copy, add the second with the pattern undone, halve the sum
                if repeat and position < BLOCK:
                    first_copy.append(llrs[0])
                    continue
                if repeat:
                    index = position - BLOCK
                    second = -llrs[0] if REPEAT_MASK[index] else llrs[0]
                    total = first_copy[index] + second
                    llrs = [(total + int(total > 0)) >> 1]
                if port:
                    ldpc_llrs += len(llrs)
                beats.append(f"{port} {len(llrs)} {last} {symbol_type} {data_index} {tag} "
                             + " ".join(str(value) for value in llrs))
        summary.append(f"{tag} {ldpc} {ldpc_llrs}")
        handover = ", context handed on before its last symbol" if late else ""
        width = f"1 MHz MCS {mcs}, " if one_mhz else ""
        print(f"gen demap: PPDU {ppdu} {width}{'LDPC' if ldpc else 'BCC'}, {bits} bits per tone, "
              f"{n_sym} data symbols, {ldpc_llrs} LLRs to the LDPC port{handover}")

    (build / "demap_tones.txt").write_text(f"{len(tones)}\n" + "\n".join(tones) + "\n")
    (build / "demap_beats.txt").write_text(f"{len(beats)}\n" + "\n".join(beats) + "\n")
    (build / "demap_ppdus.txt").write_text(f"{len(summary)}\n" + "\n".join(summary) + "\n")
    print(f"gen demap: {len(tones)} tones, {sum(b[0] == '1' for b in beats)} to the LDPC port")


if __name__ == "__main__":
    main()
