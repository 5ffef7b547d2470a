#!/usr/bin/env python3
# Double-precision receive chain for a stimulus folder written by channel.py
import argparse
import json
import os
import sys

import numpy as np
from scipy.signal import lfilter
from scipy.special import erfc, erfcinv

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import framing  # noqa: E402

TAPS = 15
CENTER = 7
SYMBOL_RATE = 64 * 533.333333e6
DC_SHIFT = 10
KAPPA_RESET = 16763
FINE_SPLIT = 1 / 64
LLR_SCALE_RESET = 32


def read_stimulus(folder):
    with open(os.path.join(folder, "channel.json")) as handle:
        channel = json.load(handle)
    ns = int(channel["ns"])
    record = np.fromfile(os.path.join(folder, "stimulus.bin"), dtype=np.uint8).reshape(-1, 1 + 4 * ns)
    valid = record[:, 0] != 0
    lanes = record[valid, 1:].view(np.int8).astype(float)
    lane = [lanes[:, index * ns:(index + 1) * ns].reshape(-1) for index in range(4)]

    # Ingress deskew as the testbench programs it, each lane delayed to the latest one
    skew = channel.get("lane_skew", [0, 0, 0, 0])
    lane = [np.roll(samples, max(skew) - int(delay)) for samples, delay in zip(lane, skew)]
    return channel, valid, lane


def remove_dc(samples, ns, shift=DC_SHIFT):
    """Leaky integrator of the vector means, each vector corrected with the estimate of the vectors before it."""
    vectors = samples.reshape(-1, ns)
    weight = 2.0 ** -shift
    estimate = lfilter([weight], [1.0, weight - 1.0], vectors.mean(axis=1))
    previous = np.concatenate([[0.0], estimate[:-1]])
    return (vectors - previous[:, None]).reshape(-1)


def gsop(in_phase, quadrature):
    power_i = np.mean(in_phase**2)
    rho = np.mean(in_phase * quadrature)
    quadrature = quadrature - rho / power_i * in_phase
    return in_phase / np.sqrt(power_i) + 1j * quadrature / np.sqrt(np.mean(quadrature**2))


def overlap_save(signal, coefficients, ns):
    points = 8 * ns
    discard = ns
    advance = points - 2 * discard
    blocks = int(np.ceil(len(signal) / advance))
    padded = np.concatenate([np.zeros(discard, dtype=complex), signal, np.zeros(blocks * advance + points, dtype=complex)])
    index = np.arange(blocks)[:, None] * advance + np.arange(points)[None, :]
    spectra = np.fft.fft(padded[index], axis=1) * coefficients[None, :]
    kept = np.fft.ifft(spectra, axis=1)[:, discard:discard + advance]
    return kept.reshape(-1)[:len(signal)]


def cubic(signal, positions):
    base = np.floor(positions).astype(np.int64)
    mu = positions - base
    xm1, x0, x1, x2 = (signal[base + offset] for offset in (-1, 0, 1, 2))
    return (-mu * (mu - 1) * (mu - 2) / 6 * xm1 + (mu + 1) * (mu - 1) * (mu - 2) / 2 * x0
            - (mu + 1) * mu * (mu - 2) / 2 * x1 + (mu + 1) * mu * (mu - 1) / 6 * x2)


def gardner(x, y, nsym, ratio_guess=1.0, kp=0.006, ki=4e-6):
    """Timing loop per vector of nsym symbols. Returns T/2-spaced samples and the loop trace."""
    period = 2.0 / ratio_guess
    position = 4.0
    limit = len(x) - 4
    out_x, out_y, trace = [], [], []
    integrator = 0.0

    # The integral path acts on nsym symbols per update, so scale it to keep the loop the same at any NS
    ki = ki * 4 / nsym
    while True:
        offsets = np.arange(nsym) * period
        if position + offsets[-1] + period / 2 + 1 >= limit:
            break
        points = np.empty(2 * nsym)
        points[0::2] = position + offsets
        points[1::2] = position + offsets + period / 2
        samples_x = cubic(x, points)
        samples_y = cubic(y, points)
        error = 0.0
        for samples in (samples_x, samples_y):
            symbol = samples[0::2]
            middle = samples[1::2]
            error += np.sum((middle[:-1] * np.conj(symbol[1:] - symbol[:-1])).real)
        error /= 2
        integrator += ki * error
        out_x.append(samples_x)
        out_y.append(samples_y)
        trace.append(period)
        period = 2.0 / ratio_guess - integrator
        position += nsym * period - kp * error
    return np.concatenate(out_x), np.concatenate(out_y), np.array(trace)


