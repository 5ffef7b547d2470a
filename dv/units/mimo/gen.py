#!/usr/bin/env python3
"""Stimulus and double-precision CMA reference for the tg_mimo testbench."""
import argparse
import os

import numpy as np

TAPS = 15
# 16QAM ring radii squared at +-229 and +-687 per component, normalized to 512 LSB
RDE_RINGS = (2 * 229.0**2 / 2**18, (229.0**2 + 687.0**2) / 2**18, 2 * 687.0**2 / 2**18)
CENTER = 7
AMPLITUDE = 512.0
SPIKE = 4044


def raised_cosine(rolloff, span):
    t = np.arange(-span * 2, span * 2 + 1) / 2.0
    h = np.sinc(t) * np.cos(np.pi * rolloff * t)
    den = 1.0 - (2.0 * rolloff * t) ** 2
    edge = np.abs(den) < 1e-9
    den[edge] = 1.0
    h = h / den
    h[edge] = np.pi / 4 * np.sinc(1.0 / (2 * rolloff))
    return h


def channel_samples(rng, symbols, snr_db, levels=(-1.0, 1.0)):
    """Dual-polarization QPSK or 16QAM at two samples per symbol through rotation, DGD and rotation."""
    n_sym = symbols
    data = rng.choice(levels, size=(2, n_sym)) + 1j * rng.choice(levels, size=(2, n_sym))
    up = np.zeros((2, 2 * n_sym), dtype=complex)
    up[:, 0::2] = data
    pulse = raised_cosine(0.1, 24)
    sig = np.array([np.convolve(up[p], pulse, mode="same") for p in range(2)])

    def rotation(theta, phi):
        c, s = np.cos(theta), np.sin(theta)
        return np.array([[c, -s * np.exp(-1j * phi)], [s * np.exp(1j * phi), c]])

    sig = rotation(np.radians(30.0), np.radians(40.0)) @ sig
    # DGD of a quarter symbol, applied as a linear phase in frequency
    freq = np.fft.fftfreq(sig.shape[1])
    tau = 0.5
    spec = np.fft.fft(sig, axis=1)
    spec[0] *= np.exp(-1j * np.pi * freq * tau)
    spec[1] *= np.exp(1j * np.pi * freq * tau)
    sig = np.fft.ifft(spec, axis=1)
    sig = rotation(np.radians(25.0), np.radians(-70.0)) @ sig
    power = np.mean(np.abs(sig) ** 2)
    noise = np.sqrt(power / 10 ** (snr_db / 10) / 2)
    sig = sig + noise * (rng.standard_normal(sig.shape) + 1j * rng.standard_normal(sig.shape))
    rms = np.sqrt(np.mean(np.abs(sig) ** 2) / 2)
    sig = sig * (AMPLITUDE / rms)
    re = np.clip(np.round(sig.real), -2048, 2047)
    im = np.clip(np.round(sig.imag), -2048, 2047)
    return re + 1j * im


def ring_error(power, rde, cma_r2):
    """CMA error, or RDE error against the nearest ring, in normalized units."""
    if not rde:
        return cma_r2 - power
    rings = np.array(RDE_RINGS)
    mid1 = (rings[0] + rings[1]) / 2
    mid2 = (rings[1] + rings[2]) / 2
    radius = np.where(power < mid1, rings[0], np.where(power < mid2, rings[1], rings[2]))
    return radius - power


