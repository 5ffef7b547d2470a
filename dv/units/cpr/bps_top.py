#!/usr/bin/env python3
"""tg_cpr in a top-level run against a double-precision search on tg_cpr's own input."""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))
import framing  # noqa: E402
import refchain  # noqa: E402
import stages  # noqa: E402


def true_slips(signals, frame):
    """Quarter-turn changes of the header and pilot quadrants that hold for at least five of nine known symbols."""
    _, start, swap, conj = refchain.hunt(signals[:, : 4 * frame.length], frame)
    ordered = [signals[swap], signals[1 - swap]]
    if conj:
        ordered = [np.conj(value) for value in ordered]
    counts = []
    for pol, name in enumerate(("x", "y")):
        base = refchain.align(ordered[pol], name, frame, start)
        turns = []
        for index in range((len(ordered[pol]) - base) // frame.length - 1):
            superframe = ordered[pol][base + index * frame.length:base + (index + 1) * frame.length]
            turns.append(refchain.quadrant(np.sum(superframe[: frame.nsym] * np.conj(frame.known[name]["header"]))))
            turns.extend(refchain.quadrant(superframe[frame.pilot_index] * np.conj(frame.known[name]["pilots"])))
        turns = np.array(turns)
        majority = np.array([np.bincount(turns[i - 4:i + 5], minlength=4).argmax() for i in range(4, len(turns) - 4)])
        counts.append(int(np.count_nonzero(majority[1:] != majority[:-1])))
    return counts


def report(name, signals, frame, channel, folder):
    result, _ = refchain.recover(signals, frame, channel, folder, 0)
    slips = true_slips(signals, frame)
    print(f"{name:30s} BER {result['bit_errors'] / result['bits']:.3e}  suspect blocks {result['suspect_blocks']:5d}  "
          f"quarter-turn slips {slips[0]:3d} X {slips[1]:3d} Y  SNR {result['mon_snr_db']:.2f}  Q {result['mon_q_db']:.2f} dB")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="top-level run made with +dump")
    parser.add_argument("--from-cycle", type=int, default=14000, help="first cycle of the design's symbols")
    parser.add_argument("--window", type=int, default=8, help="half window W of the double-precision search")
    args = parser.parse_args()

    with open(os.path.join(args.folder, "channel.json")) as handle:
        channel = json.load(handle)
    if channel["mode"] != framing.QAM16:
        sys.exit("bps_top: the run is not 16QAM")
    frame = framing.Superframe(int(channel["ns"]) // 2)
    dumped = stages.read_dump(os.path.join(args.folder, "dump.txt"), frame.nsym)
    cycles, output = dumped["C"]
    report("design tg_cpr", output[:, cycles >= args.from_cycle], frame, channel, args.folder)
    cycles, rotated = dumped["F"]
    searched = refchain.blind_phase_search(rotated[:, cycles >= args.from_cycle], half_window=args.window)
    report(f"double precision, W = {args.window}", searched, frame, channel, args.folder)


if __name__ == "__main__":
    main()
