#!/usr/bin/env python3
# Channel generator: framed DP-QPSK or DP-16QAM through an optical channel into four 8-bit ADC lanes
import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import events  # noqa: E402
import framing  # noqa: E402

CLOCK_HZ = 533.333333e6
SAMPLE_RATE = 128 * CLOCK_HZ
SYMBOL_RATE = SAMPLE_RATE / 2
LIGHT_SPEED = 299792458.0
WAVELENGTH = 1550e-9
ROLL_OFF = 0.1
IDLE_PERIOD = 1024
GUARD_SYMBOLS = 2048
INTERP_HALF = 16

DEFAULTS = {
    "mode": framing.QPSK,
    "ns": 8,
    "cycles": 20000,
    "snr_db": 20.0,
    "cd_ps_nm": 0.0,
    "freq_offset_hz": 0.0,
    "linewidth_hz": 0.0,
    "rotation": "none",
    "rotation_deg": 0.0,
    "rotation_phase_deg": 0.0,
    "dgd_ps": 0.0,
    "pdl_db": 0.0,
    "hybrid_deg": 0.0,
    "ppm": 0.0,
    "sampling_phase": "random",
    "loading_rms": 40.0,
    "idle_phase": IDLE_PERIOD - 1,
    "frame_offset": "random",
    "lane_skew": [0, 0, 0, 0],
    "swap_xy": False,
    "invert_q": False,
    "header_gap_cycle": None,
    "mode_switch": [],
    "cd_alt_ps_nm": None,
    "pmd": None,
    "pol_seed": None,
    "pulse": "root",
    "rotation_after_phase_deg": 0.0,
    "registers": {},
}

# A case's own polarization draw ("pol_seed") comes from a stream apart from the run seed's
POL_STREAM = 2


def cd_phase(freq, cd_ps_nm):
    """Phase of the fiber's CD response, exp(-j pi D L lambda^2 f^2 / c), in radians."""
    dispersion = cd_ps_nm * 1e-3
    return -np.pi * dispersion * WAVELENGTH**2 * freq**2 / LIGHT_SPEED


def raised_cosine_root(freq, symbol_rate, roll_off):
    """Root-raised-cosine amplitude with a peak of 1."""
    edge_low = (1.0 - roll_off) * symbol_rate / 2
    edge_high = (1.0 + roll_off) * symbol_rate / 2
    magnitude = np.abs(freq)
    response = np.zeros_like(magnitude)
    response[magnitude <= edge_low] = 1.0
    slope = (magnitude > edge_low) & (magnitude < edge_high)
    argument = np.pi / (roll_off * symbol_rate) * (magnitude[slope] - edge_low)
    response[slope] = np.sqrt(0.5 * (1.0 + np.cos(argument)))
    return response


def cd_coefficients(ns, cd_ps_nm, matched=True):
    """Inverse CD, times the matched filter unless the whole raised cosine is sent, at the 8*NS
    natural-order FFT bins, 14-bit with 1.0 = 4096."""
    points = 8 * ns
    bins = np.arange(points)
    freq = np.where(bins < points // 2, bins, bins - points) * SAMPLE_RATE / points
    response = np.exp(-1j * cd_phase(freq, cd_ps_nm))
    if matched:
        response = response * raised_cosine_root(freq, SYMBOL_RATE, ROLL_OFF)
    real = np.clip(np.round(response.real * 4096), -8192, 8191).astype(int)
    imag = np.clip(np.round(response.imag * 4096), -8192, 8191).astype(int)
    return real, imag


def prbs23(state, count):
    """PRBS23 (x^23 + x^18 + 1) from a nonzero 23-bit state, 18 bits at a time."""
    bits = np.zeros(count + 23, dtype=np.uint8)
    for index in range(23):
        bits[index] = (state >> (22 - index)) & 1
    position = 23
    while position < count + 23:
        step = min(18, count + 23 - position)
        bits[position:position + step] = bits[position - 23:position - 23 + step] ^ bits[position - 18:position - 18 + step]
        position += step
    return bits[23:]


def haar_unitary(rng):
    matrix = rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))
    q, r = np.linalg.qr(matrix)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def rotation(angle_deg, phase_deg=0.0):
    """Unitary matrix that sends X to the state at angle_deg with Y delayed in phase by phase_deg
    (0 for a linear state, 90 with 45 degrees for a circular one)."""
    angle = np.radians(angle_deg)
    phase = np.exp(1j * np.radians(phase_deg))
    return np.array([[np.cos(angle), -np.sin(angle) * np.conj(phase)], [np.sin(angle) * phase, np.cos(angle)]],
                    dtype=complex)