def cma_reference(samples, ns, vectors, mu_shift, cma_r2=2.0, rde_from=None, steps=None):
    """Block-averaged CMA (then RDE from block rde_from) with the unit's update schedule: update j
    sums blocks period j .. period j + period - 1 and reaches the taps 18 blocks after the last one.

    steps = (min, max) turns on per-tap steps: a level in eighths of an octave per real tap
    component, one eighth down when the block gradient agrees in sign with its smoothed value and
    two eighths up when it does not, applied two vectors later than the fixed step.
    """
    nsym = ns // 2
    lanes = np.arange(0, nsym, 4)
    x = samples / AMPLITUDE
    h = np.zeros((4, TAPS), dtype=complex)
    h[0, CENTER] = SPIKE / 4096.0
    h[3, CENTER] = SPIKE / 4096.0
    step = 2.0 ** -(5 + mu_shift)
    n_idx = np.arange(nsym)[:, None]
    k_idx = np.arange(TAPS)[None, :]
    offsets = 2 * n_idx + 7 - k_idx
    pending = {}
    grad = np.zeros((4, TAPS), dtype=complex)
    # Blocks per update: four, sixteen at NS = 8 and eight at NS = 16
    period = 4 if nsym >= 16 else 64 // nsym
    delay = 18
    if steps is not None:
        delay = 20
        level = np.full((4, TAPS, 2), float(np.clip(8 * mu_shift, 8 * steps[0], 8 * steps[1])))
        smooth = np.zeros((4, TAPS, 2))
    errors = np.full(vectors, np.nan)
    for u in range(1, vectors - 1):
        if u in pending:
            h = h + pending.pop(u)
        idx = u * ns + offsets
        win = x[:, idx]  # [pol][n][k]
        out = np.zeros((2, nsym), dtype=complex)
        for p in range(2):
            out[p] = np.sum(h[2 * p][None, :] * win[0] + h[2 * p + 1][None, :] * win[1], axis=1)
        rde = rde_from is not None and u + 8 >= rde_from
        errors[u] = np.mean(ring_error(np.abs(out) ** 2, rde_from is not None, cma_r2) ** 2)
        if u < period:
            continue
        if u % period == 0:
            grad[:] = 0
        # The block's gradient lanes start at lane u mod 4 (MUCMA is not modelled)
        block_lanes = lanes + u % 4
        e = ring_error(np.abs(out[:, block_lanes]) ** 2, rde, cma_r2)
        z = e * out[:, block_lanes]
        for f in range(4):
            p, q = f >> 1, f & 1
            grad[f] += np.sum(z[p][:, None] * np.conj(win[q][block_lanes]), axis=0)
        if u % period == period - 1:
            if steps is None:
                pending[u + delay] = step * grad.copy()
                continue
            g = np.stack([grad.real, grad.imag], axis=-1)
            d = 2.0 ** (-5 - level / 8) * g
            pending[u + delay] = d[..., 0] + 1j * d[..., 1]
            known = smooth != 0
            agree = known & ((g < 0) == (smooth < 0))
            level = np.where(agree, np.maximum(8 * steps[0], level - 1), level)
            level = np.where(known & ~agree, np.minimum(8 * steps[1], level + 2), level)
            smooth = smooth + (g - smooth) / 4
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ns", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    parser.add_argument("--vectors", type=int, default=0)
    args = parser.parse_args()
    ns = args.ns
    vectors = args.vectors or 3000
    mu_shift = 4
    rng = np.random.default_rng(args.seed)
    samples = channel_samples(rng, vectors * ns // 2 + 64, 20.0)[:, : vectors * ns]
    errors = cma_reference(samples, ns, vectors, mu_shift)
    os.makedirs(args.out, exist_ok=True)
    stim = np.zeros((vectors, 2, ns, 2), dtype=np.int16)
    for p in range(2):
        blocks = samples[p].reshape(vectors, ns)
        stim[:, p, :, 0] = blocks.real
        stim[:, p, :, 1] = blocks.imag
    stim.tofile(os.path.join(args.out, "mimo_cma_in.bin"))
    errors.astype(np.float64).tofile(os.path.join(args.out, "mimo_cma_ref.bin"))
    step_errors = cma_reference(samples, ns, vectors, mu_shift, steps=(3, 8))
    step_errors.astype(np.float64).tofile(os.path.join(args.out, "mimo_step_ref.bin"))

    # 16QAM: CMA first, RDE from vector rde_from on
    rde_shift = 5
    rde_from = vectors // 2
    qam = channel_samples(rng, vectors * ns // 2 + 64, 25.0, (-3.0, -1.0, 1.0, 3.0))[:, : vectors * ns]
    rde_errors = cma_reference(qam, ns, vectors, rde_shift, cma_r2=2.64, rde_from=rde_from)
    for p in range(2):
        blocks = qam[p].reshape(vectors, ns)
        stim[:, p, :, 0] = blocks.real
        stim[:, p, :, 1] = blocks.imag
    stim.tofile(os.path.join(args.out, "mimo_rde_in.bin"))
    rde_errors.astype(np.float64).tofile(os.path.join(args.out, "mimo_rde_ref.bin"))
    with open(os.path.join(args.out, "mimo_params.txt"), "w") as f:
        f.write(f"vectors {vectors}\nmu_shift {mu_shift}\nrde_mu_shift {rde_shift}\nrde_from {rde_from}\n")
        f.write("step_min 3\nstep_max 8\n")


if __name__ == "__main__":
    main()
