#!/usr/bin/env python3
# Writes the channel descriptions of the top-level tests. Besides the channel, a case may name the
# testbench test that runs it ("bench", the case name by default) and ask for the double-precision
# model ("model").
import json
import math
import os
import random

QUIET = {"snr_db": 20.0}

OPERATING = {
    "snr_db": 12.0,
    "freq_offset_hz": 1.5e9,
    "linewidth_hz": 500e3,
    "rotation": "random",
    "cd_ps_nm": 200.0,
    "cycles": 60000,
    "ns128": {"cd_ps_nm": 10000.0, "cycles": 70000},
}

CASES = {
    "clean": dict(QUIET, cycles=40000, ns128={"cycles": 70000}),
    "clean_cd": dict(QUIET, cd_ps_nm=200.0, cycles=40000, bench="clean", ns128={"cd_ps_nm": 10000.0, "cycles": 70000}),
    "operating_pos": dict(OPERATING, ppm=200.0, bench="operating", model=True),
    "operating_neg": dict(OPERATING, ppm=-200.0, freq_offset_hz=-1.5e9, bench="operating", model=True),
    "resets": dict(QUIET, cycles=250000),
    "registers": dict(QUIET, cycles=8192),
    "backpressure_in": dict(QUIET, cycles=60000),
    "backpressure_out": dict(QUIET, cycles=60000),
    "smoke": dict(QUIET, cycles=8192, ns128={"cycles": 8192}),
    # The static channel of make link-model, which gives each run its own rotation
    "static_rotation": dict(QUIET, snr_db=22.0, rotation="angle", cycles=40000, bench="clean"),
}

# Recovery cases: the event starts at cycle 20,000, well after the clean channel reaches TRACK.
# Event lengths are in transmit symbols, so they cover the same signal at any NS (a 5,333-cycle
# loss of signal at NS = 128 is 341,312 symbols, or 85,328 cycles at NS = 8). The frequency step
# goes from -1.25 to +1.25 GHz, which crosses the disagreement bound of 2.13 GHz and stays inside
# the offsets that the operating tests acquire.
EVENT_AT = 20000
HALF_SYMBOL_DGD_PS = 14.65


def recovery(cycles, *events, bench=None, **channel):
    case = dict(QUIET, cycles=cycles, events=[dict(event, at=event.get("at", EVENT_AT)) for event in events], **channel)
    if bench:
        case["bench"] = bench
    return case


# Half-symbol DGD at 45 degrees reached in eight steps while the link tracks
DGD_STEPS = [{"type": "dgd_change", "at": EVENT_AT + 1500 * step, "dgd_ps": HALF_SYMBOL_DGD_PS / 8, "angle_deg": 45.0}
             for step in range(8)]


def slip(place, pol):
    return recovery(26000, {"type": "phase_step", "pol": pol, "place": place}, bench="slip")


CASES.update({
    "slip_data": slip("data", "x"),
    "slip_last_block": slip("last_block", "y"),
    "slip_header": slip("header", "x"),
    "frame_loss": recovery(30000, {"type": "frame_corrupt", "superframes": 6}),
    "frame_loss_header": recovery(30000, {"type": "frame_corrupt", "superframes": 6, "pilots": False}),
    "frame_loss_drop": recovery(30000, {"type": "symbol_drop"}, bench="frame_loss"),
    "disagree": recovery(34000, {"type": "freq_step", "hz": 2.5e9}, freq_offset_hz=-1.25e9),
    "drift": recovery(86000, {"type": "freq_ramp", "hz": 3e9, "symbols": 240000}),
    "source_loss": recovery(34000, {"type": "pol_transient", "symbols": 800, "edge_symbols": 64}),
    "escalation": recovery(60000, {"type": "pol_transient", "symbols": 32000, "edge_symbols": 64}),
    "timing_loss": recovery(125000, {"type": "clock_step", "ppm": -5000.0, "symbols": 262144}),
    "los_warm": recovery(120000, {"type": "los", "symbols": 341312}),
    "los_cold": recovery(135000, {"type": "los", "symbols": 341312},
                         {"type": "dgd_change", "at": 30000, "dgd_ps": HALF_SYMBOL_DGD_PS, "angle_deg": 45.0}),
    "los_dgd": recovery(150000, *DGD_STEPS, {"type": "los", "at": 34000, "symbols": 341312}),
    "timeout_rehunt": recovery(40000, {"type": "frame_corrupt", "superframes": 40, "pilots": False}),
    "timeout_los_hold": recovery(44000, {"type": "los", "symbols": 16000}),
    "timeout_coarse": recovery(40000, {"type": "freq_step", "hz": 2.5e9}, freq_offset_hz=-1.25e9),
    "timeout_timing": dict(QUIET, cycles=24000, ppm=5000.0),
    "timeout_y_restart": recovery(40000, {"type": "pol_transient", "symbols": 800, "edge_symbols": 64}),
    "timeouts": dict(QUIET, cycles=100000, freq_offset_hz=1.5e9),
})