def wiener_phase(rng, count, linewidth, rate):
    if linewidth <= 0:
        return np.zeros(count)
    steps = rng.normal(scale=np.sqrt(2 * np.pi * linewidth / rate), size=count)
    return np.cumsum(steps)


def resample(signal, positions):
    """Kaiser-windowed sinc interpolation of signal at fractional sample positions."""
    out = np.zeros(len(positions), dtype=complex)
    offsets = np.arange(-INTERP_HALF + 1, INTERP_HALF + 1)
    chunk = 65536
    for start in range(0, len(positions), chunk):
        pos = positions[start:start + chunk]
        base = np.floor(pos).astype(np.int64)
        frac = pos - base
        distance = frac[:, None] - offsets[None, :]
        window = np.kaiser(2 * INTERP_HALF + 1, 8.0)
        taper = np.interp(distance, np.linspace(-INTERP_HALF, INTERP_HALF, 2 * INTERP_HALF + 1), window)
        weights = np.sinc(distance) * taper
        out[start:start + chunk] = np.sum(signal[base[:, None] + offsets[None, :]] * weights, axis=1)
    return out


def lane_impairments(channel, lanes):
    """ADC lane skew in whole samples (XI, XQ, YI, YQ), X/Y swap and Q inversion."""
    lanes = [np.roll(lane, int(delay)) for lane, delay in zip(lanes, channel["lane_skew"])]
    if channel["invert_q"]:
        lanes = [lanes[0], -lanes[1], lanes[2], -lanes[3]]
    if channel["swap_xy"]:
        lanes = lanes[2:] + lanes[:2]
    return lanes


def gap_symbols(valid, ns, phase, ratio):
    """Transmitted symbol (from the first ADC sample's) at which each idle cycle cuts the stream."""
    idle = np.flatnonzero(valid == 0)
    samples_before = (idle - np.arange(len(idle))) * ns
    return idle, (phase + samples_before * ratio) / 2


def header_gap_offset(channel, valid, phase, ratio, frame):
    """Frame offset that puts the gap of the idle cycle at or after header_gap_cycle in mid-header."""
    idle, symbol = gap_symbols(valid, int(channel["ns"]), phase, ratio)
    index = min(int(np.searchsorted(idle, int(channel["header_gap_cycle"]))), len(idle) - 1)
    return int(np.round(frame.nsym / 2 - symbol[index])) % frame.length


def switch_superframes(channel, valid, phase, ratio, frame, frame_offset):
    """First superframe sent in the other mode after each cycle of mode_switch (absolute numbering)."""
    ns = int(channel["ns"])
    first = []
    for cycle in channel["mode_switch"]:
        samples = int(valid[:int(cycle)].sum()) * ns
        symbol = frame_offset + (phase + samples * ratio) / 2
        first.append(int(np.floor(symbol / frame.length)) + 1)
    return first


def superframe_modes(channel, superframe_first, superframe_count):
    other = framing.QAM16 if channel["mode"] == framing.QPSK else framing.QPSK
    modes = []
    for index in range(superframe_first, superframe_first + superframe_count):
        toggles = sum(1 for switch in channel.get("switch_superframes", []) if index >= switch)
        modes.append(other if toggles % 2 else channel["mode"])
    return modes


def switched_stream(channel, frame, pol, bits, superframe_first, superframe_count):
    """Superframes each in its own mode and level, from four payload bits per symbol."""
    bits = bits.reshape(superframe_count, -1, 4)
    rows = []
    for row, mode in zip(bits, superframe_modes(channel, superframe_first, superframe_count)):
        used = row[:, :framing.bits_per_symbol(mode)].reshape(-1)
        rows.append(frame.assemble(pol, framing.symbol_map(mode, used)) / np.sqrt(framing.mean_energy(mode)))
    return np.concatenate(rows)