def sliding(signal, count):
    """Rows of the T/2 input window for each output symbol n: signal[2n + 7 - k] for k = 0..14."""
    index = 2 * np.arange(count)[:, None] + CENTER - np.arange(TAPS)[None, :] + CENTER
    return signal[index]


RDE_RINGS = np.array([0.2, 1.0, 1.8])
CMA_16QAM = 1.32


def modulus_error(z, rde):
    """CMA error against 1, or RDE error against the nearest 16QAM ring (unit energy)."""
    if not rde:
        return 1.0 - np.abs(z) ** 2
    power = np.abs(z) ** 2
    thresholds = (RDE_RINGS[1:] + RDE_RINGS[:-1]) / 2
    return RDE_RINGS[np.searchsorted(thresholds, power)] - power


def cma(x, y, block=16, step=2e-3, check_every=512, qam=False, rde_after=0.1):
    count = len(x) // 2 - TAPS
    win_x = sliding(x, count)
    win_y = sliding(y, count)
    h = np.zeros((2, 2, TAPS), dtype=complex)
    h[0, 0, CENTER] = h[1, 1, CENTER] = 1.0
    out = np.zeros((2, count), dtype=complex)
    modulus = CMA_16QAM if qam else 1.0
    restarts = 0
    for start in range(0, count - block + 1, block):
        wx = win_x[start:start + block]
        wy = win_y[start:start + block]
        rde = qam and start >= rde_after * count
        for pol in range(2):
            z = wx @ h[pol, 0] + wy @ h[pol, 1]
            out[pol, start:start + block] = z
            err = (modulus_error(z, True) if rde else modulus - np.abs(z) ** 2) * z
            h[pol, 0] += step / block * (err @ np.conj(wx))
            h[pol, 1] += step / block * (err @ np.conj(wy))

        # Source loss: restart Y from X when the outputs carry one source
        if start and start % (check_every * block) == 0:
            recent = slice(start - check_every * block, start + block)
            ox, oy = out[0, recent], out[1, recent]
            lags = [abs(np.mean(ox[3:-3] * np.conj(np.roll(oy, lag)[3:-3]))) for lag in range(-3, 4)]
            power = np.sqrt(np.mean(np.abs(ox) ** 2) * np.mean(np.abs(oy) ** 2))
            if max(lags) > 0.5 * power:
                h[1, 1] = np.conj(h[0, 0][::-1])
                h[1, 0] = -np.conj(h[0, 1][::-1])
                restarts += 1
    return out, restarts


def coarse_frequency(x, y):
    """Offset in cycles per sample from the power centroid of both spectra."""
    power = np.abs(np.fft.fft(x)) ** 2 + np.abs(np.fft.fft(y)) ** 2
    freq = np.fft.fftfreq(len(x))
    return float(np.sum(freq * power) / np.sum(power))