# Framing under a moved symbol stream, on a clean 22 dB channel. The jumps of frame_early_x
# step the lanes of the headers through every offset, each followed by a new acquisition, and its
# payload gives the last X data symbol of block 63 the quadrant of the X header.
FRAMING = {"snr_db": 22.0}
EARLY_X_JUMPS = [{"type": "symbol_jump", "at": 18000 + 1500 * index, "symbols": symbols}
                 for index, symbols in enumerate([1, 2, 3, 5, 6, 7, 9, 10, 11, 13, 14, 15, 17, 18])]

CASES.update({
    "frame_jump_5": recovery(30000, {"type": "symbol_jump", "symbols": 5}, bench="frame_jump", **FRAMING),
    "frame_jump_66": recovery(30000, {"type": "symbol_jump", "symbols": 66}, bench="frame_jump", **FRAMING),
    "frame_jump_131": recovery(30000, {"type": "symbol_jump", "symbols": 131}, bench="frame_jump", **FRAMING),
    "frame_clock_step": recovery(50000, {"type": "clock_step", "ppm": -5000.0, "symbols": 8000},
                                 bench="frame_clock_step", **FRAMING),
    "frame_early_x": dict(FRAMING, cycles=41000, events=EARLY_X_JUMPS, bench="frame_early_x",
                          payload_force={"pol": "x", "block": 63, "symbol": -1, "bits": 0}),
    "frame_pilot_errors": dict(QUIET, snr_db=10.0, cycles=30000, bench="frame_pilot_errors", model=True,
                               llr_scale=128),
})

# Timing at any polarization state. The fast principal state is given by its angle and ellipticity
# in the receiver's basis and the DGD in symbols. The tracking cases acquire at 22.5 degrees and a
# quarter symbol, reach their DGD by tracking and then turn the state across 67.5 degrees. The
# warm restart's loss starts after the acquisition limit, because a cold start at 0.45T and 45
# degrees may take most of it.
def rotation_sweep(dgd_symbols):
    return recovery(82000, {"type": "pmd_sweep", "symbols": 40000, "dgd_symbols": dgd_symbols},
                    {"type": "pmd_sweep", "at": 32000, "symbols": 180000, "angle_deg": 112.5},
                    bench="pol_track", pmd={"angle_deg": 22.5, "dgd_symbols": 0.25})


CASES.update({
    "pol_cold_45": dict(QUIET, cycles=66000, bench="pol_cold", pmd={"angle_deg": 45.0, "dgd_symbols": 0.5}),
    "pol_cold_67": dict(QUIET, cycles=66000, bench="pol_cold", pmd={"angle_deg": 67.5, "dgd_symbols": 0.5}),
    "pol_cold_circular": dict(QUIET, cycles=66000, bench="pol_cold",
                              pmd={"angle_deg": 0.0, "ellipticity_deg": 45.0, "dgd_symbols": 0.5}),
    "pol_cold_45_pdl6": dict(QUIET, cycles=66000, bench="pol_cold",
                             pmd={"angle_deg": 45.0, "dgd_symbols": 0.5, "pdl_db": 6.0}),
    "pol_cold_45_pdl02": dict(QUIET, cycles=66000, bench="pol_cold",
                              pmd={"angle_deg": 45.0, "dgd_symbols": 0.5, "pdl_db": 0.2}),
    "pol_rotation_045": rotation_sweep(0.45),
    "pol_rotation_050": rotation_sweep(0.5),
    "pol_dgd_sweep": recovery(60000, {"type": "pmd_sweep", "symbols": 120000, "dgd_symbols": 0.45},
                              bench="pol_track", pmd={"angle_deg": 45.0, "dgd_symbols": 0.30}),
    "pol_los_warm": recovery(161000, {"type": "los", "at": 62000, "symbols": 341312}, bench="los_warm",
                             pmd={"angle_deg": 45.0, "dgd_symbols": 0.45}),
})