def write_link_info(channel, valid, phase, ratio, frame, out_dir):
    """Key-value file for the link tests: deskew word, expected hypothesis, idle gaps at a header and modes."""
    skew = [int(delay) for delay in channel["lane_skew"]]
    deskew = 0
    for lane, delay in enumerate(skew):
        deskew |= (max(skew) - delay) << (4 * lane)
    idle, symbol = gap_symbols(valid, int(channel["ns"]), phase, ratio)
    position = (channel["frame_offset"] + symbol) % frame.length
    at_header = idle[(position > frame.length - frame.nsym / 2) | (position < 1.5 * frame.nsym)]
    with open(os.path.join(out_dir, "link.txt"), "w") as handle:
        handle.write(f"deskew {deskew}\nswap {int(bool(channel['swap_xy']))}\nconj {int(bool(channel['invert_q']))}\n")
        handle.write(f"header_gaps {len(at_header)}\n")
        for number, cycle in enumerate(at_header):
            handle.write(f"header_gap_{number} {int(cycle)}\n")
        rows = np.flatnonzero(valid)
        for number, superframe in enumerate(channel.get("switch_superframes", [])):
            sample = int((2 * (superframe * frame.length - channel["frame_offset"]) - phase) / ratio)
            handle.write(f"switch_cycle_{number} {int(rows[min(sample // int(channel['ns']), len(rows) - 1)])}\n")
        modes = superframe_modes(channel, channel["first_superframe"], channel["superframes"])
        for number, mode in enumerate(modes):
            handle.write(f"superframe_mode_{number} {int(mode == framing.QAM16)}\n")
    if channel["cd_alt_ps_nm"] is not None:
        real, imag = cd_coefficients(int(channel["ns"]), float(channel["cd_alt_ps_nm"]), channel["pulse"] == "root")
        with open(os.path.join(out_dir, "cd_coef_alt.txt"), "w") as handle:
            for re_value, im_value in zip(real, imag):
                handle.write(f"{re_value} {im_value}\n")


def substitute_codes(channel, codes, valid, out_dir):
    """ADC codes replaced from a cycle on by a source without a symbol clock: a CW tone per
    polarization or Gaussian noise, each lane with its own noise. A part without "cycles" runs
    to the end of the record."""
    ns = int(channel["ns"])
    rng = np.random.default_rng(int(channel["seed"]) + 104729)
    valid_before = np.concatenate([[0], np.cumsum(valid)])
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "substitute.txt"), "w") as handle:
        for number, part in enumerate(channel["substitute"]):
            start = int(part["at"])
            end = len(valid) if part.get("cycles") is None else min(start + int(part["cycles"]), len(valid))
            first = int(valid_before[start]) * ns
            last = int(valid_before[end]) * ns
            count = last - first
            if part["source"] == "tone":
                time = np.arange(first, last) / SAMPLE_RATE
                fields = [float(part[pol + "_lsb"]) * np.exp(2j * np.pi * (float(part[pol + "_hz"]) * time + rng.uniform()))
                          for pol in ("x", "y")]
                lanes = [fields[0].real, fields[0].imag, fields[1].real, fields[1].imag]
            else:
                lanes = [np.zeros(count)] * 4
            for code, value in zip(codes, lanes):
                noisy = value + rng.normal(scale=float(part.get("noise_lsb", 0.0)), size=count)
                code[first:last] = np.clip(np.round(noisy), -128, 127)
            handle.write(f"at{number} {start}\nend{number} {end}\n")
    return codes


def place_clips(channel, record, valid, out_dir):
    """Samples at the ADC limits (-128 or +127) in chosen vectors: the vector before the idle
    cycle numbered "before_idle", or the vector of "cycle". The data of idle cycles is ignored
    by the design, and limit values in it are moved one step inward so that only the placed
    samples sit at a limit."""
    ns = int(channel["ns"])
    rng = np.random.default_rng(int(channel["seed"]) + 15485863)
    idle = np.flatnonzero(valid == 0)
    if not channel.get("clip_keep_idle", False):
        data = record[idle, 1:]
        data[data == 0x7F] = 0x7E
        data[data == 0x80] = 0x81
        record[idle, 1:] = data
    with open(os.path.join(out_dir, "clips.txt"), "w") as handle:
        handle.write(f"clips {len(channel['clips'])}\n")
        for number, clip in enumerate(channel["clips"]):
            row = int(idle[int(clip["before_idle"])]) - 1 if "before_idle" in clip else int(clip["cycle"])
            count = int(clip["count"])
            positions = rng.choice(4 * ns, size=count, replace=False)
            record[row, 1 + positions] = rng.choice(np.array([0x7F, 0x80], dtype=np.uint8), size=count)
            handle.write(f"row{number} {row}\ncount{number} {count}\n")
    return record


