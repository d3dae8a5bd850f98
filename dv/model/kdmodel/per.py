# Packet error rate of the floating-point receiver

import argparse
import sys

import numpy as np

from . import channel, mac, phy, rx, tables, tx

OWN_ADDRESS = "02:00:00:00:00:01"
PEER_ADDRESS = "02:00:00:00:00:10"


def impaired(rng, samples, width, snr_db, chains=1, cfo_hz=50e3, ppm=25.0):
    """Sensitivity channel: two taps per chain, clock and carrier offsets, AWGN."""
    padded = np.concatenate((np.zeros(300, complex), samples, np.zeros(300, complex)))
    sign = 1 if rng.integers(0, 2) else -1
    out = []
    for _ in range(chains):
        path = channel.two_tap(padded, -10.0, 1, float(rng.uniform(0, 2 * np.pi)))
        path = channel.sample_offset(path, ppm)
        path = channel.frequency_offset(path, sign * cfo_hz, width * 1e6,
                                        float(rng.uniform(0, 2 * np.pi)))
        out.append(channel.awgn(rng, path, snr_db))
    return np.stack(out, axis=1)


def packet_error_rate(width, mcs, snr_db, count, seed=1, chains=1, psdu_bytes=100, table=None,
                      ldpc=False, **options):
    """PER of the floating-point receiver; an LDPC run decodes by belief propagation."""
    table = table or tables.load()
    frame = mac.frame_with_length(OWN_ADDRESS, PEER_ADDRESS, psdu_bytes, 1)
    receiver = rx.Receiver(rx.RxConfig(width=width, ldpc_enable=ldpc, **options), table)
    rng = np.random.default_rng(seed)
    errors = 0
    for trial in range(count):
        ppdu = tx.Ppdu(width=width, mcs=mcs, psdu=frame, seed=1 + trial % 127, ldpc=ldpc)
        signal = impaired(rng, tx.transmit(ppdu, table).samples, width, snr_db, chains)
        found = receiver.receive(signal)
        good = (len(found) == 1 and found[0].reason == "good" and found[0].mpdus
                and found[0].mpdus[0].fcs_ok and found[0].mpdus[0].data == frame)
        errors += not good
    return errors / count


def main(argv=None):
    parser = argparse.ArgumentParser(description="PER of the floating-point receiver")
    parser.add_argument("--width", type=int, default=2, choices=phy.WIDTHS)
    parser.add_argument("--mcs", type=int, default=0)
    parser.add_argument("--snr", type=float, nargs="+", required=True, help="SNR points in dB")
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--chains", type=int, default=1, choices=(1, 2))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ldpc", action="store_true", help="LDPC-coded PPDUs")
    parser.add_argument("--iterations", type=int, default=50,
                        help="belief-propagation iterations of an LDPC codeword")
    parser.add_argument("--phase-gain", type=float, default=1.0)
    parser.add_argument("--slope-gain", type=float, default=1.0)
    args = parser.parse_args(argv)
    table = tables.load()
    for snr in args.snr:
        per = packet_error_rate(args.width, args.mcs, snr, args.count, args.seed, args.chains,
                                table=table, ldpc=args.ldpc, phase_gain=args.phase_gain,
                                slope_gain=args.slope_gain, ldpc_iterations=args.iterations)
        coding = "LDPC" if args.ldpc else "BCC"
        print(f"{args.width} MHz MCS {args.mcs} {coding} chains {args.chains} gains {args.phase_gain:g}/"
              f"{args.slope_gain:g} SNR {snr:5.1f} dB "
              f"PER {per:.3f} ({args.count} PPDUs)", flush=True)


if __name__ == "__main__":
    sys.exit(main())