# Inputs without a symbol clock. The tone cases carry one CW carrier split between the
# polarizations (40 and 30 LSB) from the start, with the ADC's rounding as the only noise or with
# Gaussian noise of 1 LSB added. The noise case loses the signal at cycle 20,000 for 8,000 cycles,
# and for 6,000 of them the lanes carry Gaussian noise at the signal's level, which ends the loss of
# signal while no signal is present. The lanes then fall quiet again before the signal returns.
# The tone-after-loss cases do the same with a CW carrier for 14,000 cycles, less than the TIMING
# timeout, and the signal returns at cycle 36,000. Their carrier has the signal's 40 LSB RMS per
# lane, because GSOP takes its gains from it and keeps them for up to two windows after the
# signal returns.
CARRIER_LSB = 40.0 * math.sqrt(2.0)
def tone(ghz, noise_lsb=0.0):
    return dict(QUIET, cycles=45000, bench="tr_no_clock",
                substitute=[{"source": "tone", "at": 0, "x_hz": ghz * 1e9, "y_hz": ghz * 1e9, "x_lsb": 40.0,
                             "y_lsb": 30.0, "noise_lsb": noise_lsb}])


CASES.update({
    "tr_tone_200": tone(0.2),
    "tr_tone_700": tone(0.7),
    "tr_tone_450": tone(0.45),
    "tr_tone_1200": tone(1.2),
    "tr_tone_700_noise": tone(0.7, 1.0),
    "tr_noise_los": recovery(45000, {"type": "los", "symbols": 32000}, bench="tr_noise_los",
                             substitute=[{"source": "noise", "at": EVENT_AT + 1000, "cycles": 6000, "noise_lsb": 40.0}]),
    "tr_tone_los": recovery(55000, {"type": "los", "symbols": 64000}, bench="tr_noise_los",
                            substitute=[dict(tone(0.2)["substitute"][0], at=EVENT_AT + 1000, cycles=14000,
                                             x_lsb=CARRIER_LSB, y_lsb=CARRIER_LSB)]),
    "tr_tone_los_noise": recovery(55000, {"type": "los", "symbols": 64000}, bench="tr_noise_los",
                                  substitute=[dict(tone(0.7, 1.0)["substitute"][0], at=EVENT_AT + 1000, cycles=14000,
                                                   x_lsb=CARRIER_LSB, y_lsb=CARRIER_LSB)]),
})

# Warm restart at 0.45T of DGD with the principal states at 45 degrees to the transmitted
# polarizations and a static rotation after the DGD. The loss of signal lasts 5,333 cycles at
# every NS (21,332 symbols at NS = 8, 341,312 at NS = 128) and starts after the acquisition limit.
# The fiber's axes carry the DGD here, so a rotation of 45 degrees plus the angle places the
# principal states at 45 degrees in the receiver's basis before the angle is applied (the "pmd"
# case).
HALF_DGD_ROTATIONS = {"m037": -0.37, "0": 0.0, "p037": 0.37, "pmd_m037": math.radians(45.0) - 0.37}
for label, radians in HALF_DGD_ROTATIONS.items():
    CASES[f"los_warm_dgd_{label}"] = recovery(
        104000, {"type": "los", "at": 62000, "symbols": 21332}, bench="los_warm_dgd", rotation="angle",
        rotation_deg=45.0, dgd_ps=0.9 * HALF_SYMBOL_DGD_PS, rotation_after_deg=math.degrees(radians),
        ns128={"events": [{"type": "los", "at": 62000, "symbols": 341312}]})

