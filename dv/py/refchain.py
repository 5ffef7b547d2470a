#!/usr/bin/env python3
# Double-precision receive chain for a stimulus folder written by channel.py
import argparse
import json
import os
import sys

import numpy as np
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
MAX_SKIP = 0.6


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
    estimate = leaky(vectors.mean(axis=1), weight)
    previous = np.concatenate([[0.0], estimate[:-1]])
    return (vectors - previous[:, None]).reshape(-1)


def leaky(values, weight):
    """scipy.signal.lfilter([weight], [1, weight - 1], values) with its own operations in its own
    order, because importing scipy.signal costs more CPU time than the rest of a short run."""
    feedback = weight - 1.0
    state = 0.0
    out = []
    for value in values.tolist():
        result = state + weight * value
        state = value * 0.0 - result * feedback
        out.append(result)
    return np.array(out)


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


# tg_tr at its reset settings: gain shifts, centroid weight, lock levels of 0.5 and 0.25, and the
# delays of the loop (27 vectors) and of the lock decision (28). The half-symbol step of a
# decision moves the position of the vector after the next one.
TIMING_KP_SHIFT = 6
TIMING_DELAY = 27
TIMING_DECISION_DELAY = 28
TIMING_HALF_DELAY = 1
CENTROID_WEIGHT = 16
TIMING_LOCK_ON = 0.5
TIMING_LOCK_OFF = 0.25
TIMING_LOCK_RUN = 48
TIMING_CONFIRM_RUN = 8
TIMING_CONTRAST_DELAY = 23
TIMING_HALF_TEST_DELAY = 26
TIMING_SINGLE_DELAY = 3
TIMING_LOCK_WARM = 256
TIMING_TONE_FLOOR = 2.0 ** 20
TIMING_HALF_RUN = 64
TIMING_ROTATION_DELAY = 26
TIMING_ROTATION_BOUND = 8192

# tg_tr's clamps in its own units: tones, detector terms and the loop error, the proportional
# step of 1/16 sample (2^20 at 2^-24 sample) and the integrator's +-2^14 around two samples
TIMING_TONE_LIMIT = 32767.0
TIMING_TERM_LIMIT = 32767.0
TIMING_ERROR_LIMIT = 2.0 ** 23 - 1
TIMING_STEP_LIMIT = 2.0 ** 20
PERIOD_LOW = 2.0 - 2.0 ** -10
PERIOD_HIGH = 2.0 + (2.0 ** 14 - 1) * 2.0 ** -24

# tg_tr sees 512 LSB RMS per component from tg_ingress, and the power-of-two normalization
# depends on that level, so the tones are formed at it
TIMING_LEVEL = 512.0 * np.sqrt(2.0)
TONE_SIGN = np.array([1.0, -1.0, -1.0, -1.0])


