#!/usr/bin/env python3
"""Stimulus and double-precision references for the tg_cdc testbench."""

import argparse
import os

import numpy as np

RMS = 512.0
COEF_ONE = 4096


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ns", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    return parser.parse_args()


class Geometry:
    def __init__(self, ns):
        self.ns = ns
        self.n = 8 * ns
        self.p = 2 * ns
        self.log_n = int(np.log2(self.n))
        self.log_p = int(np.log2(self.p))
        self.stages = (self.log_p + 1) // 2
        self.sb = self.log_n // 2 - 2

    def digit_reverse(self, k2):
        lane = 0
        for stage in range(self.stages):
            width = 1 if (stage == self.stages - 1 and self.log_p % 2) else 2
            digit = (k2 >> (2 * stage)) & ((1 << width) - 1)
            lane |= digit << (self.log_p - 2 * stage - width)
        return lane

    def storage_order(self):
        """position[q] = natural bin index stored at position q."""
        order = np.zeros(self.n, dtype=np.int64)
        for k in range(self.n):
            q = (k % 4) * self.p + self.digit_reverse(k // 4)
            order[q] = k
        return order


def gaussian_samples(rng, vectors, ns, rms=RMS):
    data = np.rint(rng.normal(0.0, rms, size=(vectors, 2, ns, 2)))
    return np.clip(data, -2048, 2047).astype(np.int16)


def full_scale_samples(rng, vectors, ns):
    data = rng.choice([-2048, 2047], size=(vectors, 2, ns, 2))
    return data.astype(np.int16)


def to_complex(data):
    return data[..., 0].astype(np.float64) + 1j * data[..., 1].astype(np.float64)


def blocks_of(samples, geo):
    """samples: complex [vectors, pol, ns]; returns [blocks, pol, n] with zero history."""
    vectors = samples.shape[0]
    padded = np.concatenate([np.zeros((2, 2, geo.ns), complex), samples], axis=0)
    count = (vectors - 6) // 6 + 1
    out = np.zeros((count, 2, geo.n), complex)
    for block in range(count):
        chunk = padded[6 * block:6 * block + 8]
        out[block] = chunk.transpose(1, 0, 2).reshape(2, geo.n)
    return out


def overlap_save(samples, coef, geo):
    """Equalized vectors j (index = input vector index), double precision."""
    vectors = samples.shape[0]
    blocks = blocks_of(samples, geo)
    result = np.full((vectors, 2, geo.ns), np.nan, complex)
    for block in range(blocks.shape[0]):
        spectrum = np.fft.fft(blocks[block], axis=-1) * coef[None, :]
        time = np.fft.ifft(spectrum, axis=-1)
        for slot in range(6):
            j = 6 * block - 1 + slot
            if 0 <= j < vectors:
                lo = geo.ns * (slot + 1)
                result[j] = time[:, lo:lo + geo.ns]
    return result


def quantize(coef):
    re = np.clip(np.rint(coef.real * COEF_ONE), -8192, 8191)
    im = np.clip(np.rint(coef.imag * COEF_ONE), -8192, 8191)
    return np.stack([re, im], axis=-1).astype(np.int16)


def dequantize(words):
    return (words[:, 0] + 1j * words[:, 1]) / COEF_ONE


def cd_coefficients(geo, spread):
    """Inverse of exp(-j D lambda^2/(4 pi c) w^2 z); spread = D z lambda^2 fs^2 / c in samples."""
    freq = np.fft.fftfreq(geo.n)
    return np.exp(1j * np.pi * spread * freq ** 2)


def write(path, array, dtype):
    np.ascontiguousarray(array, dtype=dtype).tofile(path)


def reference_out(samples, coef_words, geo):
    ref = overlap_save(to_complex(samples), dequantize(coef_words), geo)
    return np.stack([ref.real, ref.imag], axis=-1)


def main():
    args = parse_args()
    geo = Geometry(args.ns)
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    out = lambda name: os.path.join(args.out, "cdc_" + name)
    order = geo.storage_order()
    params = {}

    # forward bins: Gaussian blocks and a few full-scale blocks
    vectors = 6 * 24
    samples = gaussian_samples(rng, vectors, geo.ns)
    samples[6 * 20:] = full_scale_samples(rng, vectors - 6 * 20, geo.ns)
    samples[6 * 22:6 * 23] = -2048
    sign = np.where(np.arange(geo.ns) % 2 == 0, -2048, 2047).astype(np.int16)
    samples[6 * 23:] = sign[None, None, :, None]
    blocks = blocks_of(to_complex(samples), geo)
    bins = np.fft.fft(blocks[:, 0, :], axis=-1)[:, order] / 2.0 ** geo.sb
    write(out("fft_in.bin"), samples, np.int16)
    write(out("fft_bins.bin"), np.stack([bins.real, bins.imag], axis=-1), np.float64)

    # spectrum sums over a bin range, both polarizations
    lo, hi = max(1, geo.n // 16), geo.n // 4
    spectrum = np.fft.fft(blocks, axis=-1)
    power = np.sum(np.abs(spectrum) ** 2, axis=1) / geo.n
    k = np.arange(lo, hi + 1)
    spec = np.stack([power[:, k].sum(axis=1), power[:, (-k) % geo.n].sum(axis=1)], axis=-1)
    write(out("spec.bin"), spec, np.float64)
    params["spec_lo"] = lo
    params["spec_hi"] = hi

    # traffic for the filter tests
    vectors = 6 * 60
    samples = gaussian_samples(rng, vectors, geo.ns)
    write(out("traffic_in.bin"), samples, np.int16)

    unit = quantize(np.ones(geo.n, complex))
    write(out("unit_coef.bin"), unit, np.int16)

    spread = 2 * geo.ns
    params["cd_spread"] = spread
    cd = quantize(cd_coefficients(geo, spread))
    write(out("cd_coef.bin"), cd, np.int16)
    write(out("cd_ref.bin"), reference_out(samples, cd, geo), np.float64)
    ideal = overlap_save(to_complex(samples), cd_coefficients(geo, spread), geo)
    write(out("cd_ideal.bin"), np.stack([ideal.real, ideal.imag], axis=-1), np.float64)

    magnitude = rng.uniform(0.0, 1.0, geo.n)
    phase = rng.uniform(-np.pi, np.pi, geo.n)
    rand = quantize(magnitude * np.exp(1j * phase))
    write(out("rand_coef.bin"), rand, np.int16)
    write(out("rand_ref.bin"), reference_out(samples, rand, geo), np.float64)

    # long traffic for bubbles and the ADC idle cycle, same coefficients
    long_samples = gaussian_samples(rng, 6 * 400, geo.ns)
    write(out("long_in.bin"), long_samples, np.int16)
    write(out("long_ref.bin"), reference_out(long_samples, rand, geo), np.float64)

    with open(out("params.txt"), "w") as handle:
        for key, value in params.items():
            handle.write(f"{key} {value}\n")


if __name__ == "__main__":
    main()
