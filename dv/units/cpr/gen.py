#!/usr/bin/env python3
"""Stimulus and bit-true reference for the tg_cpr unit testbench."""

import argparse
import math
import os

import numpy as np

RS = 34.13e9
LINEWIDTH = 500e3
QPSK_LEVEL = 512
WMAX = 15
FILL = 16

ATAN_STEPS = [round(2**20 * math.atan(2.0**-i) / (2 * math.pi)) for i in range(12)]
SINE = np.array([round(8191 * math.sin(2 * math.pi * i / 4096)) for i in range(1025)], dtype=np.int64)


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def sat(x, w):
    return np.clip(x, -(1 << (w - 1)), (1 << (w - 1)) - 1)


def fourth_power(a, b):
    u_re = sat(rnd(a * a - b * b, 11), 12)
    u_im = sat(rnd(a * b, 10), 12)
    v_re = sat(rnd(u_re * u_re - u_im * u_im, 7), 16)
    v_im = sat(rnd(u_re * u_im, 6), 16)
    mag = np.minimum(rnd(u_re * u_re + u_im * u_im, 7), 65535)
    return v_re, v_im, mag


def cordic(x, y):
    zero = (x == 0) & (y == 0)
    x = x.astype(np.int64).copy()
    y = y.astype(np.int64).copy()
    z = np.zeros_like(x)
    neg = x < 0
    x[neg], y[neg], z[neg] = -x[neg], -y[neg], 1 << 19
    for i, step in enumerate(ATAN_STEPS):
        up = y >= 0
        x_new = np.where(up, x + (y >> i), x - (y >> i))
        y_new = np.where(up, y - (x >> i), y + (x >> i))
        z = np.where(up, z + step, z - step) & 0xFFFFF
        x, y = x_new, y_new
    angle = np.where(zero, 0, ((z + 8) >> 4) & 0xFFFF)
    return angle, x


def sincos(p):
    n = ((p + 8) >> 4) & 4095
    q = n >> 10
    r = n & 1023
    t_r = SINE[r]
    t_m = SINE[1024 - r]
    sin = np.select([q == 0, q == 1, q == 2], [t_r, t_m, -t_r], -t_m)
    cos = np.select([q == 0, q == 1, q == 2], [t_m, -t_r, -t_m], t_r)
    return cos, sin


def derotate(a, b, p):
    c, s = sincos(p)
    re = sat((a * c + b * s + 4096) >> 13, 12)
    im = sat((b * c - a * s + 4096) >> 13, 12)
    return re, im


def estimate(a, b, window):
    """Raw phase estimate phi for every symbol, -1 where the window is incomplete."""
    v_re, v_im, _ = fourth_power(a, b)
    n = len(a)
    s_re = np.zeros(n, dtype=np.int64)
    s_im = np.zeros(n, dtype=np.int64)
    for d in range(-window, window + 1):
        s_re += np.roll(v_re, -d)
        s_im += np.roll(v_im, -d)
    theta, _ = cordic(s_re, s_im)
    shifted = (theta + 32768) & 0xFFFF
    signed = np.where(shifted >= 32768, shifted - 65536, shifted)
    return signed >> 2


def level_error(v):
    return np.select([v >= 28, v >= 0, v >= -28], [v - 42, v - 14, v + 14], v + 42)


def search(a, b, window):
    """Blind phase search over 32 test phases, -8192 to 7680 in steps of 512."""
    n = len(a)
    a_r = sat(rnd(a, 4), 8)
    b_r = sat(rnd(b, 4), 8)
    sums = np.zeros((32, n), dtype=np.int64)
    for t in range(32):
        angle = math.pi * (t - 16) / 64
        cos = round(64 * math.cos(angle))
        sin = round(64 * math.sin(angle))
        re = sat(rnd(a_r * cos + b_r * sin, 6), 9)
        im = sat(rnd(b_r * cos - a_r * sin, 6), 9)
        e_re = sat(level_error(re), 5)
        e_im = sat(level_error(im), 5)
        dist = sat(rnd(e_re * e_re + e_im * e_im, 3), 6)
        for d in range(-window, window + 1):
            sums[t] += np.roll(dist, -d)
    best = np.argmin(sums, axis=0)
    return (best - 16) * 512


def search_double(a, b, window):
    """Double-precision blind phase search with the same test phases, window and unwrap."""
    y = a + 1j * b
    sums = []
    for t in range(32):
        r = y * np.exp(-1j * math.pi * (t - 16) / 64)
        e_re = r.real - (2 * np.clip(np.floor(r.real / 458), -2, 1) + 1) * 229
        e_im = r.imag - (2 * np.clip(np.floor(r.imag / 458), -2, 1) + 1) * 229
        sums.append(np.convolve(e_re**2 + e_im**2, np.ones(2 * window + 1), mode="same"))
    estimate = math.pi * (np.argmin(np.array(sums), axis=0) - 16) / 64
    return y * np.exp(-1j * np.unwrap(4 * estimate) / 4)


def level_index(v):
    return np.select([v >= 458, v >= 0, v >= -458], [3, 2, 1], 0)


def symbol_errors(out, bits, start, end):
    """Errors after the best constant quarter turn, decided as the testbench does."""
    best = None
    for turn in range(4):
        r = out[start:end] * 1j**turn
        errors = int(np.sum(4 + level_index(r.real) + 4 * level_index(r.imag) != bits[start:end]))
        best = errors if best is None else min(best, errors)
    return best