def timing_ki_shift(ns):
    return 3 + int(np.log2(ns // 8)) // 2


def clock_tones(x, y, previous):
    """T_S, V_X, V_D and V_C of one vector, each the mean over its slots divided by 16 as tg_tr
    scales them. x and y hold symbol and midpoint in turn, previous the last slot of the vector
    before (symbol and midpoint of both polarizations) or None."""
    sx, mx = x[0::2], x[1::2]
    sy, my = y[0::2], y[1::2]
    power_x = np.abs(sx) ** 2 - np.abs(mx) ** 2
    power_y = np.abs(sy) ** 2 - np.abs(my) ** 2
    cross = 2.0 * (sx * np.conj(sy) - mx * np.conj(my))
    if previous is None:
        px, py, dx, dy = mx[:-1], my[:-1], np.diff(sx), np.diff(sy)
    else:
        px = np.concatenate([[previous[1]], mx[:-1]])
        py = np.concatenate([[previous[3]], my[:-1]])
        dx = sx - np.concatenate([[previous[0]], sx[:-1]])
        dy = sy - np.concatenate([[previous[2]], sy[:-1]])
    gardner_x = (px * np.conj(dx)).real
    gardner_y = (py * np.conj(dy)).real
    gardner_cross = px * np.conj(dy) + dx * np.conj(py)
    count = 16.0 * len(sx)
    return np.array([np.sum(power_x + power_y) + 1j * np.sum(gardner_x + gardner_y),
                     np.sum(power_x - power_y) + 1j * np.sum(gardner_x - gardner_y),
                     np.sum(cross.real) + 1j * np.sum(gardner_cross.real),
                     np.sum(cross.imag) + 1j * np.sum(gardner_cross.imag)]) / count


def amplitude_contrast(x, y):
    """L1 amplitude of the symbols less that of the midpoints, summed over a vector's slots."""
    def l1(values):
        return np.sum(np.abs(values.real) + np.abs(values.imag))
    return l1(x[0::2]) + l1(y[0::2]) - l1(x[1::2]) - l1(y[1::2])


def block_tones(x, y, previous):
    """clock_tones of consecutive vectors, one per row, with the same sums in the same order.
    previous holds the last slot of the vector before the first row."""
    sx, mx = x[:, 0::2], x[:, 1::2]
    sy, my = y[:, 0::2], y[:, 1::2]
    power_x = np.abs(sx) ** 2 - np.abs(mx) ** 2
    power_y = np.abs(sy) ** 2 - np.abs(my) ** 2
    cross = 2.0 * (sx * np.conj(sy) - mx * np.conj(my))
    last_sx = np.concatenate([[previous[0]], sx[:-1, -1]])[:, None]
    last_mx = np.concatenate([[previous[1]], mx[:-1, -1]])[:, None]
    last_sy = np.concatenate([[previous[2]], sy[:-1, -1]])[:, None]
    last_my = np.concatenate([[previous[3]], my[:-1, -1]])[:, None]
    px = np.concatenate([last_mx, mx[:, :-1]], axis=1)
    py = np.concatenate([last_my, my[:, :-1]], axis=1)
    dx = sx - np.concatenate([last_sx, sx[:, :-1]], axis=1)
    dy = sy - np.concatenate([last_sy, sy[:, :-1]], axis=1)
    gardner_x = (px * np.conj(dx)).real
    gardner_y = (py * np.conj(dy)).real
    gardner_cross = px * np.conj(dy) + dx * np.conj(py)
    count = 16.0 * sx.shape[1]
    tones = np.empty((len(x), 4), dtype=complex)
    tones[:, 0] = np.sum(power_x + power_y, axis=1) + 1j * np.sum(gardner_x + gardner_y, axis=1)
    tones[:, 1] = np.sum(power_x - power_y, axis=1) + 1j * np.sum(gardner_x - gardner_y, axis=1)
    tones[:, 2] = np.sum(cross.real, axis=1) + 1j * np.sum(gardner_cross.real, axis=1)
    tones[:, 3] = np.sum(cross.imag, axis=1) + 1j * np.sum(gardner_cross.imag, axis=1)
    return tones / count


def block_contrast(x, y):
    """amplitude_contrast of consecutive vectors, one per row."""
    def l1(values):
        return np.sum(np.abs(values.real) + np.abs(values.imag), axis=1)
    return l1(x[:, 0::2]) + l1(y[:, 0::2]) - l1(x[:, 1::2]) - l1(y[:, 1::2])


def clamp(value, limit):
    return min(max(value, -limit), limit)


def clamp_tones(tones):
    return np.clip(tones.real, -TIMING_TONE_LIMIT, TIMING_TONE_LIMIT) + 1j * np.clip(tones.imag, -TIMING_TONE_LIMIT, TIMING_TONE_LIMIT)


def loop_step(position, period, error, rotation, half, locked, held, nsym, proportional, integral):
    """One NCO and loop filter update in samples. Before the lock the rotation term (in 2^-24 sample)
    drives the integrator, and only toward the centre once the word is past 250 ppm. In holdover
    the proportional step is muted and the integrator frozen."""
    if held:
        return position + nsym * period + half, period
    step = clamp(error * proportional, TIMING_STEP_LIMIT * 2.0 ** -24)
    position += nsym * period - step + half
    word = (period - 2.0) * 2.0 ** 24
    outward = (rotation < 0 and word >= TIMING_ROTATION_BOUND) or (rotation >= 0 and word <= -TIMING_ROTATION_BOUND)
    if not locked and not outward and rotation != 0.0:
        period = period - rotation * 2.0 ** -24
    period = min(max(period - integral * error, PERIOD_LOW), PERIOD_HIGH)
    return position, period


class Determinant:
    """tg_tr's determinant detector in double precision: tone smoothers, Q against the smoothed tones
    before the previous vector, the block magnitude and its power-of-two shifts, the single-period
    term of the sum tone, the lock on the coherence of Q held by the amplitude contrast, and the
    half-symbol test with the negation of the smoothers after a step."""

    def __init__(self, nsym):
        levels = int(np.log2(nsym))
        self.smooth_log2 = max(8 - levels, 2)
        self.block = 1 << max(6 - levels, 1)
        self.contrast_block = 1 << max(6 - levels, 0)
        self.smooth = np.zeros(4, dtype=complex)
        self.before = np.zeros(4, dtype=complex)
        self.block_sum = 0j
        self.block_count = 0
        self.magnitude = None
        self.coherence = 0.0
        self.single = [0.0] * TIMING_SINGLE_DELAY
        self.contrast = 0.0
        self.deviation = 0.0
        self.contrast_sum = 0.0
        self.contrast_count = 0
        self.lock = False
        self.hold = False
        self.seen = False
        self.warm = 0
        self.run_on = 0
        self.run_off = 0

    def shifts(self):
        """Normalization shift, single-period shift and whether a block magnitude exists."""
        if self.magnitude is None:
            return 15, 0, False
        top = int(np.floor(np.log2(self.magnitude / 4))) if self.magnitude >= 4 else -1
        return min(max(top - 8, 0), 31), max(top, 0) // 2 + 2, True

    def vector(self, tones, flip):
        """Detector output of one vector with the half-symbol test and the coherence ratio. flip is
        set for the first vector laid out after a half-symbol step."""
        tones = clamp_tones(tones)
        reference = self.before / 2.0 ** self.smooth_log2
        if flip:
            reference = -reference
            self.smooth = -self.smooth
        q = np.add.reduce(TONE_SIGN * tones * reference)
        turn = np.sum(tones * np.conj(reference)).imag
        self.before = self.smooth.copy()
        self.smooth += tones - self.smooth / 2.0 ** self.smooth_log2
        shift, single_shift, started = self.shifts()
        magnitude = 0.0 if self.magnitude is None else self.magnitude
        quadrature = clamp(q.imag / 2.0 ** shift, TIMING_TERM_LIMIT)
        in_phase = clamp(q.real / 2.0 ** shift, TIMING_TERM_LIMIT)
        rotation = clamp(turn / 2.0 ** shift, TIMING_TERM_LIMIT)
        level = min(magnitude / 4 / 2.0 ** shift, 1023.0)

        # Single-period term, joining the determinant three vectors later
        single = level * tones[0].imag + quadrature * reference[0].real - in_phase * reference[0].imag
        self.single.append(single / 2.0 ** single_shift if started else 0.0)
        detector = clamp(quadrature + self.single.pop(0), TIMING_TERM_LIMIT)

        wrong = reference[0].real < 0 and reference[0].real ** 2 >= magnitude / 16
        self.block_sum += q
        self.block_count += 1
        if self.block_count == self.block:
            b = (abs(self.block_sum.real) + abs(self.block_sum.imag)) / self.block
            self.magnitude = 4 * b if self.magnitude is None else self.magnitude * 0.75 + b
            self.block_sum = 0j
            self.block_count = 0
        self.coherence += q.real - self.coherence / 64
        # Below the tone floor there is no clock tone, and the ratio counts as zero
        ratio = self.coherence / 64 / magnitude * 4 if magnitude / 4 >= TIMING_TONE_FLOOR else 0.0
        return detector, wrong, ratio, rotation

    def amplitude(self, value):
        """Amplitude contrast of one vector against its smoothed block deviation."""
        self.contrast += value - self.contrast / 64
        if self.contrast_count == 0:
            self.deviation += abs(self.contrast_sum) - self.deviation / 2.0 ** (6 - int(np.log2(self.contrast_block)))
            self.contrast_sum = value
        else:
            self.contrast_sum += value
        self.contrast_count = (self.contrast_count + 1) % self.contrast_block
        return self.contrast / 64 / max(self.deviation / 64, 1e-30)

    def decide(self, ratio, contrast):
        self.run_on = min(self.run_on + 1, TIMING_LOCK_RUN) if ratio >= TIMING_LOCK_ON else 0
        self.run_off = min(self.run_off + 1, TIMING_LOCK_RUN) if ratio < TIMING_LOCK_OFF else 0
        run = TIMING_CONFIRM_RUN if self.seen else TIMING_LOCK_RUN
        if self.lock and self.run_off >= run and contrast < TIMING_LOCK_OFF:
            self.lock = False
            self.hold = True
            self.seen = False
            self.warm = 0
        else:
            if self.lock and contrast >= TIMING_LOCK_ON:
                self.seen = True
            if not self.lock and self.warm >= TIMING_LOCK_WARM and self.run_on == TIMING_LOCK_RUN:
                self.lock = True
                self.hold = False
        self.warm = min(self.warm + 1, TIMING_LOCK_WARM)


def timing_and_equalizer(x, y, ns, qam, ppm=0.0, kp_shift=TIMING_KP_SHIFT, ki_shift=None, steps=None):
    """tg_tr's PI loop per vector of NSYM symbol slots feeding tg_mimo, driven by the determinant
    detector with the tap-centroid term while the equalizer is locked.

    The detector output, the proportional step of (err << 13) >> kp_shift and the integral step of
    err >> ki_shift are in tg_tr's units (2^-24 sample), with tg_tr's clamps on the tones, the
    detector terms, the loop error, the proportional step and the period. A fall of the lock holds
    the loop (proportional step muted, period frozen) until the lock rises again. The period starts
    at the channel's clock ratio, and before the lock tg_tr's acquisition rotation term pulls it as
    well. Returns the equalizer outputs, the Y restarts and the period per vector."""
    nsym = ns // 2
    ki_shift = timing_ki_shift(ns) if ki_shift is None else ki_shift
    nominal = min(max(2.0 / (1 + ppm * 1e-6), PERIOD_LOW), PERIOD_HIGH)
    proportional = 2.0 ** (13 - kp_shift - 24)
    integral = 2.0 ** (-ki_shift - 24)
    centroid_weight = 4.0 * 16 * CENTROID_WEIGHT

    # Unit RMS, as tg_tr's output holds 512 LSB per component
    scale = 1 / np.sqrt(np.mean(np.abs(x) ** 2))
    level_x = TIMING_LEVEL / np.sqrt(np.mean(np.abs(x) ** 2))
    level_y = TIMING_LEVEL / np.sqrt(np.mean(np.abs(y) ** 2))
    # A fast transmitter clock brings more symbol slots than input samples, so leave room for 1%
    mimo = Mimo(nsym, qam, steps or mimo_steps(ns), int(len(x) * 1.01) + 4 * ns + 64)
    detector = Determinant(nsym)
    pending = [0.0] * TIMING_DELAY
    rotations = [0.0] * TIMING_ROTATION_DELAY
    rotation_shift = 2.0 ** max(12 - 2 * int(np.log2(nsym)), 0)
    decisions = [None] * TIMING_DECISION_DELAY
    contrasts = [None] * TIMING_CONTRAST_DELAY
    tests = [False] * TIMING_HALF_TEST_DELAY
    flip = False
    half_steps = [0.0] * TIMING_HALF_DELAY
    half_run = 0
    position = 4.0
    period = nominal
    limit = len(x) - 4
    previous = None
    trace = []
    slots = np.arange(nsym)
    block = []
    while True:
        # The loop error of a vector moves the position TIMING_DELAY vectors later, so the positions
        # of that many vectors are known ahead if no half-symbol step comes between. They are
        # interpolated and reduced together, and a position that differs when its turn comes
        # starts a new block.
        if not block or block[0][0] != position or block[0][1] != period:
            speculative_position, speculative_period = position, period
            block = []
            for ahead in range(TIMING_DELAY):
                if speculative_position + slots[-1] * speculative_period + 2 >= limit:
                    break
                block.append((speculative_position, speculative_period))
                half = half_steps[0] if ahead == 0 else 0.0
                speculative_position, speculative_period = loop_step(
                    speculative_position, speculative_period, pending[ahead],
                    rotations[ahead] if ahead < len(rotations) else 0.0, half, detector.lock,
                    detector.hold, nsym, proportional, integral)
            if not block:
                break
            starts = np.array([entry[0] for entry in block])
            periods = np.array([entry[1] for entry in block])
            offsets = slots[None, :] * periods[:, None]
            points = np.empty((len(block), 2 * nsym))
            points[:, 0::2] = starts[:, None] + offsets
            points[:, 1::2] = starts[:, None] + offsets + 1.0
            block_x, block_y = cubic(x, points), cubic(y, points)
            fed_x, fed_y = block_x * scale, block_y * scale
            level_block_x, level_block_y = block_x * level_x, block_y * level_y
            if previous is not None:
                tones = block_tones(level_block_x, level_block_y, previous)
            else:
                # The first vector of the record has no slot before it
                tones = np.array([clock_tones(level_block_x[0], level_block_y[0], None)])
                if len(block) > 1:
                    first = (level_block_x[0, -2], level_block_x[0, -1], level_block_y[0, -2], level_block_y[0, -1])
                    tones = np.concatenate([tones, block_tones(level_block_x[1:], level_block_y[1:], first)])
            amplitudes = block_contrast(level_block_x, level_block_y)
            row = 0
        mimo.feed(fed_x[row], fed_y[row])
        trace.append(period)

        # Slot 0 pairs with the last slot of the previous vector
        tx, ty = level_block_x[row], level_block_y[row]
        error, wrong, ratio, rotation = detector.vector(tones[row], flip)
        rotations.append(rotation / rotation_shift)
        previous = (tx[-2], tx[-1], ty[-2], ty[-1])
        pending.append(clamp(error + (centroid_weight * mimo.centroid if mimo.locked else 0.0), TIMING_ERROR_LIMIT))
        decisions.append(ratio)
        tests.append(wrong)
        contrasts.append(detector.amplitude(amplitudes[row]))

        # Lock decision on the ratio of the vector 28 back and the contrast of the vector 23 back,
        # half-symbol test of the vector 26 back
        ratio = decisions.pop(0)
        contrast = contrasts.pop(0)
        wrong = tests.pop(0)
        step = 0.0
        held = detector.hold
        locked = detector.lock
        if ratio is not None:
            if detector.lock and not mimo.locked and wrong:
                half_run += 1
                if half_run == TIMING_HALF_RUN:
                    phase = (position + nsym * period) % 2.0
                    step = -1.0 if phase >= 1.0 else 1.0
                    half_run = 0
            else:
                half_run = 0
            detector.decide(ratio, contrast)
        half_steps.append(step)

        # The step of a vector uses the period before its own integrator update
        error = pending.pop(0)
        rotation = rotations.pop(0)
        half = half_steps.pop(0)
        flip = half != 0.0
        position, period = loop_step(position, period, error, rotation, half, locked, held, nsym, proportional,
                                     integral)
        block.pop(0)
        row += 1
    out, restarts = mimo.result()
    return out, restarts, np.array(trace)


def sliding_rows(signal, symbols):
    """Rows of the T/2 input window for output symbols n: signal[2n + 7 - k] for k = 0..14, with symbol
    n four symbols into the record so that the centre tap meets a symbol sample, as in tg_mimo."""
    index = 2 * symbols[:, None] + CENTER - np.arange(TAPS)[None, :] + CENTER + 1
    return signal[index]


# tg_mimo's settings at reset, the radii in units of 16 LSB^2 and the steps as log2 exponents at NS = 8
CMA_R2 = 32768
RDE_R2 = (6555, 32776, 58996)
STEP_SHIFT = 12
STEP_MIN = 2
STEP_MAX = 12
SPIKE = 4044 / 4096
LANE_STRIDE = 4
CENTROID_PERIOD = 16
CENTROID_PUBLISH = 12

# Center starts of a restart of the taps (hxx, hxy, hyx, hyy at tap 7): the spike, the spike turned
# by 22.5 degrees, and the spike turned by 22.5 degrees about the 45 degree axis
STARTS = (
    (4044, 0, 0, 4044),
    (3736, 1548, -1548, 3736),
    (3736, 1548j, 1548j, 3736),
)

# Lock metric: 4096 (CMA) or 16384 (RDE) times the mean squared error against R2 = 2, here against 1
LOCK_SCALE_CMA = 16384
LOCK_SCALE_RDE = 65536
LOCK_MAX = 65535
LOCK_THRESHOLD = 3072
LOCK_RELEASE = LOCK_THRESHOLD + (LOCK_THRESHOLD >> 2)
SOURCE_WINDOW_LOG2 = 8
SOURCE_THRESHOLD = 128 / 256
SOURCE_COUNT = 4

# Acquisition gear of the fixed step: 2^(4 + log2(NSYM/4)) larger until the lock, but not below the
# floor, one octave less per 2,048 vectors after it
GEAR_TOP = 4
GEAR_FLOOR = 8
GEAR_FALL = 2048
# The first lock must come within this many adapting vectors, or the taps restart from the next start
LOCK_WINDOW = 8192
# Vector of the rounding of update j, P j + P + ROUND_OFFSET
ROUND_OFFSET = 16

# One unit of the model's symbol energy is 2 x 512^2 LSB^2, the energy of a QPSK point
ENERGY_LSB = 2 * 512.0**2


def update_blocks(nsym):
    """Blocks per update, so that every update holds at least 16 gradient symbols per polarization."""
    return 4 if nsym >= 16 else 64 // nsym


def ring_error(power, qam):
    """CMA error against the QPSK radius, or RDE error against the ring picked by the mid-radius thresholds."""
    if not qam:
        return 16 * CMA_R2 / ENERGY_LSB - power
    rings = 16 * np.array(RDE_R2) / ENERGY_LSB
    thresholds = (rings[1:] + rings[:-1]) / 2
    return rings[np.searchsorted(thresholds, power, side="right")] - power


def level_floor(nsym):
    """Smallest per-tap step level, raised where four blocks form an update."""
    return 8 * (4 + int(np.log2(nsym // 4))) if nsym >= 16 else 0


def acquisition_error(power):
    """16QAM error while acquiring: CMA against Ra = R2 + R2/4 + R2/16, 21/16 of the middle ring."""
    middle = RDE_R2[1]
    return 16 * (middle + (middle >> 2) + (middle >> 4)) / ENERGY_LSB - power


class StepLevels:
    """Per-tap step levels in eighths of an octave, one per real tap component, and their smoothed gradients."""

    def __init__(self, low, high, floor):
        self.low = max(8 * low, floor)
        self.high = max(8 * high, self.low)
        self.level = None
        self.smoothed = None

    def clear(self):
        self.level = None
        self.smoothed = None

    def update(self, total, shift):
        """Returns the factor of each component for this update, then moves the levels for the next one.
        Unset levels start from the geared fixed-step exponent of this update."""
        parts = np.stack([total.real, total.imag], axis=-1)
        if self.level is None:
            self.level = np.full(parts.shape, int(np.clip(8 * shift, self.low, self.high)))
            self.smoothed = np.zeros(parts.shape)
        factor = 2.0 ** (-self.level / 8)
        factor = factor[..., 0] + 1j * factor[..., 1]

        # Agreement grows the step by 2^(1/8) and disagreement shrinks it by 2^(-1/4), inside the clamp at 1/2
        known = self.smoothed != 0
        agree = known & ((parts < 0) == (self.smoothed < 0))
        disagree = known & ((parts < 0) != (self.smoothed < 0))
        self.level = np.where(agree, np.maximum(self.low, self.level - 1), self.level)
        self.level = np.where(disagree, np.minimum(self.high, self.level + 2), self.level)
        self.smoothed = self.smoothed + (parts - self.smoothed) / 4
        return factor


def scaled(real_and_imag, factor):
    return real_and_imag.real * factor.real + 1j * real_and_imag.imag * factor.imag


def source_hit(ox, oy):
    """tg_srcmon's test on one window: any lag of c(d) = E{x[n] y*[n-d]} above the threshold against the powers."""
    power = np.mean(np.abs(ox) ** 2) * np.mean(np.abs(oy) ** 2)
    lags = [np.mean(ox[3:-3] * np.conj(np.roll(oy, lag)[3:-3])) for lag in range(-3, 4)]
    return max(abs(value) ** 2 for value in lags) > SOURCE_THRESHOLD * power


class Mimo:
    """tg_mimo's adaptation in double precision, per valid vector of nsym symbols per polarization.

    Samples arrive a vector at a time from the timing loop, and blocks are filtered as soon as their
    window is complete. Blocks are numbered from the last restart of the taps. Update j sums the
    gradients of blocks Pj to Pj+P-1 on NSYM/4 lanes each and reaches the taps for block Pj+P+19 with
    per-tap steps (Pj+P+17 with the fixed step), with the gear and the settled flag as they stood at
    block Pj+P+16, where the design rounds. Until the first lock the gradient of 16QAM takes the CMA
    radius Ra, and every tap takes the geared fixed step until a block in lock at which the gear no
    longer changes the step sets the settled flag. The acquired flag that picks the error is read once
    per update period rather than at block u + 8, so the model may differ from the design by up to
    P + 8 blocks around the first lock. After LOCK_WINDOW blocks without a first lock the taps restart
    from the next center start."""

    def __init__(self, nsym, qam, steps, capacity):
        shift, low, high = steps
        self.nsym = nsym
        self.qam = qam
        self.shift = shift
        self.per_tap = low < high
        self.period = update_blocks(nsym)
        self.delay = self.period + (19 if self.per_tap else 17)
        self.floor = GEAR_FLOOR
        self.gear_top = GEAR_TOP + int(np.log2(nsym // 4))
        self.levels = StepLevels(low, high, level_floor(nsym)) if self.per_tap else None
        self.samples = np.zeros((2, capacity), dtype=complex)
        self.filled = 0
        self.out = np.zeros((2, capacity // 2), dtype=complex)
        self.h = np.zeros((2, 2, TAPS), dtype=complex)
        self.lanes = np.arange(0, nsym, LANE_STRIDE)
        self.window = (1 << SOURCE_WINDOW_LOG2) * nsym
        self.hits = 0
        self.restarts = 0
        self.retries = 0
        self.blocks = 0
        self.first = self.delay % self.period

        # Lock metric averaged over 2^A blocks, A = 9 - log2(NSYM/2)
        self.average = 2.0 ** -(9 - int(np.log2(nsym // 2)))
        self.centroid = 0.0
        self.centroid_next = 0.0
        self.start = 0
        self.restart(0, 0)

    def restart(self, base, start):
        """Restart of the taps: center start, gear, lock, acquired flag, levels and update schedule."""
        self.base = base
        self.start = start
        self.h[:] = 0
        values = np.array(STARTS[start]) / 4096
        self.h[0, 0, CENTER], self.h[0, 1, CENTER], self.h[1, 0, CENTER], self.h[1, 1, CENTER] = values
        self.gear = self.gear_top
        self.gear_count = 0
        self.gear_before = {}
        self.acquired_before = {}
        self.settled_before = {}
        self.metric = LOCK_MAX
        self.phase_metric = [LOCK_MAX] * LANE_STRIDE
        self.locked = False
        self.acquired = False
        self.settled = False
        self.totals = {}
        self.pending = {}
        self.update = 1
        if self.levels:
            self.levels.clear()

    def feed(self, x, y):
        count = len(x)

        # A timing loop that runs fast while there is no signal can bring more slots than expected
        if self.filled + count > self.samples.shape[1]:
            grow = max(count, self.samples.shape[1] // 8)
            self.samples = np.concatenate([self.samples, np.zeros((2, grow), dtype=complex)], axis=1)
            self.out = np.concatenate([self.out, np.zeros((2, grow // 2 + 1), dtype=complex)], axis=1)
        self.samples[0, self.filled:self.filled + count] = x
        self.samples[1, self.filled:self.filled + count] = y
        self.filled += count
        while True:
            begin = self.blocks
            relative = begin - self.base
            if relative == LOCK_WINDOW and not self.acquired and not self.locked:
                # Retry: the vector is not counted, and its block already sees the new start
                if 2 * (begin + 1) * self.nsym + 2 * CENTER + 2 > self.filled:
                    break
                self.restart(begin + 1, (self.start + 1) % len(STARTS))
                self.retries += 1
                self.filter(begin, begin + 1, counted=False)
                self.blocks = begin + 1
                continue

            # Chunks end where updates are applied, and at the vector of a possible retry
            if relative < self.first:
                end = self.base + self.first
            else:
                end = self.base + self.first + ((relative - self.first) // self.period + 1) * self.period
            if relative < LOCK_WINDOW < end - self.base:
                end = self.base + LOCK_WINDOW
            if 2 * end * self.nsym + 2 * CENTER + 2 > self.filled:
                break
            self.filter(begin, end)
            self.blocks = end

    def exponent(self, gear):
        """Geared fixed-step exponent, never below the floor unless the step exponent already is."""
        if self.shift - gear >= self.floor:
            return self.shift - gear
        return self.floor if self.floor < self.shift else self.shift

    def step_gear(self, relative, locked):
        if relative % self.period == ROUND_OFFSET % self.period:
            self.gear_before[relative] = self.gear
            self.acquired_before[relative] = self.acquired
            self.settled_before[relative] = self.settled
        if not locked:
            self.gear, self.gear_count = self.gear_top, 0
        elif self.gear:
            if self.gear_count == GEAR_FALL - 1:
                self.gear -= 1
            self.gear_count = (self.gear_count + 1) % GEAR_FALL

    def apply(self, relative):
        """The update due at this block, with the step of its rounding vector."""
        total = self.pending.pop(relative, None)
        if total is None:
            return
        rounding = relative - self.delay + self.period + ROUND_OFFSET
        gear = self.gear_before.pop(rounding)
        self.acquired_before.pop(rounding)
        settled = self.settled_before.pop(rounding)
        if self.per_tap and settled:
            change = scaled(total, self.levels.update(total, self.exponent(gear)))
        else:
            change = total * 2.0 ** -self.exponent(gear)
            if self.per_tap:
                self.levels.clear()
        self.h += 2.0**-3 * change

    def filter(self, begin, end, counted=True):
        nsym = self.nsym
        if counted:
            self.apply(begin - self.base)
        symbols = np.arange(begin * nsym, end * nsym)
        windows = np.stack([sliding_rows(self.samples[0], symbols), sliding_rows(self.samples[1], symbols)])
        h = self.h
        for pol in range(2):
            self.out[pol, symbols] = windows[0] @ h[pol, 0] + windows[1] @ h[pol, 1]
        if not counted:
            return

        # Gradient lanes 4j + r, r stepping with the block
        block = np.arange(begin, end)
        relative = block - self.base
        lane = (relative % LANE_STRIDE)[:, None] + self.lanes[None, :]
        index = block[:, None] * nsym + lane
        z = self.out[:, index]
        power = np.abs(z) ** 2
        error = ring_error(power, self.qam)
        acquiring = not self.acquired or (not self.settled and not self.locked)
        drive = acquisition_error(power) if self.qam and acquiring else error
        rows = (block - begin)[:, None] * nsym + lane
        gradient = np.einsum("pbl,iblk->bpik", drive * z, np.conj(windows[:, rows]))
        for number, value in zip(relative, gradient):
            if number >= self.period:
                key = number // self.period
                self.totals[key] = self.totals.get(key, 0) + value

        # Lock metric per lane phase with its hysteresis on the three largest, the first lock within
        # the window, and the gear on the lock from before the block
        scale = LOCK_SCALE_RDE if self.qam else LOCK_SCALE_CMA
        for number, value in zip(relative.tolist(), np.mean(error ** 2, axis=(0, 2)).tolist()):
            settles = self.locked and (self.gear == 0 or self.shift <= self.floor or not self.qam)
            self.step_gear(number, self.locked)
            may_lock = self.acquired or number < LOCK_WINDOW
            self.acquired = self.acquired or self.locked
            self.settled = self.settled or settles
            total = sum(self.phase_metric) - min(self.phase_metric)
            self.locked = (total < 3 * LOCK_THRESHOLD and may_lock) or (self.locked and total < 3 * LOCK_RELEASE)
            phase = number % LANE_STRIDE
            self.phase_metric[phase] += LANE_STRIDE * self.average * (min(LOCK_MAX, scale * value) - self.phase_metric[phase])
            self.metric = total / 3

        # Updates whose blocks are complete wait for the loop delay
        last = relative[-1]
        while self.period * self.update + self.period <= last + 1:
            self.pending[self.period * self.update + self.delay] = self.totals.pop(self.update)
            self.update += 1

        # Centroid snapshot every 16 blocks, published 12 blocks later
        for number in relative.tolist():
            if number % CENTROID_PERIOD == 0:
                self.centroid_next = tap_centroid(self.h)
            elif number % CENTROID_PERIOD == CENTROID_PUBLISH:
                self.centroid = self.centroid_next

        # Source loss over windows of 2^8 vectors, then the Y filters reload from X
        window = self.window
        if end * nsym // window > begin * nsym // window and end * nsym >= window:
            last = end * nsym // window * window
            if source_hit(self.out[0, last - window:last], self.out[1, last - window:last]):
                self.hits += 1
            else:
                self.hits = 0
            if self.hits >= SOURCE_COUNT:
                self.h[1, 1] = np.conj(self.h[0, 0][::-1])
                self.h[1, 0] = -np.conj(self.h[0, 1][::-1])
                self.restarts += 1
                self.hits = 0

    def result(self):
        return self.out[:, :self.blocks * self.nsym], self.restarts


def tap_centroid(h):
    """Energy centroid of the four filters minus the centre tap, in T/2 taps."""
    energy = np.sum(np.abs(h) ** 2, axis=(0, 1))
    total = energy.sum()
    return float(np.sum((np.arange(TAPS) - CENTER) * energy) / total) if total > 0 else 0.0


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


# tg_foe's fine loop: gain 2^-s per vector, the error of a vector applied D_L vectors later
FINE_SHIFT = 8
FINE_LIMIT = 1 / 8
INNER_BELOW = 314660 / ENERGY_LSB
OUTER_FROM = 734190 / ENERGY_LSB


def fine_delay(ns):
    return 12 + int(np.ceil(np.log2(ns) / 2)) + 12


def qpsk_like(values, qam, pilots=None):
    """Symbols the fine estimator uses: every QPSK symbol, in 16QAM the inner and outer rings and the pilot lane."""
    if not qam:
        return np.ones(values.shape, dtype=bool)
    power = np.abs(values) ** 2
    used = (power < INNER_BELOW) | (power >= OUTER_FROM)
    return used if pilots is None else used | pilots


def product(a, b):
    """Complex product by its four real products, as NumPy forms the product of two scalars. The
    array loop may fuse a multiply and an add, which changes the last bit."""
    return (a.real * b.real - a.imag * b.imag) + 1j * (a.real * b.imag + a.imag * b.real)


def fine_frequency(out, nsym, qam=False, preset=0.0, pilots=None, shift=FINE_SHIFT):
    """First-order loop on the differential fourth power of the rotated symbols, one update per vector.

    The NCO rotates lane k of vector n by phi0(n) + k F(n). Rotation leaves a pair's product turned
    by the frequency of the vector that holds its later symbol, or by the previous vector's for lane 0,
    so the products are formed once and the loop only turns their per-vector sums. Returns the
    rotated symbols and F per vector in turns per symbol."""
    vectors = out.shape[1] // nsym
    count = vectors * nsym
    out = out[:, :count]
    previous = np.concatenate([np.zeros((2, 1), dtype=complex), out[:, :-1]], axis=1)
    used = qpsk_like(out, qam, None if pilots is None else pilots[:, :count])
    pair = used & np.concatenate([np.zeros((2, 1), dtype=bool), used[:, :-1]], axis=1)
    fourth = np.where(pair, (out * np.conj(previous)) ** 4, 0).sum(axis=0).reshape(vectors, nsym)
    inside = fourth[:, 1:].sum(axis=1)
    across = fourth[:, 0]
    delay = fine_delay(2 * nsym)
    frequency = np.zeros(vectors + 1)
    frequency[0] = preset
    error = np.zeros(vectors)

    # The error of a vector reaches the frequency a loop delay later, so the frequencies of that
    # many vectors follow from errors already known, and their errors are formed together
    for begin in range(0, vectors, delay):
        end = min(begin + delay, vectors)
        for n in range(begin, end):
            step = error[n - delay] / (8 * np.pi) * 2.0**-shift if n >= delay else 0.0
            frequency[n + 1] = min(max(frequency[n] + step, -FINE_LIMIT), FINE_LIMIT)
        numbers = np.arange(begin, end)
        total = (product(inside[begin:end], np.exp(-8j * np.pi * frequency[begin:end]))
                 + product(across[begin:end], np.exp(-8j * np.pi * frequency[np.maximum(numbers - 1, 0)])))
        error[begin:end] = np.where(total != 0, np.angle(total), 0.0)
    frequency = frequency[:-1]
    start = np.concatenate([[0.0], np.cumsum(nsym * frequency)[:-1]])
    phase = (start[:, None] + np.arange(nsym)[None, :] * frequency[:, None]).reshape(-1)
    return out * np.exp(-2j * np.pi * phase)[None, :], frequency


CPR_WINDOW = 8


def phase_estimate(out, half_window=CPR_WINDOW):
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


def blind_phase_search(out, half_window=CPR_WINDOW, phases=32):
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

    # tg_demap's fixed levels: QPSK at unit energy, 16QAM on levels of 1 and 3
    scale = np.sqrt(framing.mean_energy(mode)) if mode == framing.QAM16 else 1.0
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
    # Offsets of the four known symbols before each superframe's first data block, None before
    # the first superframe, where tg_frm's alignment check has no history yet
    history = [None, None]
    for index in range(superframes):
        ahead = []
        for pol, name in enumerate(("x", "y")):
            # Follow a timing slip of a symbol or two, as a frame re-hunt would
            starts[pol] = align(signals[pol], name, frame, starts[pol] + (frame.length if index else 0), reach=2)
            base = starts[pol]
            if base + frame.length + 3 * frame.nsym + 1 > len(signals[pol]):
                break
            sf = signals[pol][base:base + frame.length + 3 * frame.nsym + 1]
            pilots = sf[frame.pilot_index]
            turns = quadrant(pilots * np.conj(frame.known[name]["pilots"]))
            closing = np.append(turns[1:], quadrant(sf[frame.length] * np.conj(frame.known[name]["header"][0])))
            suspect_blocks += int(np.sum(turns != closing))

            # Offsets of the known lane-0 symbols u_0 to u_67: the header's symbol 0, the pilots, and
            # the next header's symbol 0 and pilots 1 to 3
            header = frame.known[name]["header"][0]
            later = [quadrant(sf[frame.length + k * frame.nsym] * np.conj(frame.known[name]["pilots"][k - 1]))
                     for k in (1, 2, 3)]
            offsets = np.concatenate([[quadrant(sf[0] * np.conj(header))], turns, closing[-1:], later])
            ahead.append(offsets)
        if len(ahead) < 2:
            break

        # tg_frm's rule for data block j (1 to 63) with a to f the offsets u_(j-1) to u_(j+4): a to
        # d agree, c to f change at most once, not both polarizations change in c to f, and at
        # least 6 of the 8 pairs of neighbors from u_(j-4) to u_(j+4) agree
        moved = np.ones(framing.BLOCKS - 1, dtype=bool)
        for pol in range(2):
            u = ahead[pol]
            a, b, c, d, e, f = (u[k:k + framing.BLOCKS - 1] for k in range(6))
            changes = (c != d).astype(int) + (d != e) + (e != f)
            flagged[index] |= ~((a == b) & (b == c) & (c == d) & (changes <= 1))
            moved &= changes > 0
            earlier = history[pol] if history[pol] is not None else np.full(4, -1)
            chain = np.concatenate([earlier, u])
            agree = (chain[1:] == chain[:-1]) & (chain[:-1] >= 0)
            window = np.array([agree[j:j + 8].sum() for j in range(1, framing.BLOCKS)])
            flagged[index] |= window < 6
            history[pol] = u[60:64]
        flagged[index] |= moved

        for pol, name in enumerate(("x", "y")):
            base = starts[pol]
            sf = signals[pol][base:base + frame.length + 3 * frame.nsym + 1]
            pilots = sf[frame.pilot_index]
            u = ahead[pol]
            turns = u[1:framing.BLOCKS]
            data = sf[frame.data_index].reshape(framing.BLOCKS - 1, -1)
            data = data * np.exp(-1j * np.pi / 2 * turns)[:, None]
            monitor.add(data.reshape(-1))
            errors, count = header_bit_errors(sf[:frame.nsym], frame.known[name]["header"])
            header_errors += errors
            header_bits += count
            header_turn = quadrant(sf[0] * np.conj(frame.known[name]["header"][0]))
            known_levels["header"].append(folded(sf[:frame.nsym] * np.exp(-1j * np.pi / 2 * header_turn),
                                                 frame.known[name]["header"]))
            # Pilots are taken in the quadrant their two neighbors agree on, as tg_frm gives them
            neighbors = np.where(u[:-5] == u[2:-3], u[:-5], turns)
            corrected_pilots = pilots * np.exp(-1j * np.pi / 2 * neighbors)
            known_levels["pilots"].append(folded(corrected_pilots, frame.known[name]["pilots"]))
            pilot_errors += int(np.sum(sign_bits(corrected_pilots) != sign_bits(frame.known[name]["pilots"])))
            data = data.reshape(-1) * scale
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


def pilot_errors_by_neighbours(out, frame, settle):
    """Pilot bits decided in the quadrant that the known symbols on either side of each pilot agree
    on (the header's symbol 0 before pilot 1, the next header's symbol 0 after pilot 63). A pilot
    whose neighbours disagree is not counted."""
    _, start, swap, conj = hunt(out[:, settle:], frame)
    signals = [out[swap], out[1 - swap]]
    if conj:
        signals = [np.conj(value) for value in signals]
    errors = 0
    bits = 0
    for pol, name in enumerate(("x", "y")):
        base = align(signals[pol], name, frame, start + settle)
        known = np.concatenate([frame.known[name]["header"][:1], frame.known[name]["pilots"], frame.known[name]["header"][:1]])
        while base + frame.length + 1 <= len(signals[pol]):
            lane0 = signals[pol][base + np.arange(framing.BLOCKS + 1) * frame.nsym]
            offsets = quadrant(lane0 * np.conj(known))
            agreed = offsets[:-2] == offsets[2:]
            pilots = lane0[1:-1][agreed] * np.exp(-1j * np.pi / 2 * offsets[:-2][agreed])
            errors += int(np.sum(sign_bits(pilots) != sign_bits(frame.known[name]["pilots"][agreed])))
            bits += 2 * int(np.sum(agreed))
            base = align(signals[pol], name, frame, base + frame.length, reach=2)
    return {"pilot_errors_by_neighbours": errors, "pilot_bits_by_neighbours": bits}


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


def equalizer_settled(out, qam, window=4096, margin=1.3):
    """First symbol after which the smoothed modulus error of both outputs stays within a margin of its end value."""
    settled = 0
    kernel = np.ones(window) / window
    for pol in range(out.shape[0]):
        error = np.convolve(ring_error(np.abs(out[pol]) ** 2, qam) ** 2, kernel, mode="valid")
        final = np.mean(error[-max(1, len(error) // 10):])
        above = np.flatnonzero(error > margin * final)
        settled = max(settled, int(above[-1]) + window if len(above) else 0)
    return settled


def lock_cycles(trace, settled, nsym, frame):
    """Rough lock times in cycles: one vector per valid cycle and one idle cycle in 1,024."""
    stretch = 1024 / 1023
    timing = settle_index(trace, 2e-4)
    frame_symbol = (settled // frame.length + 1) * frame.length
    return {
        "timing_lock_cycle": int(timing * stretch),
        "equalizer_lock_cycle": int((timing + settled / nsym) * stretch),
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


def mimo_steps(ns):
    extra = int(np.log2(ns // 8))
    return STEP_SHIFT + extra, STEP_MIN + extra, STEP_MAX + extra


def equalize(channel, x, y, steps=None):
    """Timing recovery and the 2x2 equalizer, with the register defaults of the steps unless given."""
    qam = channel["mode"] == framing.QAM16
    return timing_and_equalizer(x, y, int(channel["ns"]), qam, float(channel["ppm"]), steps=steps)


def pilot_lanes(symbols, frame, settle):
    """Lane of each polarization's block starts from the hunt, as tg_frm reports them, from settle on."""
    _, start, swap, _ = hunt(symbols[:, settle:], frame)
    start += settle
    mask = np.zeros(symbols.shape, dtype=bool)
    first = settle // frame.nsym * frame.nsym
    for pol, name in enumerate(("x", "y")):
        source = swap if pol == 0 else 1 - swap
        lane = align(symbols[source], name, frame, start) % frame.nsym
        mask[source, first + lane::frame.nsym] = True
    return mask


def carrier(out, channel, frame, preset, settle):
    """tg_foe's fine loop and tg_cpr's estimator. In 16QAM the fine loop adds the pilot lane once the
    frame is found, so the chain runs a second time with the lanes that the first pass found."""
    nsym = frame.nsym
    qam = channel["mode"] == framing.QAM16
    window = int(channel.get("cpr_window", CPR_WINDOW))
    rotated, frequency = fine_frequency(out, nsym, qam, preset)
    phased = blind_phase_search(rotated, window) if qam else phase_estimate(rotated, window)
    if qam:
        pilots = pilot_lanes(phased, frame, settle)
        rotated, frequency = fine_frequency(out, nsym, qam, preset, pilots)
        phased = blind_phase_search(rotated, window)
    return phased, frequency


def run(folder, skip_fraction=0.25, steps=None):
    channel, x, y, coarse = front(folder)
    nsym = int(channel["ns"]) // 2
    frame = framing.Superframe(nsym)
    out, restarts, trace = equalize(channel, x, y, steps)

    # Bits count from the later of the skipped fraction and the equalizer's convergence
    qam = channel["mode"] == framing.QAM16
    settled = equalizer_settled(out, qam)
    settle = min(max(int(out.shape[1] * skip_fraction), settled), int(out.shape[1] * MAX_SKIP))

    # A coarse estimate below Rs/64 starts the fine term and leaves the word at zero
    preset = coarse["coarse_estimate_hz"] / SYMBOL_RATE if coarse["prerotator_hz"] == 0 else 0.0
    out_phased, frequency = carrier(out, channel, frame, preset, settle)

    # Word transfer: a fine term of Rs/64 or more moves into the word until Rs/64 is left. The model
    # applies its end state, from its own fine estimate of the first pass, to a second pass.
    residual = float(np.mean(frequency[int(len(frequency) * skip_fraction):]))
    if abs(residual) >= FINE_SPLIT:
        channel, x, y, coarse = front(folder, residual - np.sign(residual) * FINE_SPLIT)
        out, restarts, trace = equalize(channel, x, y, steps)
        settled = equalizer_settled(out, qam)
        settle = min(max(int(out.shape[1] * skip_fraction), settled), int(out.shape[1] * MAX_SKIP))
        out_phased, frequency = carrier(out, channel, frame, np.sign(residual) * FINE_SPLIT, settle)

    out = out_phased
    result, constellation = recover(out, frame, channel, folder, settle)

    ber = result["bit_errors"] / max(result["bits"], 1)
    result.update({
        "ber": ber,
        "q_ber_db": float(q_from_ber(ber)),
        "q_constellation_db": float(q_constellation(constellation)),
        "cma_restarts": restarts,
        **lock_cycles(trace, settled, nsym, frame),
        "timing_period_end": float(trace[-1]),
        **coarse,
        "fine_end_hz": float(frequency[-1] * SYMBOL_RATE),
        **pilot_errors_by_neighbours(out, frame, settle),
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
    parser.add_argument("--mimo-step", type=int, nargs=3, metavar=("SHIFT", "MIN", "MAX"),
                        help="tg_mimo's step exponents in place of the register defaults")
    args = parser.parse_args()
    result = run(args.folder, args.skip, args.mimo_step)
    with open(os.path.join(args.folder, "model.json"), "w") as handle:
        json.dump(result, handle, indent=2)
    with open(os.path.join(args.folder, "model.txt"), "w") as handle:
        handle.write(f"bits {result['bits']}\nbit_errors {result['bit_errors']}\nq_ber_db {result['q_ber_db']:.3f}\n")
        for key in ("hard_bit_errors", "zero_llrs", "llr_scale", "mon_snr_db", "mon_evm_db", "mon_q_db", "header_bits",
                    "header_bit_errors", "pilot_bit_errors", "pilot_errors_by_neighbours", "pilot_bits_by_neighbours",
                    "header_q_db", "pilot_q_db",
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