def power_ratio(x, y, ns, kappa_word=KAPPA_RESET):
    """tg_foe's coarse estimate in turns per symbol, kappa log10(P+/P-) over tg_cdc's blocks and default bins."""
    points = 8 * ns
    advance = 6 * ns
    blocks = (len(x) - points) // advance + 1
    index = np.arange(blocks)[:, None] * advance + np.arange(points)[None, :]
    power = np.abs(np.fft.fft(x[index], axis=1)) ** 2 + np.abs(np.fft.fft(y[index], axis=1)) ** 2
    bins = np.arange(ns // 2, 3 * ns + 1)
    positive = power[:, bins].sum()
    negative = power[:, (points - bins) % points].sum()
    kappa = kappa_word / (np.log10(2.0) * 2**17)
    return float(kappa * np.log10(positive / negative))


def rotate(signal, turns_per_symbol):
    return signal * np.exp(-1j * np.pi * turns_per_symbol * np.arange(len(signal)))


def loaded_word(x, y, ns, kappa_word=KAPPA_RESET):
    """tg_foe's coarse estimate and the word it loads, in turns per symbol: Rs/64 or more goes to the
    word, a smaller estimate to the fine loop."""
    estimate = power_ratio(x, y, ns, kappa_word)
    return (estimate if abs(estimate) >= FINE_SPLIT else 0.0), estimate


def qpsk_like(values, qam):
    if not qam:
        return np.ones(len(values), dtype=bool)
    power = np.abs(values) ** 2
    return (power < 0.6) | (power >= 1.4)


def fine_frequency(out, window=4096, qam=False):
    product = np.zeros(out.shape[1] - 1, dtype=complex)
    for pol in range(2):
        used = qpsk_like(out[pol, 1:], qam) & qpsk_like(out[pol, :-1], qam)
        product += used * (out[pol, 1:] * np.conj(out[pol, :-1])) ** 4
    kernel = np.ones(window) / window
    smoothed = np.convolve(product, kernel, mode="same")
    step = np.angle(smoothed) / 4
    phase = np.concatenate([[0.0], np.cumsum(step)])
    return out * np.exp(-1j * phase)[None, :], step


def phase_estimate(out, half_window=8):
    corrected = np.zeros_like(out)
    kernel = np.ones(2 * half_window + 1)
    for pol in range(2):
        fourth = out[pol] ** 4
        summed = np.convolve(fourth, kernel, mode="same")
        phase = np.unwrap(np.angle(-summed)) / 4
        corrected[pol] = out[pol] * np.exp(-1j * phase)
    return corrected


QAM16_LEVELS = np.array([-3.0, -1.0, 1.0, 3.0]) / np.sqrt(10.0)


def nearest_level(values):
    index = np.clip(np.round((values * np.sqrt(10.0) + 3) / 2), 0, 3).astype(int)
    return QAM16_LEVELS[index]


def blind_phase_search(out, half_window=8, phases=32):
    """Best of 32 test phases over a quarter turn per symbol window, unwrapped by quarter turns."""
    corrected = np.zeros_like(out)
    tests = (np.arange(phases) / phases - 0.5) * np.pi / 2
    kernel = np.ones(2 * half_window + 1)
    for pol in range(2):
        distance = np.empty((phases, out.shape[1]))
        for index, angle in enumerate(tests):
            rotated = out[pol] * np.exp(-1j * angle)
            error = (rotated.real - nearest_level(rotated.real)) ** 2 + (rotated.imag - nearest_level(rotated.imag)) ** 2
            distance[index] = np.convolve(error, kernel, mode="same")
        estimate = tests[np.argmin(distance, axis=0)]
        phase = np.unwrap(4 * estimate) / 4
        corrected[pol] = out[pol] * np.exp(-1j * phase)
    return corrected


def quadrant(value):
    return np.round(np.angle(value) / (np.pi / 2)).astype(int) % 4


def hunt(out, frame):
    """Correlate with the known header and pilots over one superframe for the four X/Y hypotheses."""
    best = None
    length = len(out[0])
    for swap in (0, 1):
        for conj in (0, 1):
            first = out[swap]
            second = out[1 - swap]
            if conj:
                first, second = np.conj(first), np.conj(second)
            score = np.zeros(length - frame.length)
            for signal, pol in ((first, "x"), (second, "y")):
                template = np.zeros(frame.length, dtype=complex)
                template[: frame.nsym] = frame.known[pol]["header"]
                template[frame.pilot_index] = frame.known[pol]["pilots"]
                decided = np.exp(1j * (np.pi / 4 + np.pi / 2 * np.floor(np.angle(signal) / (np.pi / 2))))
                size = 1 << int(np.ceil(np.log2(length + frame.length)))
                corr = np.fft.ifft(np.fft.fft(decided, size) * np.conj(np.fft.fft(template, size)))
                score += np.abs(corr[: length - frame.length])
            peak = int(np.argmax(score[: frame.length]))
            value = score[peak]
            if best is None or value > best[0]:
                best = (value, peak, swap, conj)
    return best


def align(signal, pol, frame, start, reach=8):
    """Start of one polarization's superframe near the joint estimate, since CMA may settle each output on its own delay."""
    template = np.zeros(frame.length, dtype=complex)
    template[: frame.nsym] = frame.known[pol]["header"]
    template[frame.pilot_index] = frame.known[pol]["pilots"]
    best = (0.0, start)
    for shift in range(-reach, reach + 1):
        window = signal[start + shift:start + shift + frame.length]
        if start + shift < 0 or len(window) < frame.length:
            continue
        decided = np.exp(1j * (np.pi / 4 + np.pi / 2 * np.floor(np.angle(window) / (np.pi / 2))))
        score = abs(np.sum(decided * np.conj(template)))
        best = max(best, (score, start + shift))
    return best[1]


def payload_bits(folder, channel, frame):
    bps = framing.bits_per_symbol(channel["mode"])
    packed = np.fromfile(os.path.join(folder, "payload.bin"), dtype=np.uint8)
    packed = packed.reshape(-1, frame.data_per_superframe, 2)
    return packed, bps


def recover(out, frame, channel, folder, settle):
    _, start, swap, conj = hunt(out[:, settle:], frame)
    start += settle
    signals = [out[swap], out[1 - swap]]
    if conj:
        signals = [np.conj(value) for value in signals]
    starts = [align(signals[pol], name, frame, start) for pol, name in enumerate(("x", "y"))]
    first_starts = list(starts)
    packed, bps = payload_bits(folder, channel, frame)
    mode = channel["mode"]
    scale = np.sqrt(framing.mean_energy(mode) / 2.0)
    superframes = (len(signals[0]) - max(starts)) // frame.length - 2
    decided_bits = np.zeros((superframes, frame.data_per_superframe, 2), dtype=np.uint8)
    erased_bits = np.zeros_like(decided_bits)
    flagged = np.zeros((superframes, framing.BLOCKS - 1), dtype=bool)
    llr_scale = int(channel.get("llr_scale", LLR_SCALE_RESET))
    suspect_blocks = 0
    constellation = []
    monitor = Monitor(mode)
    header_errors = 0
    header_bits = 0
    pilot_errors = 0
    known_levels = {"header": [], "pilots": []}
    for index in range(superframes):
        for pol, name in enumerate(("x", "y")):
            # Follow a timing slip of a symbol or two, as a frame re-hunt would
            starts[pol] = align(signals[pol], name, frame, starts[pol] + (frame.length if index else 0), reach=2)
            base = starts[pol]
            if base + frame.length + 1 > len(signals[pol]):
                break
            sf = signals[pol][base:base + frame.length + 1]
            pilots = sf[frame.pilot_index]
            turns = quadrant(pilots * np.conj(frame.known[name]["pilots"]))
            closing = np.append(turns[1:], quadrant(sf[frame.length] * np.conj(frame.known[name]["header"][0])))
            suspect_blocks += int(np.sum(turns != closing))
            flagged[index] |= turns != closing
            data = sf[frame.data_index].reshape(framing.BLOCKS - 1, -1)
            data = data * np.exp(-1j * np.pi / 2 * turns)[:, None]
            monitor.add(data.reshape(-1))
            errors, count = header_bit_errors(sf[:frame.nsym], frame.known[name]["header"])
            header_errors += errors
            header_bits += count
            header_turn = quadrant(sf[0] * np.conj(frame.known[name]["header"][0]))
            known_levels["header"].append(folded(sf[:frame.nsym] * np.exp(-1j * np.pi / 2 * header_turn),
                                                 frame.known[name]["header"]))
            rotated_pilots = pilots * np.exp(-1j * np.pi / 2 * turns)
            known_levels["pilots"].append(folded(rotated_pilots, frame.known[name]["pilots"]))
            pilot_errors += int(np.sum(sign_bits(rotated_pilots) != sign_bits(frame.known[name]["pilots"])))
            data = data.reshape(-1) * scale
            if mode == framing.QAM16:
                data = data / decision_gain(data)
            constellation.append(data)
            bits = framing.symbol_demap(mode, data)
            weights = (1 << np.arange(bps)).astype(np.uint8)
            decided_bits[index, :, pol] = (bits * weights).sum(axis=1)
            erased_bits[index, :, pol] = (zero_llr(mode, data, llr_scale) * weights).sum(axis=1)

    # Tx superframe of the first received one
    first = decided_bits[0]
    errors = [np.sum(np.unpackbits(np.bitwise_xor(packed[cand], first)[..., None], axis=-1)) for cand in range(len(packed))]
    offset = int(np.argmin(errors))
    count = min(superframes, len(packed) - offset)

    # A slip flags the whole beat, both polarizations, and the scoreboard skips it
    kept = np.repeat(~flagged[:count], frame.nsym - 1, axis=1)[..., None, None]
    diff = np.bitwise_xor(packed[offset:offset + count], decided_bits[:count])
    hard_errors = int((np.unpackbits(diff[..., None], axis=-1) * kept).sum())
    erased = np.unpackbits(erased_bits[:count, ..., None], axis=-1) * kept
    bit_errors = int((np.unpackbits((diff | erased_bits[:count])[..., None], axis=-1) * kept).sum())
    bits = int(kept.sum()) * 2 * bps
    return {
        "frame_start_symbol": int(start),
        "xy_delay": int(first_starts[1] - first_starts[0]),
        "swap": int(swap),
        "conj": int(conj),
        "superframes": int(count),
        "tx_superframe": offset,
        "bits": int(bits),
        "bit_errors": bit_errors,
        "hard_bit_errors": hard_errors,
        "zero_llrs": int(erased.sum()),
        "llr_scale": llr_scale,
        "suspect_blocks": suspect_blocks,
        "header_bits": int(header_bits),
        "header_bit_errors": int(header_errors),
        "pilot_bit_errors": pilot_errors,
        "header_q_db": level_q_db(np.concatenate(known_levels["header"])),
        "pilot_q_db": level_q_db(np.concatenate(known_levels["pilots"])),
        **monitor.result(),
    }, np.concatenate(constellation)


def folded(received, known):
    """Components of known QPSK symbols turned positive by the signs of the symbols sent."""
    return np.concatenate([received.real * np.sign(known.real), received.imag * np.sign(known.imag)])


def level_q_db(values):
    """Q-factor of the folded components, their mean over their deviation."""
    return float(20 * np.log10(np.mean(values) / np.std(values)))


def zero_llr(mode, data, llr_scale):
    """Bits whose LLR tg_demap rounds to zero, from its metrics at the nominal levels.

    QPSK data come at unit energy (A = 512 at 1/sqrt(2)) and 16QAM data on levels of 1 and 3
    (a = 229). The testbench counts such a bit as an error, so the model counts it too."""
    if mode == framing.QPSK:
        metrics = [512 * np.sqrt(2) * data.real, 512 * np.sqrt(2) * data.imag]
    else:
        metrics = []
        for component in (229 * data.real, 229 * data.imag):
            outer = np.abs(component) > 458
            metrics += [np.where(outer, 2 * (component - np.sign(component) * 229), component), np.abs(component) - 458]
    zone = 2048 / llr_scale
    return np.stack([(metric >= -zone) & (metric < zone) for metric in metrics], axis=1).astype(np.uint8)


def sign_bits(values):
    return np.stack([values.real < 0, values.imag < 0], axis=1)


def header_bit_errors(received, known):
    """Header bits wrong after the rotation by header symbol 0's quadrant, as tg_frm rotates a header block."""
    turn = quadrant(received[0] * np.conj(known[0]))
    rotated = received * np.exp(-1j * np.pi / 2 * turn)
    return int(np.sum(sign_bits(rotated) != sign_bits(known))), 2 * len(known)


def decision_gain(data, rounds=3):
    """Gain of 16QAM data (levels +-1, +-3) from decision-directed least squares."""
    gain = 1.0
    for _ in range(rounds):
        scaled = data / gain
        decided = (np.clip(np.round((scaled.real + 3) / 2), 0, 3) * 2 - 3) + 1j * (np.clip(np.round((scaled.imag + 3) / 2), 0, 3) * 2 - 3)
        gain = float(np.real(np.sum(data * np.conj(decided))) / np.sum(np.abs(decided) ** 2))
    return gain


class Monitor:
    """tg_demap's SNR, EVM and folded Q-factor in double precision, at the equalizer's nominal levels."""

    def __init__(self, mode):
        self.qam = mode == framing.QAM16
        self.level = 1 / np.sqrt(10.0) if self.qam else 1 / np.sqrt(2.0)
        self.sums = np.zeros(6)

    def add(self, symbols):
        values = np.concatenate([symbols.real, symbols.imag])
        magnitude = np.abs(values)
        if self.qam:
            decided = np.sign(values) * np.where(magnitude >= 2 * self.level, 3 * self.level, self.level)
            folded = np.abs(magnitude - 2 * self.level)
        else:
            decided = np.where(values >= 0, self.level, -self.level)
            folded = magnitude
        error = values - decided
        self.sums += [np.sum(decided**2), np.sum(error**2), np.sum(values**2), np.sum(folded), np.sum(folded**2), len(values)]

    def result(self):
        power, error, received, first, second, count = self.sums
        mean = first / count
        variance = second / count - mean**2
        return {
            "mon_snr_db": float(10 * np.log10(power / error)),
            "mon_evm_db": float(10 * np.log10(error / received)),
            "mon_q_db": float(10 * np.log10(mean**2 / variance)),
        }


def q_from_ber(ber):
    ber = max(ber, 1e-12)
    return 20 * np.log10(np.sqrt(2) * erfcinv(2 * ber))


def q_constellation(symbols):
    """Q from the means and deviations of the two levels of each component."""
    values = np.concatenate([symbols.real, symbols.imag])
    upper = values[values > 0]
    lower = values[values <= 0]
    if mode_is_16qam(values):
        upper = upper[upper < 2]
        lower = lower[lower > -2]
    q = (upper.mean() - lower.mean()) / (upper.std() + lower.std())
    return 20 * np.log10(q)


def mode_is_16qam(values):
    return np.mean(np.abs(values) > 2) > 0.2


def settle_index(values, tolerance):
    """First index after which values stay within tolerance of their final mean."""
    final = np.mean(values[-max(1, len(values) // 10):])
    outside = np.flatnonzero(np.abs(values - final) > tolerance)
    return int(outside[-1] + 1) if len(outside) else 0


def lock_cycles(trace, out, nsym, frame):
    """Rough lock times in cycles: one vector per valid cycle and one idle cycle in 1,024."""
    stretch = 1024 / 1023
    timing = settle_index(trace, 2e-4)
    window = 1024
    modulus = np.convolve((np.abs(out[0]) ** 2 - 1) ** 2, np.ones(window) / window, mode="valid")
    final = np.mean(modulus[-len(modulus) // 10:])
    equalizer = int(np.argmax(modulus < 1.5 * final))
    frame_symbol = (equalizer // frame.length + 1) * frame.length
    return {
        "timing_lock_cycle": int(timing * stretch),
        "equalizer_lock_cycle": int((timing + equalizer / nsym) * stretch),
        "frame_lock_cycle": int((timing + frame_symbol / nsym) * stretch),
    }


def front(folder, transfer=0.0):
    """DC removal, GSOP, pre-rotator and CD equalizer, the chain up to tg_tr. The word transfer of the
    fine term, in turns per symbol, is added to the loaded word."""
    channel, _, lane = read_stimulus(folder)
    ns = int(channel["ns"])
    lane = [remove_dc(samples, ns) for samples in lane]
    x = gsop(lane[0], lane[1])
    y = gsop(lane[2], lane[3])

    # Coarse offset removed ahead of the CD equalizer, as tg_foe's pre-rotator does
    word, estimate = loaded_word(x, y, ns, float(channel.get("foe_kappa", KAPPA_RESET)))
    word += transfer
    x = rotate(x, word)
    y = rotate(y, word)

    coef = np.loadtxt(os.path.join(folder, "cd_coef.txt"))
    coefficients = (coef[:, 0] + 1j * coef[:, 1]) / 4096
    x = overlap_save(x, coefficients, ns)
    y = overlap_save(y, coefficients, ns)
    return channel, x, y, {"coarse_estimate_hz": estimate * SYMBOL_RATE, "prerotator_hz": word * SYMBOL_RATE}


def equalize(channel, x, y):
    """Timing recovery and the 2x2 equalizer, then the fine frequency loop."""
    nsym = int(channel["ns"]) // 2
    qam = channel["mode"] == framing.QAM16

    # In 16QAM the loop takes the clock ratio from the channel and runs proportional only, because the
    # Gardner self-noise otherwise walks the equalizer, which has no tap centering here, off its taps
    if qam:
        half_x, half_y, trace = gardner(x, y, nsym, ratio_guess=1 + float(channel["ppm"]) * 1e-6, kp=5e-4, ki=0.0)
    else:
        half_x, half_y, trace = gardner(x, y, nsym)
    power = np.sqrt(np.mean(np.abs(half_x[0::2]) ** 2))
    out, restarts = cma(half_x / power, half_y / power, qam=qam)
    out, step = fine_frequency(out, qam=qam)
    return out, restarts, trace, step


def run(folder, skip_fraction=0.25, phase_window=8):
    channel, x, y, coarse = front(folder)
    nsym = int(channel["ns"]) // 2
    frame = framing.Superframe(nsym)
    qam = channel["mode"] == framing.QAM16
    out, restarts, trace, step = equalize(channel, x, y)

    # Word transfer: a fine term of Rs/64 or more moves into the word until Rs/64 is left. The model
    # applies its end state, from its own fine estimate of the first pass, to a second pass.
    residual = float(np.mean(step[int(len(step) * skip_fraction):])) / (2 * np.pi)
    if abs(residual) >= FINE_SPLIT:
        channel, x, y, coarse = front(folder, residual - np.sign(residual) * FINE_SPLIT)
        out, restarts, trace, step = equalize(channel, x, y)

    out = blind_phase_search(out) if qam else phase_estimate(out, phase_window)
    settle = int(out.shape[1] * skip_fraction)
    result, constellation = recover(out, frame, channel, folder, settle)

    ber = result["bit_errors"] / max(result["bits"], 1)
    result.update({
        "ber": ber,
        "q_ber_db": float(q_from_ber(ber)),
        "q_constellation_db": float(q_constellation(constellation)),
        "cma_restarts": restarts,
        **lock_cycles(trace, out, nsym, frame),
        "timing_period_end": float(trace[-1]),
        **coarse,
        "settle_symbols": settle,
        "snr_db": channel["snr_db"],
        "theory_ber": float(0.5 * erfc(np.sqrt(10 ** (channel["snr_db"] / 10) / 2))) if channel["mode"] == framing.QPSK else None,
    })
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    parser.add_argument("--skip", type=float, default=0.25, help="fraction of the record left for convergence")
    parser.add_argument("--max-ber", type=float, help="exit with an error above this BER of hard decisions")
    args = parser.parse_args()
    result = run(args.folder, args.skip)
    with open(os.path.join(args.folder, "model.json"), "w") as handle:
        json.dump(result, handle, indent=2)
    with open(os.path.join(args.folder, "model.txt"), "w") as handle:
        handle.write(f"bits {result['bits']}\nbit_errors {result['bit_errors']}\nq_ber_db {result['q_ber_db']:.3f}\n")
        for key in ("hard_bit_errors", "zero_llrs", "llr_scale", "mon_snr_db", "mon_evm_db", "mon_q_db", "header_bits",
                    "header_bit_errors", "pilot_bit_errors", "header_q_db", "pilot_q_db",
                    "suspect_blocks", "superframes", "swap", "conj"):
            handle.write(f"{key} {result[key]}\n")
    print(f"model: BER {result['ber']:.3e} ({result['bit_errors']}/{result['bits']}, {result['hard_bit_errors']} hard errors "
          f"and {result['zero_llrs']} zero LLRs at scale {result['llr_scale']}), "
          f"Q {result['q_ber_db']:.2f} dB from BER, {result['q_constellation_db']:.2f} dB from constellation, "
          f"frame at symbol {result['frame_start_symbol']}, X/Y delay {result['xy_delay']}, swap {result['swap']} conj {result['conj']}, "
          f"suspect blocks {result['suspect_blocks']}, Y restarts {result['cma_restarts']}")
    print(f"model: lock near cycle {result['timing_lock_cycle']} (timing), {result['equalizer_lock_cycle']} (equalizer), "
          f"{result['frame_lock_cycle']} (first header after it)")
    if args.max_ber is not None and (result["bits"] == 0 or result["hard_bit_errors"] > args.max_ber * result["bits"]):
        print(f"model: hard-decision BER above {args.max_ber:.1e}")
        sys.exit(1)


if __name__ == "__main__":
    main()
