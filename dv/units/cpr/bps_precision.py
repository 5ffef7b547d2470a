#!/usr/bin/env python3
"""Q-factor penalty of the fixed-point blind phase search against a double-precision search."""

import argparse
import math

import numpy as np

RS = 34.13e9
LINEWIDTH = 500e3
INNER = 229
TESTS = 32


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s if s > 0 else x


def sat(x, w):
    return np.clip(x, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def channel(rng, count, snr_db):
    levels = np.array([-3, -1, 1, 3])
    i_re = rng.integers(0, 4, size=count)
    i_im = rng.integers(0, 4, size=count)
    sym = (levels[i_re] + 1j * levels[i_im]) * INNER
    sigma = math.sqrt(2 * math.pi * 2 * LINEWIDTH / RS)
    phase = np.cumsum(rng.normal(0.0, sigma, count)) + rng.uniform(-math.pi, math.pi)
    noise_sigma = math.sqrt(np.mean(np.abs(sym) ** 2) * 10 ** (-snr_db / 10) / 2)
    noise = noise_sigma * (rng.normal(size=count) + 1j * rng.normal(size=count))
    rx = sym * np.exp(1j * phase) + noise
    a = np.clip(np.round(rx.real), -2048, 2047).astype(np.int64)
    b = np.clip(np.round(rx.imag), -2048, 2047).astype(np.int64)
    return a, b, i_re, i_im, phase


def window_sum(d, w):
    c = np.concatenate(([0], np.cumsum(d)))
    n = len(d)
    g = np.arange(n)
    hi = np.minimum(g + w + 1, n)
    lo = np.maximum(g - w, 0)
    return c[hi] - c[lo]


def test_phases():
    return (np.arange(TESTS) - 16) * math.pi / 64


def search_double(a, b, w):
    y = a + 1j * b
    sums = []
    for p in test_phases():
        r = y * np.exp(-1j * p)
        e_re = r.real - (2 * np.clip(np.floor(r.real / (2 * INNER)), -2, 1) + 1) * INNER
        e_im = r.imag - (2 * np.clip(np.floor(r.imag / (2 * INNER)), -2, 1) + 1) * INNER
        sums.append(window_sum(e_re**2 + e_im**2, w))
    return test_phases()[np.argmin(np.array(sums), axis=0)]


def level_error(x, inner):
    return np.select([x >= 2 * inner, x >= 0, x >= -2 * inner], [x - 3 * inner, x - inner, x + inner],
                     x + 3 * inner)


def search_fixed(a, b, w, cfg):
    shift, coef, err_w, dist_shift, dist_w = cfg
    in_w = 12 - shift
    a_r = sat(rnd(a, shift), in_w)
    b_r = sat(rnd(b, shift), in_w)
    inner = round(INNER / 2**shift)
    sums = []
    for p in test_phases():
        c = round(2**coef * math.cos(p))
        s = round(2**coef * math.sin(p))
        r_re = rnd(a_r * c + b_r * s, coef)
        r_im = rnd(b_r * c - a_r * s, coef)
        e_re = sat(level_error(r_re, inner), err_w)
        e_im = sat(level_error(r_im, inner), err_w)
        dist = np.minimum(rnd(e_re * e_re + e_im * e_im, dist_shift), (1 << dist_w) - 1)
        sums.append(window_sum(dist, w))
    sums = np.array(sums)
    # lowest index on ties, as argmin does
    return test_phases()[np.argmin(sums, axis=0)]


def q_factor(a, b, i_re, i_im, estimate, truth):
    # Remove quarter-turn slips against the true phase, as the pilots do downstream
    err = estimate - truth
    err = err - (math.pi / 2) * np.round(err / (math.pi / 2))
    y = (a + 1j * b) * np.exp(-1j * (truth + err))
    qs = []
    for comp, idx in ((y.real, i_re), (y.imag, i_im)):
        mu = [comp[idx == k].mean() for k in range(4)]
        sd = [comp[idx == k].std() for k in range(4)]
        qs += [(mu[k + 1] - mu[k]) / (sd[k + 1] + sd[k]) for k in range(3)]
    return 20 * math.log10(np.mean(qs)), np.sqrt(np.mean(err**2))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--symbols", type=int, default=400000)
    parser.add_argument("--snr", type=float, default=17.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sweep", action="store_true", help="also try other precisions")
    args = parser.parse_args()

    # input shift, coefficient bits, error bits, distance shift, distance bits
    chosen = (4, 6, 5, 3, 5)
    configs = [chosen]
    if args.sweep:
        configs += [(0, 13, 12, 6, 16), (3, 7, 6, 2, 8), (4, 6, 5, 2, 6), (4, 5, 5, 3, 5), (4, 6, 5, 4, 4),
                    (5, 6, 4, 2, 4)]
    rng = np.random.default_rng(args.seed)
    a, b, i_re, i_im, truth = channel(rng, args.symbols, args.snr)
    print(f"16QAM, {args.snr} dB SNR, {LINEWIDTH / 1e3:.0f} kHz per laser, {args.symbols} symbols")
    print("W   double Q   fixed Q (shift coef err dshift dbits)   penalty")
    worst = 0.0
    for w in (6, 9, 12, 15):
        q_ref, rms_ref = q_factor(a, b, i_re, i_im, search_double(a, b, w), truth)
        for cfg in configs:
            q_fix, rms_fix = q_factor(a, b, i_re, i_im, search_fixed(a, b, w, cfg), truth)
            print(f"{w:2d}  {q_ref:8.3f}   {q_fix:8.3f} {cfg}  {q_ref - q_fix:+.3f} dB"
                  f"  (phase error rms {rms_ref:.4f} / {rms_fix:.4f} rad)")
            if cfg == chosen:
                worst = max(worst, q_ref - q_fix)
    print(f"worst penalty of the chosen precision {chosen}: {worst:.3f} dB")


if __name__ == "__main__":
    main()