# The same family with whole raised cosines sent to unit CD coefficients, a low ADC loading, the
# tg_ingress settings recommended at NS = 8 and lanes at 0 for 3,551 cycles. The loss starts at
# cycle 16,000 because the cold start reaches TRACK as late as cycle 10,020 on this channel
CASES["los_warm_dgd_m018"] = recovery(
    38500, {"type": "los", "at": 16000, "symbols": 14204, "noise": False}, bench="los_warm_dgd", rotation="angle",
    rotation_deg=45.0, rotation_phase_deg=round(math.degrees(-0.0167), 3), dgd_ps=0.9 * HALF_SYMBOL_DGD_PS,
    rotation_after_deg=round(math.degrees(-0.1815), 3), rotation_after_phase_deg=round(math.degrees(2.6406), 3),
    pulse="raised_cosine", loading_rms=24.0, sampling_phase=0.6988,
    registers={"ING_CFG": 0x1A, "ING_DESKEW": 0, "ING_LOS": 0x000F0240}, model=True, model_events=False)

# ADC samples at the limits in chosen vectors, at a loading that clips nothing else: before the
# idle cycles numbered 0, 1, 3 and 6 and in vectors that a valid vector follows
CASES["clip_count"] = dict(QUIET, cycles=8192, loading_rms=20.0, bench="clip_count",
                           clips=[{"before_idle": 0, "count": 3}, {"before_idle": 1, "count": 5},
                                  {"cycle": 2600, "count": 6}, {"before_idle": 3, "count": 7},
                                  {"cycle": 4500, "count": 4}, {"before_idle": 6, "count": 4}])
# The same with limit values left in the ignored data of the idle cycles
CASES["clip_count_idle"] = dict(CASES["clip_count"], clip_keep_idle=True)

# Link tests at NS = 8: formats, frequency range and impairments
RS_HZ = 64 * 533.333333e6
QAM16_OPERATING = dict(OPERATING, mode="16qam", snr_db=17.0, model=True, ns128={"cd_ps_nm": 10000.0, "cycles": 70000})
SWEEP = {"qpsk": dict(OPERATING, ppm=0.0, model=True), "qam16": dict(QAM16_OPERATING, ppm=0.0)}
IMPAIRED = dict(QUIET, snr_db=14.0, freq_offset_hz=0.5e9, cycles=50000, bench="link_operating", model=True)
CLEAN = dict(QUIET, cycles=40000, bench="link_clean", model=True)
# Fine loop alone at its edge, with unit CD coefficients loaded by the testbench (no CD, no
# matched filter)
PLAIN_EDGE = dict(QUIET, linewidth_hz=500e3, rotation="random", cycles=60000, bench="link_edge_plain",
                  foe_kappa=0, ns128={"cycles": 70000})