def force_payload(channel, frame, pol, bits, bps):
    """Payload bits of one data symbol per superframe set to the value of payload_force, for
    example the last X data symbol of block 63."""
    force = channel.get("payload_force")
    if not force or force["pol"] != pol:
        return bits
    symbol = int(force["symbol"]) % frame.data_per_block
    index = (int(force["block"]) - 1) * frame.data_per_block + symbol
    rows = bits.reshape(-1, frame.data_per_superframe, bps).copy()
    rows[:, index, :] = [(int(force["bits"]) >> bit) & 1 for bit in range(bps)]
    return rows.reshape(-1)


def load_case(path):
    with open(path) as handle:
        return json.load(handle)


def build_channel(args):
    channel = dict(DEFAULTS)
    case = load_case(args.case) if args.case else {}
    channel.update({key: value for key, value in case.items() if not key.startswith("ns")})
    for key in DEFAULTS:
        value = getattr(args, key, None)
        if value is not None:
            channel[key] = value

    # Per-NS overrides, for example "ns128": {"cd_ps_nm": 10000}
    channel.update(case.get(f"ns{channel['ns']}", {}))
    for key in DEFAULTS:
        value = getattr(args, key, None)
        if value is not None and key != "ns":
            channel[key] = value
    channel["seed"] = args.seed
    return channel


