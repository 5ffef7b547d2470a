#!/usr/bin/env python3
"""tg_frm's quadrant rule replayed on tg_cpr's output of a top-level run, with false slips counted."""

import argparse
import functools
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))
import framing  # noqa: E402
import refchain  # noqa: E402
import stages  # noqa: E402


def quadrant(values):
    """Quadrant number of the framing from the signs, zero counted as positive."""
    sign_i = (values.real < 0).astype(int)
    sign_q = (values.imag < 0).astype(int)
    return (sign_q << 1) | (sign_i ^ sign_q)


def decide(values, mode):
    if mode == framing.QPSK:
        return np.where(values.real < 0, -1, 1) + 1j * np.where(values.imag < 0, -1, 1)
    level = lambda x: np.where(np.abs(x) < 2, 1, 3) * np.where(x < 0, -1, 1)  # noqa: E731
    return level(values.real) + 1j * level(values.imag)


def streams(folder, frame, from_cycle, window=None):
    """Lane-0 offsets u and data symbols of each output polarization, one row per superframe, from
    tg_cpr's output or from a double-precision search with the given half window on its input."""
    dumped = stages.read_dump(os.path.join(folder, "dump.txt"), frame.nsym)
    if window is None:
        cycles, output = dumped["C"]
        signals = output[:, cycles >= from_cycle]
    else:
        cycles, rotated = dumped["F"]
        signals = refchain.blind_phase_search(rotated[:, cycles >= from_cycle], half_window=window)
    _, start, swap, conj = refchain.hunt(signals[:, : 4 * frame.length], frame)
    ordered = [signals[swap], signals[1 - swap]]
    if conj:
        ordered = [np.conj(value) for value in ordered]
    offsets, data, misses = [], [], []
    for pol, name in enumerate(("x", "y")):
        # Header check in lock: pilot 63, the first L header symbols and the symbol after them
        length = min(frame.nsym, 16)
        checked = np.concatenate([frame.known[name]["pilots"][-1:], frame.known[name]["header"],
                                  frame.known[name]["pilots"][:1]])[:length + 2]
        expected = (quadrant(checked[1:]) - quadrant(checked[:-1])) % 4
        rows_miss = []
        known = np.concatenate([frame.known[name]["header"][:1], frame.known[name]["pilots"]])
        base = refchain.align(ordered[pol], name, frame, start)
        rows_u, rows_data = [], []
        while base + frame.length + 1 <= len(ordered[pol]):
            # Follow a timing slip of a symbol or two, as the model's recovery does
            base = refchain.align(ordered[pol], name, frame, base, reach=2)
            superframe = ordered[pol][base:base + frame.length]
            rows_u.append((quadrant(superframe[::frame.nsym]) - quadrant(known)) % 4)
            window = np.concatenate([ordered[pol][base - frame.nsym:base - frame.nsym + 1],
                                     ordered[pol][base:base + length + 1]])
            # A near hit has at most one term missed, or two neighbors
            missed = (quadrant(window[1:]) - quadrant(window[:-1])) % 4 != expected
            near = missed.sum() <= 1 or (missed.sum() == 2 and bool(np.any(missed[1:] & missed[:-1])))
            rows_miss.append((base >= frame.nsym and bool(np.any(missed)), base >= frame.nsym and not near))
            rows_data.append(superframe[frame.data_index].reshape(framing.BLOCKS - 1, frame.nsym - 1))
            base += frame.length
        offsets.append(rows_u)
        misses.append(rows_miss)
        data.append(rows_data)
    count = min(len(offsets[0]), len(offsets[1]))
    return ([np.concatenate(rows[:count]) for rows in offsets], [rows[:count] for rows in data], count,
            [np.array(rows[:count]) for rows in misses])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="top-level run made with ARGS=+dump")
    parser.add_argument("--from-cycle", type=int, default=16000, help="first cycle of tg_cpr's output taken")
    parser.add_argument("--pairs", action="store_true", help="trust the two known symbols around a block alone")
    parser.add_argument("--double", type=int, metavar="W",
                        help="replay on a double-precision search with half window W on tg_cpr's input instead")
    args = parser.parse_args()

    with open(os.path.join(args.folder, "channel.json")) as handle:
        channel = json.load(handle)
    mode = channel["mode"]
    frame = framing.Superframe(int(channel["ns"]) // 2)
    packed, bps = refchain.payload_bits(args.folder, channel, frame)
    offsets, data, count, misses = streams(args.folder, frame, args.from_cycle, args.double)
    scale = np.sqrt(framing.mean_energy(mode)) if mode == framing.QAM16 else 1.0

    @functools.lru_cache(maxsize=None)
    def sent(superframe, pol):
        bits = (packed[superframe, :, pol][:, None] >> np.arange(bps)) & 1
        return framing.symbol_map(mode, bits.astype(np.uint8)).reshape(framing.BLOCKS - 1, frame.nsym - 1)

    def rotated(index, block, pol):
        return decide(data[pol][index][block - 1] * np.exp(-0.5j * np.pi * offsets[pol][index * 64 + block]) * scale,
                      mode)

    # Transmitted superframe of the second one recovered
    received = np.array([rotated(1, block, 0) for block in range(1, 64)])
    errors = [np.sum(received != sent(candidate, 0)) for candidate in range(len(packed))]
    first = int(np.argmin(errors)) - 1

    flagged = slips = false_slips = turned_blocks = damaged_blocks = blocks = 0
    for index in range(1, count - 1):
        superframe = first + index
        if not 0 <= superframe < len(packed):
            continue
        for block in range(1, 64):
            n = index * 64 + block
            clean = True
            slip_pols = []
            for pol in (0, 1):
                a, b, c, d, e = offsets[pol][n - 1:n + 4]
                if args.pairs:
                    clean = clean and b == c
                    if b != c:
                        slip_pols.append(pol)
                    continue
                clean = clean and a == b == c == d == e
                if a == b and b != c and c == d:
                    slip_pols.append(pol)
            blocks += 1
            if slip_pols:
                slips += 1
                # A slip is false when the quadrant of five known symbols either side is the same
                persists = any(np.bincount(offsets[pol][n - 4:n + 1], minlength=4).argmax() !=
                               np.bincount(offsets[pol][n + 1:n + 6], minlength=4).argmax() for pol in slip_pols)
                false_slips += not persists
            if not clean:
                flagged += 1
                continue
            for pol in (0, 1):
                truth = sent(superframe, pol)[block - 1]
                decided = rotated(index, block, pol)
                turned = [int(np.sum(np.abs(decided - np.round(truth * 1j ** q)) < 0.1)) for q in range(4)]
                turned_blocks += 4 * max(turned[1:]) >= 3 * (frame.nsym - 1)
                wrong = framing.symbol_demap(mode, decided) != framing.symbol_demap(mode, truth)
                damaged_blocks += 4 * int(np.sum(wrong)) > wrong.size

    print(f"{count} superframes from cycle {args.from_cycle}, {blocks} data blocks: {flagged} flagged, "
          f"{slips} slips of which {false_slips} false, {turned_blocks} unflagged block-polarizations a quadrant off, "
          f"{damaged_blocks} with more than a quarter of their bits wrong")

    # Header checks that do not hold every difference, and those that are not even a near hit, with
    # the longest run of each, per polarization
    for pol, name in enumerate(("X", "Y")):
        for column, kind in enumerate(("every difference", "near hit")):
            longest = run = 0
            for miss in misses[pol][:, column]:
                run = run + 1 if miss else 0
                longest = max(longest, run)
            print(f"{name} header checks ({kind}) missed in {misses[pol][:, column].mean():.2%} of the superframes, "
                  f"longest run {longest}")


if __name__ == "__main__":
    main()