CASES.update({
    "qam16_clean": dict(CLEAN, mode="16qam", snr_db=28.0),
    "qam16_operating_pos": dict(QAM16_OPERATING, ppm=200.0, bench="link_operating"),
    "qam16_operating_neg": dict(QAM16_OPERATING, ppm=-200.0, freq_offset_hz=-1.5e9, bench="link_operating"),
    "qpsk_monitors": dict(OPERATING, ppm=-200.0, freq_offset_hz=-1.5e9, bench="link_operating", model=True),
    "mode_change": dict(QUIET, snr_db=24.0, cycles=65000, mode_switch=[25000, 45000], bench="link_mode_change"),
    "edge_qpsk_pos_held": dict(SWEEP["qpsk"], freq_offset_hz=0.98 * RS_HZ / 8, bench="link_edge_held", foe_kappa=0),
    "edge_qpsk_neg_held": dict(SWEEP["qpsk"], freq_offset_hz=-0.98 * RS_HZ / 8, bench="link_edge_held", foe_kappa=0),
    "edge_qpsk_pos_run": dict(SWEEP["qpsk"], freq_offset_hz=0.98 * RS_HZ / 8, bench="link_operating"),
    "edge_qpsk_neg_run": dict(SWEEP["qpsk"], freq_offset_hz=-0.98 * RS_HZ / 8, bench="link_operating"),
    "edge_qpsk_pos_plain": dict(PLAIN_EDGE, freq_offset_hz=0.98 * RS_HZ / 8),
    "edge_qpsk_neg_plain": dict(PLAIN_EDGE, freq_offset_hz=-0.98 * RS_HZ / 8),
    "edge_qam16_pos_run": dict(SWEEP["qam16"], freq_offset_hz=0.98 * RS_HZ / 8, bench="link_operating"),
    "edge_qam16_neg_run": dict(SWEEP["qam16"], freq_offset_hz=-0.98 * RS_HZ / 8, bench="link_operating"),
    "imp_rotation": dict(IMPAIRED, rotation="angle", rotation_deg=30.0),
    "imp_dgd": dict(IMPAIRED, rotation="angle", rotation_deg=22.5, dgd_ps=10.0),
    "imp_pdl": dict(IMPAIRED, rotation="angle", rotation_deg=22.5, pdl_db=3.0),
    "imp_combined": dict(IMPAIRED, rotation="random", dgd_ps=10.0, pdl_db=3.0),
    "imp_hybrid": dict(IMPAIRED, hybrid_deg=10.0),
    "imp_deskew": dict(CLEAN, lane_skew=[0, 3, 7, 12]),
    "swap_conj": dict(CLEAN, swap_xy=True, invert_q=True),
    "qam16_swap_conj": dict(CLEAN, mode="16qam", snr_db=28.0, swap_xy=True, invert_q=True),
    "header_bubble": dict(CLEAN, ppm=100.0, cycles=50000, header_gap_cycle=30000, bench="link_header_bubble"),
    "cd_bank_swap": dict(CLEAN, cd_ps_nm=200.0, cd_alt_ps_nm=150.0, cycles=50000, bench="link_bank_swap"),
    "cd_parity": dict(QUIET, cycles=40000, bench="link_cd_parity"),
    "step_adapt": dict(OPERATING, ppm=-200.0, freq_offset_hz=-1.5e9, bench="link_step_adapt", model=True),
})
# Cold starts in fixed polarization states, linear at an angle or with Y turned in phase
# (45 degrees and 90 degrees is circular)
STATES = {"22": (22.5, 0.0), "40": (40.0, 0.0), "45": (45.0, 0.0), "67": (67.5, 0.0), "circular": (45.0, 90.0),
          "elliptic": (30.0, 60.0)}
for label, (angle, phase) in STATES.items():
    CASES[f"qam16_state_{label}"] = dict(SWEEP["qam16"], rotation="angle", rotation_deg=angle, rotation_phase_deg=phase,
                                         bench="link_operating")
CASES["qpsk_state_45"] = dict(SWEEP["qpsk"], rotation="angle", rotation_deg=45.0, bench="link_operating")
# Two static rotations that differ in nothing else (seed, sampling phase, noise and payload), with
# |M11|^2 of 0.999 and 0.952. A lossless rotation must leave the Q-factor unchanged.
for label, radians in (("003", 0.03), ("022", 0.22)):
    CASES[f"qam16_rot_{label}"] = dict(SWEEP["qam16"], freq_offset_hz=2.22e9, rotation="angle",
                                       rotation_deg=math.degrees(radians), rotation_phase_deg=0.0,
                                       bench="link_operating")
for name, sweep in SWEEP.items():
    for mhz in (-5000, -2500, 0, 2500, 5000):
        label = f"{'m' if mhz < 0 else 'p'}{abs(mhz)}" if mhz else "0"
        CASES[f"freq_{name}_{label}"] = dict(sweep, freq_offset_hz=mhz * 1e6, bench="link_operating", model=True)
