#!/usr/bin/env python3
"""tg_tr stimulus: raised-cosine QPSK at two samples per symbol with a fractional delay and a clock offset."""
import argparse
import os

import numpy as np

RMS_LEVEL = 512.0
SYMBOL_RATE_HZ = 64 * 533.333333e6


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


def stream(rng, nsamples, ppm, delay, snr_db=None, rotation_deg=None, step=None, rank_one=None):
    """Two polarizations; sample k is taken at k/2 (1 + ppm 1e-6) + delay symbols.

    With snr_db the two polarizations go through a random unitary Jones matrix and get white
    Gaussian noise at that SNR per symbol (noise power per sample 2 Ps / (Es/N0) at two samples
    per symbol). rotation_deg mixes them by a real rotation instead, and step = (sample, ppm)
    moves the clock by that much more from the given sample on. rank_one = (first, last, edge)
    hands Y over to the X output between two samples, with raised-cosine edges of edge samples,
    ahead of the noise.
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
    if rank_one is not None:
        first, last, edge = rank_one
        sample = np.arange(nsamples)
        rise = np.clip((sample - first) / edge, 0.0, 1.0)
        fall = np.clip((last - sample) / edge, 0.0, 1.0)
        weight = 0.5 - 0.5 * np.cos(np.pi * np.minimum(rise, fall))
        pols = [pols[0], (1.0 - weight) * pols[1] + weight * pols[0]]
    if snr_db is not None:
        power = np.mean(np.abs(np.concatenate(pols)) ** 2)
        sigma = np.sqrt(power / 10.0 ** (snr_db / 10.0))
        pols = [p + sigma * (rng.standard_normal(nsamples) + 1j * rng.standard_normal(nsamples)) for p in pols]
    scale = RMS_LEVEL / np.sqrt(np.mean(np.concatenate([p.real ** 2 for p in pols])))
    out = np.zeros((nsamples, 2, 2), dtype=np.int16)
    for index, wave in enumerate(pols):
        out[:, index, 0] = np.clip(np.round(wave.real * scale), -2048, 2047)
        out[:, index, 1] = np.clip(np.round(wave.imag * scale), -2048, 2047)
    return out


def tone_stream(rng, nsamples, freqs_hz, noise_rms):
    """A carrier without modulation on each polarization, at the level tg_ingress delivers, with
    white Gaussian noise of noise_rms per component (one ADC LSB under a CW of 40 and 30 LSB)."""
    rate = 2.0 * SYMBOL_RATE_HZ
    out = np.zeros((nsamples, 2, 2), dtype=np.int16)
    for index, (freq, sigma) in enumerate(zip(freqs_hz, noise_rms)):
        phase = 2.0 * np.pi * freq / rate * np.arange(nsamples) + rng.uniform(-np.pi, np.pi)
        wave = RMS_LEVEL * np.sqrt(2.0) * np.exp(1j * phase)
        wave = wave + sigma * (rng.standard_normal(nsamples) + 1j * rng.standard_normal(nsamples))
        out[:, index, 0] = np.clip(np.round(wave.real), -2048, 2047)
        out[:, index, 1] = np.clip(np.round(wave.imag), -2048, 2047)
    return out


def pmd_stream(rng, nsamples, dgd, state, pdl_db):
    """Two polarizations through DGD with principal states at an angle or circular, then PDL on
    an axis at 45 degrees to X and Y. dgd is in symbols and split evenly around the nominal
    instants, so the principal-state midpoint is the symbol instant. Each polarization is scaled
    to an RMS of RMS_LEVEL per component, as tg_ingress delivers it."""
    times = np.arange(nsamples) / 2.0 + 40.0
    nsym = int(times[-1]) + 80
    symbols = [rng.choice([-1.0, 1.0], nsym) + 1j * rng.choice([-1.0, 1.0], nsym) for _ in range(2)]
    slow = sample_qpsk(symbols[0], times - dgd / 2.0)
    fast = sample_qpsk(symbols[1], times + dgd / 2.0)
    first, second = principal_states(state)
    pols = np.outer(first, slow) + np.outer(second, fast)
    pols = pdl_matrix(pdl_db) @ pols
    out = np.zeros((nsamples, 2, 2), dtype=np.int16)
    for index in range(2):
        scale = RMS_LEVEL / np.sqrt(np.mean(pols[index].real ** 2 + pols[index].imag ** 2) / 2.0)
        out[:, index, 0] = np.clip(np.round(pols[index].real * scale), -2048, 2047)
        out[:, index, 1] = np.clip(np.round(pols[index].imag * scale), -2048, 2047)
    return out


def principal_states(state):
    if state == "circular":
        return np.array([1.0, 1.0j]) / np.sqrt(2.0), np.array([1.0j, 1.0]) / np.sqrt(2.0)
    angle = np.radians(float(state))
    return np.array([np.cos(angle), np.sin(angle)]), np.array([-np.sin(angle), np.cos(angle)])


def pdl_matrix(pdl_db):
    rotate = np.array([[1.0, -1.0], [1.0, 1.0]]) / np.sqrt(2.0)
    return rotate @ np.diag([1.0, 10.0 ** (-pdl_db / 20.0)]) @ rotate.T


def clock_tone(theta, beta=0.1, span=200):
    """Clock tone of one QPSK channel sampled theta symbols late, per slot and per unit of the
    pulse: symbol-minus-midpoint power plus j times the Gardner term, expected over the data."""
    n = np.arange(-span, span + 1, dtype=float)
    power = np.sum(raised_cosine(theta - n, beta) ** 2 - raised_cosine(theta + 0.5 - n, beta) ** 2)
    gardner = np.sum(raised_cosine(theta - 0.5 - n, beta) *
                     (raised_cosine(theta - n, beta) - raised_cosine(theta - 1.0 - n, beta)))
    # E|s|^2 = 2 for the QPSK symbols of sample_qpsk
    return 2.0 * (power + 1j * gardner)


def expected_q(dgd, state, pdl_db, beta=0.1):
    """Expected Q and in-phase sum tone at the principal-state midpoint, scaled as the unit scales
    them (the mean per slot over 16). The clock-tone matrix is D L (e1 e1^H z(-dgd/2) + e2 e2^H
    z(dgd/2)) L^H D, with the PDL matrix L, the per-polarization scaling D of pmd_stream and the
    principal states e1 (slow) and e2 (fast). Q is four times its determinant."""
    first, second = principal_states(state)
    loss = pdl_matrix(pdl_db)
    slow, fast = clock_tone(-dgd / 2.0, beta), clock_tone(dgd / 2.0, beta)
    # Time-averaged power of the pulse train on the two-sample grid is 2 (1 - beta/4) per source
    field = loss @ loss.conj().T * 2.0 * (1.0 - beta / 4.0)
    scale = np.diag(RMS_LEVEL / np.sqrt(np.real(np.diag(field)) / 2.0))
    tones = scale @ loss @ (slow * np.outer(first, first.conj()) + fast * np.outer(second, second.conj())) @ \
        loss.conj().T @ scale / 16.0
    return 4.0 * np.linalg.det(tones), np.trace(tones).real


def estimated_q(rng, dgd, state, pdl_db, nsym):
    """Q and in-phase sum tone estimated from nsym random symbols at the principal-state midpoint,
    the tone formulas applied to each slot and averaged. Only used to check expected_q."""
    symbols = [rng.choice([-1.0, 1.0], nsym) + 1j * rng.choice([-1.0, 1.0], nsym) for _ in range(2)]
    instants = np.arange(100, nsym - 100, dtype=float)
    first, second = principal_states(state)
    loss = pdl_matrix(pdl_db)

    def field(times):
        return loss @ (np.outer(first, sample_qpsk(symbols[0], times - dgd / 2.0)) +
                       np.outer(second, sample_qpsk(symbols[1], times + dgd / 2.0)))

    sym, mid = field(instants), field(instants + 0.5)
    both = field(np.arange(200, 2 * nsym - 200) / 2.0)
    for index in range(2):
        scale = RMS_LEVEL / np.sqrt(np.mean(np.abs(both[index]) ** 2) / 2.0)
        sym[index] *= scale
        mid[index] *= scale
    s, m = sym[:, 1:], mid[:, 1:]
    p, d = mid[:, :-1], sym[:, 1:] - sym[:, :-1]
    px = np.abs(s[0]) ** 2 - np.abs(m[0]) ** 2
    py = np.abs(s[1]) ** 2 - np.abs(m[1]) ** 2
    cross = s[0] * np.conj(s[1]) - m[0] * np.conj(m[1])
    gx = np.real(p[0] * np.conj(d[0]))
    gy = np.real(p[1] * np.conj(d[1]))
    gc = p[0] * np.conj(d[1]) + d[0] * np.conj(p[1])
    tones = [np.mean(px + py) + 1j * np.mean(gx + gy), np.mean(px - py) + 1j * np.mean(gx - gy),
             2.0 * np.mean(cross.real) + 1j * np.mean(gc.real), 2.0 * np.mean(cross.imag) + 1j * np.mean(gc.imag)]
    tones = [t / 16.0 for t in tones]
    q = tones[0] ** 2 - tones[1] ** 2 - tones[2] ** 2 - tones[3] ** 2
    return q, tones[0].real


def check_expected(rng, nsym):
    """Prints expected_q beside a long estimate for one point of each DGD, state and PDL."""
    points = ((0.0, "0", 6.0), (0.3, "circular", 6.0), (0.45, "67.5", 0.0), (0.5, "45", 0.0))
    for dgd, state, pdl_db in points:
        q, sum_tone = expected_q(dgd, state, pdl_db)
        estimate, estimate_tone = estimated_q(rng, dgd, state, pdl_db, nsym)
        print("dgd %.2f state %s pdl %.0f dB: expected Q %.4e, estimated %.4e%+.2ej (ratio %.4f), sum tone %.1f against %.1f"
              % (dgd, state, pdl_db, q.real, estimate.real, estimate.imag, estimate.real / q.real, sum_tone, estimate_tone))


GRID_DGD = (0.0, 0.3, 0.45, 0.5)
GRID_STATE = ("0", "45", "67.5", "circular")
GRID_PDL = (0.0, 6.0)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ns", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    parser.add_argument("--check-q", type=int, metavar="NSYM",
                        help="compare the expected Q with an estimate over NSYM symbols and exit")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    if args.check_q:
        check_expected(rng, args.check_q)
        return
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
    # Grid of DGD, principal state and PDL, with the expected Q of each point
    grid_vectors = 16000
    with open(os.path.join(args.out, "tr_grid.txt"), "w") as handle:
        for dgd in GRID_DGD:
            for state in GRID_STATE:
                for pdl_db in GRID_PDL:
                    name = "grid_%d_%s_%d" % (round(dgd * 100), state.replace(".", "p"), pdl_db)
                    data = pmd_stream(rng, grid_vectors * ns, dgd, state, pdl_db)
                    data.reshape(grid_vectors, ns, 2, 2).transpose(0, 2, 1, 3).tofile(
                        os.path.join(args.out, "tr_%s.bin" % name))
                    q, sum_tone = expected_q(dgd, state, pdl_db)
                    handle.write("%s %.3f %s %.1f %.6e %.6e %.6e\n" % (name, dgd, state, pdl_db, q.real, q.imag, sum_tone))
    # CW on both polarizations, which carries no clock tone: at 0.7 and 1.1 GHz with one ADC LSB of
    # noise under a CW of 40 and 30 LSB at the normalized level, and near 0 Hz with quantization
    # noise alone, where every tone is near zero
    for name, freqs, noise in (("tone", (0.7e9, 1.1e9), (18.0, 24.0)), ("tone_quiet", (1e5, 1e5), (0.0, 0.0))):
        tone = tone_stream(rng, 8000 * ns, freqs, noise)
        tone.reshape(8000, ns, 2, 2).transpose(0, 2, 1, 3).tofile(os.path.join(args.out, "tr_%s.bin" % name))
    # One source on both outputs from vector 6,000 to 14,000 (a rank-one channel, where the
    # determinant vanishes), at +200 ppm and 20 dB SNR
    data = stream(rng, nvec * ns, 200.0, 0.61, snr_db=20.0, rank_one=(6000 * ns, 14000 * ns, 128))
    data.reshape(nvec, ns, 2, 2).transpose(0, 2, 1, 3).tofile(os.path.join(args.out, "tr_rank_one.bin"))


if __name__ == "__main__":
    main()
