#!/usr/bin/env python3
"""tg_tr stimulus: raised-cosine QPSK at two samples per symbol with a fractional delay and a clock offset."""
import argparse
import os

import numpy as np

RMS_LEVEL = 512.0


def raised_cosine(t, beta):
    t = np.asarray(t, dtype=float)
    denom = 1.0 - (2.0 * beta * t) ** 2
    edge = np.isclose(denom, 0.0)
    out = np.sinc(t) * np.cos(np.pi * beta * t) / np.where(edge, 1.0, denom)
    out[edge] = np.pi / 4.0 * np.sinc(1.0 / (2.0 * beta))
    return out


def sample_qpsk(symbols, times, beta=0.1, span=24):
    """Raised-cosine pulse train evaluated at arbitrary times given in symbol periods."""
    base = np.floor(times).astype(np.int64)
    wave = np.zeros(len(times), dtype=complex)
    for offset in range(-span, span + 1):
        index = base + offset
        inside = (index >= 0) & (index < len(symbols))
        wave[inside] += symbols[index[inside]] * raised_cosine(times[inside] - index[inside], beta)
    return wave


def stream(rng, nsamples, ppm, delay, snr_db=None, rotation_deg=None, step=None):
    """Two polarizations; sample k is taken at k/2 (1 + ppm 1e-6) + delay symbols.

    With snr_db the two polarizations go through a random unitary Jones matrix and get white
    Gaussian noise at that SNR per symbol (noise power per sample 2 Ps / (Es/N0) at two samples
    per symbol). rotation_deg mixes them by a real rotation instead, and step = (sample, ppm)
    moves the clock by that much more from the given sample on.
    """
    times = np.arange(nsamples) / 2.0 * (1.0 + ppm * 1e-6) + delay + 40.0
    if step is not None:
        times = times + np.maximum(np.arange(nsamples) - step[0], 0) / 2.0 * step[1] * 1e-6
    nsym = int(times[-1]) + 80
    pols = []
    for _ in range(2):
        symbols = (rng.choice([-1.0, 1.0], nsym) + 1j * rng.choice([-1.0, 1.0], nsym))
        pols.append(sample_qpsk(symbols, times))
    if rotation_deg is not None:
        angle = np.radians(rotation_deg)
        pols = [np.cos(angle) * pols[0] - np.sin(angle) * pols[1], np.sin(angle) * pols[0] + np.cos(angle) * pols[1]]
    if snr_db is not None:
        theta = rng.uniform(0.0, np.pi / 2.0)
        phi = rng.uniform(-np.pi, np.pi, 2)
        jones = np.array([[np.cos(theta) * np.exp(1j * phi[0]), -np.sin(theta) * np.exp(-1j * phi[1])],
                          [np.sin(theta) * np.exp(1j * phi[1]), np.cos(theta) * np.exp(-1j * phi[0])]])
        pols = list(jones @ np.vstack(pols))
        power = np.mean(np.abs(np.concatenate(pols)) ** 2)
        sigma = np.sqrt(power / 10.0 ** (snr_db / 10.0))
        pols = [p + sigma * (rng.standard_normal(nsamples) + 1j * rng.standard_normal(nsamples)) for p in pols]
    scale = RMS_LEVEL / np.sqrt(np.mean(np.concatenate([p.real ** 2 for p in pols])))
    out = np.zeros((nsamples, 2, 2), dtype=np.int16)
    for index, wave in enumerate(pols):
        out[:, index, 0] = np.clip(np.round(wave.real * scale), -2048, 2047)
        out[:, index, 1] = np.clip(np.round(wave.imag * scale), -2048, 2047)
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ns", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    ns = args.ns
    os.makedirs(args.out, exist_ok=True)
    # Vectors per record: a run covers 20,000 cycles and more at any NS
    nvec = 24000
    # A rotation of 45 degrees, where the L1 contrast turns negative, and a clock step of
    # -5,000 ppm after 6,000 vectors, which the loop cannot follow
    cases = (("plus", 200.0, 0.37, {}), ("minus", -200.0, 0.81, {}), ("zero", 0.0, 0.5, {}),
             ("noisy", 200.0, 0.23, {"snr_db": 12.0}), ("rotated", 200.0, 0.37, {"rotation_deg": 45.0}),
             ("slip", 0.0, 0.5, {"step": (6000 * ns, -5000.0)}))
    for name, ppm, delay, options in cases:
        data = stream(rng, nvec * ns, ppm, delay, **options)
        # Layout: vector, polarization, sample, component
        data.reshape(nvec, ns, 2, 2).transpose(0, 2, 1, 3).tofile(os.path.join(args.out, "tr_%s.bin" % name))
    with open(os.path.join(args.out, "tr_params.txt"), "w") as handle:
        handle.write("nvec %d\n" % nvec)


if __name__ == "__main__":
    main()