def generate(channel, out_dir):
    rng = np.random.default_rng(channel["seed"])
    ns = int(channel["ns"])
    nsym = ns // 2
    mode = channel["mode"]
    cycles = int(channel["cycles"])
    frame = framing.Superframe(nsym)
    bps = framing.bits_per_symbol(mode)

    # ADC timing
    valid = np.ones(cycles, dtype=np.uint8)
    valid[np.arange(cycles) % IDLE_PERIOD == int(channel["idle_phase"]) % IDLE_PERIOD] = 0
    adc_samples = int(valid.sum()) * ns
    ratio = 1.0 + float(channel["ppm"]) * 1e-6
    phase = rng.uniform(0, 2) if channel["sampling_phase"] == "random" else float(channel["sampling_phase"])
    tx_span = adc_samples * ratio + 2 * INTERP_HALF + 4
    tx_symbols = int(np.ceil(tx_span / 2)) + 2 * GUARD_SYMBOLS

    # Framed symbols, starting part way into superframe 0
    if channel["frame_offset"] == "random":
        frame_offset = int(rng.integers(0, frame.length))
    else:
        frame_offset = int(channel["frame_offset"])
    if channel["header_gap_cycle"] is not None:
        frame_offset = header_gap_offset(channel, valid, phase, ratio, frame)
    if channel["mode_switch"]:
        bps = 4
        channel["switch_superframes"] = switch_superframes(channel, valid, phase, ratio, frame, frame_offset)
    first_symbol = frame_offset - GUARD_SYMBOLS
    superframe_first = int(np.floor(first_symbol / frame.length))
    superframe_count = int(np.ceil((first_symbol + tx_symbols) / frame.length)) - superframe_first
    payload_count = superframe_count * frame.data_per_superframe * bps
    symbols = {}
    payload = {}
    for pol in ("x", "y"):
        bits = force_payload(channel, frame, pol, prbs23(int(rng.integers(1, 1 << 23)), payload_count), bps)
        payload[pol] = bits.reshape(superframe_count, frame.data_per_superframe, bps)
        if channel["mode_switch"]:
            stream = switched_stream(channel, frame, pol, bits, superframe_first, superframe_count)
        else:
            data = framing.symbol_map(mode, bits).reshape(superframe_count, -1)
            stream = np.concatenate([frame.assemble(pol, row) for row in data]) / np.sqrt(framing.mean_energy(mode))
        start = first_symbol - superframe_first * frame.length
        symbols[pol] = stream[start:start + tx_symbols]
    timeline = events.Timeline(channel, valid, first_symbol, frame, SAMPLE_RATE)
    symbols = timeline.symbols(symbols, GUARD_SYMBOLS)

    # Pulse shaping at two samples per symbol with unit energy per symbol. A whole raised cosine
    # is sent for a receiver whose CD coefficients leave out the matched filter.
    length = 2 * tx_symbols
    freq = np.fft.fftfreq(length, d=1.0 / (2 * SYMBOL_RATE))
    shaping = raised_cosine_root(freq, SYMBOL_RATE, ROLL_OFF) * np.sqrt(2.0)
    if channel["pulse"] == "raised_cosine":
        shaping = shaping * raised_cosine_root(freq, SYMBOL_RATE, ROLL_OFF)
    tx_phase = wiener_phase(rng, length, float(channel["linewidth_hz"]), 2 * SYMBOL_RATE)
    field = []
    for pol in ("x", "y"):
        upsampled = np.zeros(length, dtype=complex)
        upsampled[::2] = symbols[pol]
        field.append(np.fft.ifft(np.fft.fft(upsampled) * shaping) * np.exp(1j * tx_phase))

    # Fiber: CD, rotation, DGD and PDL in the frequency domain
    spectra = [np.fft.fft(component) for component in field]
    dispersion = np.exp(1j * cd_phase(freq, float(channel["cd_ps_nm"])))
    if channel["rotation"] == "random":
        draw = rng if channel["pol_seed"] is None else np.random.default_rng((int(channel["pol_seed"]), POL_STREAM))
        rotation_in = haar_unitary(draw)
        rotation_out = haar_unitary(draw)
    else:
        rotation_in = rotation(float(channel["rotation_deg"]), float(channel["rotation_phase_deg"]))
        rotation_out = np.eye(2, dtype=complex)
    if channel.get("rotation_after_deg") is not None:
        rotation_out = rotation(float(channel["rotation_after_deg"]), float(channel["rotation_after_phase_deg"]))
    dgd = float(channel["dgd_ps"]) * 1e-12
    delay = [np.exp(1j * np.pi * freq * dgd), np.exp(-1j * np.pi * freq * dgd)]
    loss = [1.0, 10 ** (-float(channel["pdl_db"]) / 20)]
    mixed = [rotation_in[row, 0] * spectra[0] + rotation_in[row, 1] * spectra[1] for row in range(2)]
    mixed = [mixed[row] * delay[row] * loss[row] for row in range(2)]
    received = [np.fft.ifft(dispersion * (rotation_out[row, 0] * mixed[0] + rotation_out[row, 1] * mixed[1])) for row in range(2)]

    # ADC sampling with the clock offset
    positions = timeline.positions(2 * GUARD_SYMBOLS + phase + np.arange(adc_samples) * ratio)
    sampled = [resample(component, positions) for component in received]
    sampled = timeline.sampled(timeline.pmd(sampled, channel["pmd"], resample))

    # Local oscillator, noise and hybrid
    time = np.arange(adc_samples) / SAMPLE_RATE
    lo_phase = 2 * np.pi * float(channel["freq_offset_hz"]) * time + wiener_phase(rng, adc_samples, float(channel["linewidth_hz"]), SAMPLE_RATE)
    rotator = np.exp(1j * lo_phase)
    noise_var = 1.0 / (10 ** (float(channel["snr_db"]) / 10))
    hybrid = np.radians(float(channel["hybrid_deg"]))
    lanes = []
    for component in sampled:
        noisy = component * rotator + np.sqrt(noise_var / 2) * (rng.normal(size=adc_samples) + 1j * rng.normal(size=adc_samples))
        lanes.append(noisy.real)
        lanes.append(noisy.imag * np.cos(hybrid) + noisy.real * np.sin(hybrid))

    lanes = lane_impairments(channel, lanes)

    # Quantization at the stated loading
    rms = np.sqrt(np.mean(np.concatenate(lanes) ** 2))
    scale = float(channel["loading_rms"]) / rms
    codes = [np.clip(np.round(lane * scale), -128, 127).astype(np.int8) for lane in lanes]
    codes = timeline.codes(codes, scale * np.sqrt(noise_var / 2))
    if channel.get("substitute"):
        codes = substitute_codes(channel, codes, valid, out_dir)

    # Stimulus: per cycle one valid byte, then XI, XQ, YI, YQ with sample 0 first
    record = np.zeros((cycles, 1 + 4 * ns), dtype=np.uint8)
    record[:, 0] = valid
    valid_rows = np.flatnonzero(valid)
    for lane, code in enumerate(codes):
        record[valid_rows, 1 + lane * ns:1 + (lane + 1) * ns] = code.view(np.uint8).reshape(-1, ns)
    idle_rows = np.flatnonzero(valid == 0)
    record[idle_rows, 1:] = rng.integers(0, 256, size=(len(idle_rows), 4 * ns), dtype=np.uint8)
    os.makedirs(out_dir, exist_ok=True)
    if channel.get("clips"):
        record = place_clips(channel, record, valid, out_dir)
    record.tofile(os.path.join(out_dir, "stimulus.bin"))
    timeline.write(os.path.join(out_dir, "events.txt"))

    # Payload: per superframe, data symbol and polarization, the bits as one byte (b0 in bit 0)
    weights = (1 << np.arange(bps)).astype(np.uint8)
    packed = np.stack([(payload[pol] * weights).sum(axis=2).astype(np.uint8) for pol in ("x", "y")], axis=2)
    packed.tofile(os.path.join(out_dir, "payload.bin"))

    real, imag = cd_coefficients(ns, float(channel["cd_ps_nm"]), channel["pulse"] == "root")
    with open(os.path.join(out_dir, "cd_coef.txt"), "w") as handle:
        for re_value, im_value in zip(real, imag):
            handle.write(f"{re_value} {im_value}\n")

    channel = dict(channel)
    channel.update({
        "frame_offset": frame_offset,
        "sampling_phase": phase,
        "adc_scale": scale,
        "superframes": superframe_count,
        "first_superframe": superframe_first,
        "rotation_in": [[str(value) for value in row] for row in rotation_in],
        "rotation_out": [[str(value) for value in row] for row in rotation_out],
        "x_to_x_power": float(np.abs((rotation_out @ rotation_in)[0, 0]) ** 2),
        "clip_fraction": float(np.mean(np.abs(np.concatenate([code.astype(int) for code in codes])) >= 127)),
    })
    with open(os.path.join(out_dir, "channel.json"), "w") as handle:
        json.dump(channel, handle, indent=2)
    write_link_info(channel, valid, phase, ratio, frame, out_dir)

    # Register settings of the case, written after reset and before the enable
    with open(os.path.join(out_dir, "registers.txt"), "w") as handle:
        for name, value in channel["registers"].items():
            handle.write(f"{name} {int(value)}\n")

    # Plain key-value summary for the testbench
    with open(os.path.join(out_dir, "stimulus.txt"), "w") as handle:
        handle.write(f"ns {ns}\ncycles {cycles}\nmode {0 if mode == framing.QPSK else 1}\n")
        handle.write(f"superframes {superframe_count}\ndata_per_superframe {frame.data_per_superframe}\n")
        handle.write(f"bits_per_symbol {bps}\n")
    return channel


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", help="JSON channel description")
    parser.add_argument("--out", required=True)
    parser.add_argument("--ns", type=int)
    parser.add_argument("--cycles", type=int)
    parser.add_argument("--mode", choices=[framing.QPSK, framing.QAM16])
    parser.add_argument("--snr-db", dest="snr_db", type=float)
    parser.add_argument("--cd-ps-nm", dest="cd_ps_nm", type=float)
    parser.add_argument("--freq-offset-hz", dest="freq_offset_hz", type=float)
    parser.add_argument("--linewidth-hz", dest="linewidth_hz", type=float)
    parser.add_argument("--rotation", choices=["none", "random", "angle"])
    parser.add_argument("--rotation-deg", dest="rotation_deg", type=float)
    parser.add_argument("--rotation-phase-deg", dest="rotation_phase_deg", type=float)
    parser.add_argument("--dgd-ps", dest="dgd_ps", type=float)
    parser.add_argument("--pdl-db", dest="pdl_db", type=float)
    parser.add_argument("--hybrid-deg", dest="hybrid_deg", type=float)
    parser.add_argument("--ppm", type=float)
    parser.add_argument("--loading-rms", dest="loading_rms", type=float)
    parser.add_argument("--no-events", dest="no_events", action="store_true",
                        help="leave out the case's events, for a model run of the same channel")
    args = parser.parse_args()
    channel = build_channel(args)
    if args.no_events:
        channel["events"] = []
    channel = generate(channel, args.out)
    print(f"channel: {channel['cycles']} cycles at NS={channel['ns']}, {channel['superframes']} superframes, "
          f"scale {channel['adc_scale']:.2f}, clipped {channel['clip_fraction']:.2e}")


if __name__ == "__main__":
    main()