# DP-16QAM at the operating point, each case in a polarization state of its own that the generator
# draws from the case's pol_seed. The seeds were picked for a spread of the power of sent X left in
# received X (|M11|^2, given below and written to channel.json), three of them near an even split.
DRAWN_QAM16 = [
    # offset in MHz, clock offset in ppm, pol_seed, |M11|^2
    (-4600, 0.0, 3, 0.005),
    (-3300, 80.0, 17, 0.425),
    (-1900, 0.0, 9, 0.677),
    (-600, 0.0, 2, 0.493),
    (800, -80.0, 5, 0.280),
    (2200, 0.0, 15, 0.544),
    (3600, 60.0, 4, 0.851),
    (4800, 0.0, 1, 1.000),
]
# The same at 26 dB and in DP-QPSK at 12 dB, each in two states near the even split
DRAWN_QAM16_26DB = [(-1200, 0.0, 41, 0.484), (3100, 0.0, 60, 0.527)]
DRAWN_QPSK = [(-3800, -60.0, 58, 0.472), (2600, 0.0, 83, 0.485)]
for prefix, sweep, draws in (("qam16_drawn", SWEEP["qam16"], DRAWN_QAM16),
                             ("qam16_drawn_26db", dict(SWEEP["qam16"], snr_db=26.0), DRAWN_QAM16_26DB),
                             ("qpsk_drawn", SWEEP["qpsk"], DRAWN_QPSK)):
    for mhz, ppm, pol_seed, _ in draws:
        label = f"{'m' if mhz < 0 else 'p'}{abs(mhz):04d}"
        CASES[f"{prefix}_{label}"] = dict(sweep, freq_offset_hz=mhz * 1e6, ppm=ppm, pol_seed=pol_seed,
                                          bench="link_operating")

# Probes of the operating range, each in a state drawn from its own pol_seed (consecutive seeds
# from 104, |M11|^2 given below). DP-16QAM at 17 dB out to +-5 GHz with a clock offset, DP-16QAM
# with DGD and PDL between the two random rotations, and DP-QPSK at 12 dB at +-4.5 GHz.
PROBE_QAM16 = [
    # offset in MHz, clock offset in ppm, pol_seed, |M11|^2
    (-5000, 200.0, 104, 0.599),
    (-4000, -150.0, 105, 0.124),
    (-1500, 50.0, 106, 0.249),
    (1500, -50.0, 107, 0.781),
    (4000, 120.0, 108, 0.637),
    (5000, -200.0, 109, 0.188),
]
PROBE_PMD = [
    # DGD in symbols, PDL in dB, offset in MHz, clock offset in ppm, pol_seed, |M11|^2
    (0.1, 1.0, 1000, 100.0, 110, 0.652),
    (0.2, 2.0, -2000, -100.0, 111, 0.534),
    (0.3, 1.0, 3000, 0.0, 112, 0.051),
    (0.3, 2.0, -500, 50.0, 113, 0.623),
]
PROBE_QPSK = [(-4500, 150.0, 116, 0.353), (4500, -150.0, 117, 0.333)]
SYMBOL_PS = 1e12 / RS_HZ
for mhz, ppm, pol_seed, _ in PROBE_QAM16:
    label = f"{'m' if mhz < 0 else 'p'}{abs(mhz):04d}"
    CASES[f"qam16_probe_{label}"] = dict(SWEEP["qam16"], freq_offset_hz=mhz * 1e6, ppm=ppm, pol_seed=pol_seed,
                                         bench="link_operating")
for dgd, pdl, mhz, ppm, pol_seed, _ in PROBE_PMD:
    label = f"dgd{round(100 * dgd)}_pdl{pdl:g}"
    CASES[f"qam16_probe_{label}"] = dict(SWEEP["qam16"], freq_offset_hz=mhz * 1e6, ppm=ppm, pol_seed=pol_seed,
                                         dgd_ps=dgd * SYMBOL_PS, pdl_db=pdl, bench="link_operating")
for mhz, ppm, pol_seed, _ in PROBE_QPSK:
    label = f"{'m' if mhz < 0 else 'p'}{abs(mhz):04d}"
    CASES[f"qpsk_probe_{label}"] = dict(SWEEP["qpsk"], freq_offset_hz=mhz * 1e6, ppm=ppm, pol_seed=pol_seed,
                                        bench="link_operating")

# Q inverted on a channel with CD: only the conjugated cold attempt sees the CD with the sign
# that the coefficients remove
CASES["conj_cd"] = dict(CLEAN, cd_ps_nm=200.0, invert_q=True, cycles=60000, ns128={"cd_ps_nm": 10000.0, "cycles": 70000})

