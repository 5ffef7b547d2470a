#!/usr/bin/env python3
"""Equalizer output streams and double-precision window references for the tg_srcmon testbench."""
import argparse
import os

import numpy as np

SKIP = 8
LAGS = range(-3, 4)


def qpsk(rng, n):
    return 512.0 * (rng.choice([-1.0, 1.0], n) + 1j * rng.choice([-1.0, 1.0], n))


def quantize(z):
    return np.clip(np.round(z.real), -2047, 2047) + 1j * np.clip(np.round(z.imag), -2047, 2047)


def stream(rng, nsym, vectors, kind):
    n = nsym * vectors
    x = qpsk(rng, n) + 40.0 * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    if kind == "independent":
        y = qpsk(rng, n) + 40.0 * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    elif kind == "identical":
        y = np.roll(x, 1) * np.exp(1j * np.pi / 5)
    else:
        y = 0.6 * np.roll(x, -2) * np.exp(-1j * 0.7) + 0.8 * qpsk(rng, n)
    return quantize(x), quantize(y)


def windows(x, y, nsym, win_log2):
    """Per-symbol averages of c(d), Px and Py in units of 32 LSB^2 for every full window."""
    vectors = len(x) // nsym
    length = 1 << win_log2
    rows = []
    for start in range(SKIP, vectors - length + 1, length):
        lo = start * nsym
        hi = (start + length) * nsym
        row = []
        for d in LAGS:
            total = 0j
            if d >= 0:
                n = np.arange(lo, hi)
                total = np.sum(x[n] * np.conj(y[n - d]))
            else:
                n = np.arange(lo, hi)
                total = np.sum(x[n + d] * np.conj(y[n]))
            row += [total.real, total.imag]
        row.append(np.sum(np.abs(x[lo:hi]) ** 2))
        row.append(np.sum(np.abs(y[lo:hi]) ** 2))
        rows.append(np.array(row) / (nsym * length * 32.0))
    return np.array(rows)


def pack(x, y, nsym):
    vectors = len(x) // nsym
    data = np.zeros((vectors, 2, nsym, 2), dtype=np.int16)
    data[:, 0, :, 0] = x.real.reshape(vectors, nsym)
    data[:, 0, :, 1] = x.imag.reshape(vectors, nsym)
    data[:, 1, :, 0] = y.real.reshape(vectors, nsym)
    data[:, 1, :, 1] = y.imag.reshape(vectors, nsym)
    return data


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ns", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    nsym = args.ns // 2
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    params = {"corr_win_log2": 2, "loss_win_log2": 3, "vectors": 200}
    for kind in ("correlated", "independent", "identical"):
        x, y = stream(rng, nsym, params["vectors"], kind)
        pack(x, y, nsym).tofile(os.path.join(args.out, f"srcmon_{kind}_in.bin"))
        win_log2 = params["corr_win_log2"] if kind == "correlated" else params["loss_win_log2"]
        windows(x, y, nsym, win_log2).tofile(os.path.join(args.out, f"srcmon_{kind}_ref.bin"))
    with open(os.path.join(args.out, "srcmon_params.txt"), "w") as f:
        for key, value in params.items():
            f.write(f"{key} {value}\n")


if __name__ == "__main__":
    main()