def unwrap(phi, start):
    psi = np.zeros_like(phi)
    last_phi = 0
    last_psi = 0
    for g in range(start, len(phi)):
        d = ((int(phi[g]) - last_phi + 8192) % 16384) - 8192
        last_psi = (last_psi + d) % 65536
        last_phi = int(phi[g])
        psi[g] = last_psi
    return psi


def make_channel(rng, nsym_total, snr_db, offset_rad, freq, qam=False):
    """QPSK symbols are coded as (re < 0) + 2 (im < 0), 16QAM as 4 + re index + 4 im index."""
    bits = rng.integers(0, 4, size=nsym_total)
    sym = ((1 - 2 * (bits & 1)) + 1j * (1 - 2 * (bits >> 1))) / math.sqrt(2)
    if qam:
        levels = np.array([-3, -1, 1, 3])
        i_re = rng.integers(0, 4, size=nsym_total)
        i_im = rng.integers(0, 4, size=nsym_total)
        sym = (levels[i_re] + 1j * levels[i_im]) * 229 / (QPSK_LEVEL * math.sqrt(2))
        bits = 4 + i_re + 4 * i_im
    sigma = math.sqrt(2 * math.pi * 2 * LINEWIDTH / RS)
    phase = np.cumsum(rng.normal(0.0, sigma, nsym_total)) + offset_rad
    phase += 2 * math.pi * freq * np.arange(nsym_total)
    noise_sigma = math.sqrt(np.mean(np.abs(sym) ** 2) * 10 ** (-snr_db / 10) / 2)
    noise = rng.normal(0, noise_sigma, nsym_total) + 1j * rng.normal(0, noise_sigma, nsym_total)
    rx = (sym * np.exp(1j * phase) + noise) * QPSK_LEVEL * math.sqrt(2)
    a = np.clip(np.round(rx.real), -2048, 2047).astype(np.int64)
    b = np.clip(np.round(rx.imag), -2048, 2047).astype(np.int64)
    return a, b, bits


def write_case(path, nsym, vectors, pols, start, window):
    """Inputs, expected outputs from vector start on, and transmitted bits."""
    with open(path, "w") as f:
        f.write(f"{vectors} {start} {window}\n")
        for n in range(vectors):
            fields = []
            for a, b, exp_re, exp_im, bits in pols:
                sl = slice(n * nsym, (n + 1) * nsym)
                fields += [f"{x} {y}" for x, y in zip(a[sl], b[sl])]
                fields += [f"{x} {y}" for x, y in zip(exp_re[sl], exp_im[sl])]
                fields += [str(x) for x in bits[sl]]
            f.write(" ".join(fields) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ns", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()

    nsym = args.ns // 2
    look = -(-WMAX // nsym)
    levels = (nsym - 1).bit_length()
    # warm-up count less the estimate's latency ahead of the unwrap
    unwrap_start = (FILL + 2 * look + levels + 23) - (20 + look + levels)
    rng = np.random.default_rng(args.seed)
    vectors = 1500 if args.ns <= 16 else 200

    cases = [
        # name, window, snr, x offset, y offset, frequency, restart vector, mode, lock ratio
        ("ref", 10, 14.0, 0.3, 0.3 + math.pi / 4, 0.0, None, 0, 0.5),
        ("wide", 15, 12.0, -1.0, 2.0, 2e-4, None, 0, 0.5),
        ("narrow", 3, 18.0, 0.7, -0.4, 0.0, None, 0, 0.5),
        ("restart", 10, 14.0, 0.1, 1.1, 0.0, vectors // 2, 0, 0.5),
        ("qam", 12, 20.0, 0.2, 0.2 + math.pi / 4, 0.0, None, 1, 0.5),
        ("qam17", 8, 17.0, -0.5, 0.6, 0.0, None, 1, 13491 / 16384),
    ]
    for name, window, snr, off_x, off_y, freq, restart, mode, ratio in cases:
        pols = []
        reference = []
        for off in (off_x, off_y):
            a, b, bits = make_channel(rng, vectors * nsym, snr, off, freq, qam=mode == 1)
            phi = search(a, b, window) if mode == 1 else estimate(a, b, window)
            first = unwrap_start if restart is None else restart + unwrap_start
            psi = unwrap(phi, first * nsym)
            exp_re, exp_im = derotate(a, b, psi)
            pols.append((a, b, exp_re, exp_im, bits))
            # 16QAM also gets the symbol errors of a double-precision search on the same stream
            settle = (unwrap_start + 48) * nsym
            end = (vectors - look - 1) * nsym
            reference.append(symbol_errors(search_double(a, b, window), bits, settle, end) if mode == 1 else -1)
        start = unwrap_start if restart is None else restart + unwrap_start
        # the reference cannot see past the end of the stream
        write_case(os.path.join(args.out, f"cpr_{name}.txt"), nsym, vectors - look - 1, pols,
                   start, window)
        with open(os.path.join(args.out, f"cpr_{name}.cfg"), "w") as f:
            thresh = round(16384 * ratio * (1.0 if mode == 1 else 1.6468))
            f.write(f"{-1 if restart is None else restart} {mode} {thresh} {reference[0]} {reference[1]}\n")


if __name__ == "__main__":
    main()