# Cold starts of DP-QPSK at 12 dB beyond the acceptance seeds, each run with SEED equal to the
# number in its name, which also draws its polarization state. Offset and clock are drawn across
# the supported range, as the acceptance draw does, from a stream of their own.
ACQUIRE_SEEDS = range(17, 41)
acquire_draw = random.Random(41)
for seed in ACQUIRE_SEEDS:
    mhz = round(acquire_draw.uniform(-5000.0, 5000.0))
    ppm = round(acquire_draw.uniform(-200.0, 200.0), 1)
    CASES[f"acquire_drawn_{seed}"] = dict(OPERATING, freq_offset_hz=mhz * 1e6, ppm=ppm, model=True,
                                          bench="link_operating")

# Acceptance cases. Per-run choices (offsets, clock, the sweep point) come from accept_runs.tsv,
# which dv/accept/draw.py writes. At NS = 8 every bound and event keeps its length in symbols, so
# the NS = 8 stimulus of the acquisition and sweep runs covers only the lock times seen so far and
# not the scaled 960,000-cycle bound. At NS = 128 the acquisition stimulus leaves room for the
# 60,000-cycle bound after the coefficient load, about 3,100 cycles.
ACCURACY = {
    "linewidth_hz": 500e3,
    "rotation": "random",
    "cd_ps_nm": 200.0,
    "cycles": 60000,
    "model": True,
    "bench": "accept_quality",
    "ns128": {"cd_ps_nm": 10000.0, "cycles": 70000},
}

# Quarter turns every 512 cycles from cycle 20,000, alternating polarization and direction
PHASE_STEPS = [{"type": "phase_step", "at": EVENT_AT + 512 * step, "place": "data", "pol": "xy"[step % 2],
                "quarters": 3 if step % 4 >= 2 else 1, "block": block}
               for step, block in enumerate(random.Random(128).choices(range(63), k=20))]

CASES.update({
    "accept_q_qam16": dict(ACCURACY, mode="16qam", snr_db=17.0),
    "accept_q_qpsk": dict(ACCURACY, mode="qpsk", snr_db=12.0),
    "accept_acquire": dict(ACCURACY, snr_db=12.0, bench="accept_acquire", cycles=100000,
                           ns128={"cd_ps_nm": 10000.0, "cycles": 66000}),
    "accept_sweep": dict(QUIET, freq_offset_hz=1e9, linewidth_hz=1e6, rotation="angle", bench="accept_sweep",
                         cycles=100000, model=True, ns128={"cycles": 64000}),
    # Sweep case 35 (41 degrees, 2 dB of PDL, 50 ps of DGD, seed 135), whose timing loop steps by
    # half a symbol 320 cycles into EQUALIZE, with a run of half-symbol tests that a block of the
    # magnitude M broke: make bittrue-top NS=8 SEED=135 TEST=half_step_equalize
    "half_step_equalize": dict(QUIET, freq_offset_hz=1e9, linewidth_hz=1e6, rotation="angle", rotation_deg=41.0,
                               pdl_db=2.0, dgd_ps=50.0, bench="accept_sweep", cycles=100000, model=True),
    "accept_slips": dict(QUIET, cycles=32000, events=PHASE_STEPS, bench="accept_slips", model=True),
    "accept_los": dict(QUIET, cycles=268000, events=[{"type": "los", "at": EVENT_AT, "symbols": 341312}],
                       bench="accept_los", model=True, ns128={"cycles": 38000}),
})

# The link and acceptance tests program DEMAP_CFG.LLR_SCALE to 128, and the model erases the same LLRs
for case in CASES.values():
    if case.get("bench", "").startswith(("link_", "accept_")):
        case["llr_scale"] = 128

if __name__ == "__main__":
    folder = os.path.dirname(os.path.abspath(__file__))
    for name, case in CASES.items():
        with open(os.path.join(folder, name + ".json"), "w") as handle:
            json.dump(case, handle, indent=2, sort_keys=True)
            handle.write("\n")
