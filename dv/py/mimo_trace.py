#!/usr/bin/env python3
# Trace of the double-precision tg_mimo model on a run folder: source split, power, error and lock
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import refchain  # noqa: E402

COLUMNS = ("block", "share_x", "share_y", "power_x", "power_y", "error_x", "error_y", "metric", "lock", "start",
           "gear")


def source_share(h, jones):
    """Share of source 1 in the power of each output, over the band |f| < Rs/2, of the combined
    matrix of the channel's Jones matrix and the equalizer."""
    freqs = np.linspace(-0.5, 0.5, 21)
    phasor = np.exp(-1j * np.pi * freqs[:, None] * np.arange(refchain.TAPS)[None, :])
    power = np.abs(np.einsum("pqk,fk->fpq", h, phasor) @ jones) ** 2
    return np.mean(power[:, :, 0], axis=0) / np.mean(power.sum(axis=2), axis=0)


class TracedMimo(refchain.Mimo):
    """The model's Mimo with one row per chunk of blocks, and the input vectors kept for a replay."""

    jones = np.eye(2)
    keep_input = False

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.rows = []
        self.inputs = []

    def feed(self, x, y):
        if self.keep_input:
            self.inputs.append(np.stack([x, y]))
        super().feed(x, y)

    def filter(self, begin, end, counted=True):
        super().filter(begin, end, counted)
        if not counted:
            return
        symbols = np.arange(begin * self.nsym, end * self.nsym)
        power = np.abs(self.out[:, symbols]) ** 2
        error = refchain.ring_error(power, self.qam) ** 2
        share = source_share(self.h, self.jones)
        self.rows.append((end, share[0], share[1], *power.mean(axis=1), *error.mean(axis=1), self.metric,
                          float(self.locked), self.start, self.gear))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="run folder written by channel.py")
    parser.add_argument("--every", type=int, default=2048, help="print a row every this many blocks")
    parser.add_argument("--replay", action="store_true",
                        help="feed the equalizer input that an earlier trace kept, without the timing loop")
    parser.add_argument("--mimo-step", type=int, nargs=3, metavar=("SHIFT", "MIN", "MAX"))
    args = parser.parse_args()

    channel, x, y, _ = refchain.front(args.folder)
    jones = [np.array([[complex(v) for v in row] for row in channel[key]]) for key in ("rotation_out", "rotation_in")]
    TracedMimo.jones = jones[0] @ jones[1]
    ns = int(channel["ns"])
    steps = args.mimo_step or refchain.mimo_steps(ns)
    kept = os.path.join(args.folder, "mimo_input.npy")
    if args.replay:
        vectors = np.load(kept)
        mimo = TracedMimo(ns // 2, channel["mode"] == refchain.framing.QAM16, steps,
                          vectors.shape[0] * ns + 64)
        for vector in vectors:
            mimo.feed(vector[0], vector[1])
    else:
        made = []

        class Keeping(TracedMimo):
            keep_input = True

            def __init__(self, *a, **k):
                super().__init__(*a, **k)
                made.append(self)
        refchain.Mimo = Keeping
        refchain.equalize(channel, x, y, steps)
        mimo = made[0]
        np.save(kept, np.array(mimo.inputs))

    # Error columns are the model's squared CMA or RDE error, power in units of a QPSK point
    rows = np.array(mimo.rows)
    np.savetxt(os.path.join(args.folder, "mimo_trace.txt"), rows, fmt="%.4f", header=" ".join(COLUMNS))
    print("   block share_x share_y power_x power_y error_x error_y metric lock start gear")
    for row in rows:
        if int(row[0]) % args.every < mimo.period or row is rows[-1]:
            print(f"{int(row[0]):8d} {row[1]:7.3f} {row[2]:7.3f} {row[3]:7.2f} {row[4]:7.2f} {row[5]:7.3f} "
                  f"{row[6]:7.3f} {row[7]:6.0f} {int(row[8]):4d} {int(row[9]):5d} {int(row[10]):4d}")
    locks = np.nonzero(rows[:, 8])[0]
    first = int(rows[locks[0], 0]) if len(locks) else None
    print(f"first lock at block {first}, {mimo.retries} retries, {mimo.restarts} Y restarts")


if __name__ == "__main__":
    main()
