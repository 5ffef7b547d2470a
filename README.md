# Tongatapu-DSP

Tongatapu-DSP is the receive DSP of a dual-polarization coherent optical line card. It takes four
8-bit ADC lanes (XI, XQ, YI, YQ) of 128 samples per cycle at 533.33 MHz, recovers DP-QPSK or
DP-16QAM at 34.13 GBd and hands 4-bit LLRs to an external FEC over AXI4-Stream. Software controls
it over APB4. The RTL is Verilog-2005.

```
 ADC 4 x 128 x 8 bit                                                                      FEC, AXI4-Stream
    |                                                                                         ^
 tg_ingress -> pre-rotator -> tg_cdc -> tg_tr -> tg_mimo -> tg_foe -> tg_cpr -> tg_frm -> tg_demap
 deskew, DC,   coarse FO     overlap-  clock det 2x2 CMA,   coarse     fourth     header,   LLRs, FIFO,
 GSOP, LOS     (word from    save CD   Farrow,   15 T/2     estimate,  power,     pilots,   monitors
               tg_foe)                 re-packer taps       fine FO    BPS,       slips
                                                    |                  unwrap
                                                tg_srcmon (cross-correlation, MUCMA, Y restart)
 tg_seq: acquisition order, fallbacks, timeouts       tg_csr: APB4 registers, counters, events, irq
```

## Features

The status of each feature is kept in the known-issues list below.

- Four ADC lanes with per-lane deskew, DC removal, GSOP per polarization, clip counting and loss
  of signal.
- Overlap-save CD equalizer with a 1,024-point FFT per polarization, double-banked coefficients
  with parity and an atomic bank swap.
- Timing recovery driven by the determinant of the 2x2 clock-tone matrix (the sum and three
  Stokes projections), so that no polarization state or DGD cancels it, with a cubic Farrow
  interpolator on an eight-sample tap window per slot and an elastic re-packer that appends
  through a log-depth rotator.
- 2x2 MIMO equalizer of 15 T/2 taps with CMA and RDE, per-tap steps, tap centering, a source
  monitor with MUCMA and Y restart.
- Coarse frequency correction ahead of the CD equalizer by a sample-rate rotator whose word
  follows the spectral power-ratio estimate and then the fine loop.
- Frequency estimation (spectral power ratio and fourth-power differential) and carrier phase
  estimation (fourth power for QPSK, blind phase search with 32 test phases for 16QAM) with
  window sums shared across lanes and a parallel unwrap.
- Header hunt per polarization on the best-matching alignment, X/Y swap and conjugation, pilot quadrant and slip correction.
- Max-log LLRs, SNR, EVM and Q-factor monitors, AXI4-Stream output with a suspect flag, and a
  flush of the blocks in flight when a commit changes the format.
- Acquisition sequencer with per-state timeouts and escalating fallbacks, and an APB4 register
  block with sticky flags, counters and an event log.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on tg_top at NS = 8; at NS = 128 Verilator on each unit and on tg_top against port-only copies of the units, and slang on the whole of tg_top, side by side |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets and reads past the end of a vector |
| `make test` | the regression: unit testbenches, model checks, top-level tests and the acceptance subset at NS = 8 (this is the test command CI runs) |
| `make formal` | the three proofs (bank swap, sequencer progress, re-packer conservation) |
| `make mutants` | the 30 deliberate test bugs, each on a copy of the tree |
| `make coverage` | merges the line, branch and cover-point counts that `make test` left and fails below 90% or on a cover point never hit |
| `make unit-<unit> NS=8`, `make mcheck-<unit> NS=8` | one unit testbench, one unit against its bit-true model |
| `make top-test NS=8 TEST=<case> SEED=1` | one top-level test on its channel case `dv/tests/cases/<case>.json` |
| `make bittrue-top NS=8 TEST=<case> SEED=1` | one top-level test compared beat for beat with the whole-block bit-true model |
| `ARGS=+trace=<N>` | with `top-test`, a trace of the acquisition loops every N cycles in the run folder |
| `make accept`, `make accept-<target>` | the acceptance targets at NS = 128 (`q`, `acquire`, `sweep`, `slips`, `los`), one resumable run per seed or case, each with the channel generator, the double-precision model, the testbench and the bit-true comparison (outside CI) |
| `make accept-ci` | the fixed CI subset of the acceptance runs at NS = 8: acquisition seeds 1 and 2, sweep cases 1 to 4, one run of 20 phase steps and the loss of signal, with bounds kept in symbols (not product figures) |
| `make synth` | full-size synthesis at NS = 128, one resumable stage per unit, with a table of cells, area, slack, wall time and peak memory (outside CI) |
| `make full-top`, `make full-rate` | the testbench at NS = 128 on the clean 10,000 ps/nm channel, and its simulation rate (outside CI) |
| `make unit-cdc NS=128` | the tg_cdc testbench at full size (outside CI) |
| `make link-model` | twelve cold starts of the whole-block bit-true model alone at NS = 128 on static clean channels with rotations up to 0.5 rad, each to TRACK within 60,000 cycles and held to the end (outside CI) |
| `make synth-unit DESIGN=<unit> NS=8`, `make pnr DESIGN=<unit> NS=8` | unit synthesis and layout at NS = 8; `make pnr` fails on an open net, a router violation, a negative slack at either corner or a figure it cannot read |
| `make between-units` | tg_top synthesized flat at NS = 8 and the worst path into each unit from the others, failing on a negative slack (outside CI) |
| `make gate-test` | tg_top synthesized flat at NS = 8, its netlist taken from X through reset (control outputs known) and run on the `clean` test from random register values, every beat compared with the bit-true model (outside CI) |

CI runs `.ci/run`, which installs the Python packages in `dv/requirements.txt` and runs
`make lint`, `make elab`, `make test` (which builds every model with coverage counters),
`make coverage`, `make formal` and `make mutants`. Builds go through a compiler cache in the
build folder, and the regression builds the bit-true model once beside the testbench. `.ci/run`
prints the wall and CPU time of each stage, and the regression those of each row, sorted by CPU
time. On a clean clone of the present tree with an empty HOME, `.ci/run` passed in 27 minutes on
8 cores (7,947 s of CPU) and in 60 minutes pinned to two cores (`taskset -c 6,7`, 3,573 s wall
including the package installs, 50 minutes of it in the regression), inside the 90-minute
budget. The
commands of the team's synthesis, simulation, layout and equivalence tools are kept in
[tools/](tools/README.rst).

The register map and the software view are in `doc/interface.rst` and `sw/tg_regs.h`.

## Measured results

Each row names the NS it was measured at. The top-level tests at NS = 8 ran with seed 1, and
none of them stands for the product size. The system targets of the requirements are specified
at NS = 128, where the accuracy runs at +-2.5 GHz, two in DP-16QAM and two in DP-QPSK, are the
only acceptance runs of the 77 made on the present RTL. Three pass, and `q_qam16_p2500` meets the
figure but flags more blocks than the judge allows (see the known issues).

| result | figure | measured by |
|---|---|---|
| clean DP-QPSK channel at NS = 128 (20 dB, 10,000 ps/nm, 70,000 cycles) | first beat (frame lock) at cycle 11,428; 14,510,664 payload bits with no error; 914 superframes; no suspect beat after lock, every unflagged beat placed against the sent payload, on the RTL of commit b9f836d (on ba3b524: first beat at cycle 11,557, no error) | `make full-top` |
| static clean DP-QPSK channels at NS = 128 in the whole-block bit-true model alone (22 dB, unit CD coefficients, rotations up to 0.5 rad, 12 seeds of 40,000 cycles) | 12 of 12 cold starts reach TRACK 8,867 to 10,214 cycles after ENABLE and hold it with `mimo_lock` high, mean tg_mimo metric 292 to 402 in TRACK, on the RTL with tg_mimo's CMA acquisition (not run on the present RTL) | `make link-model` |
| testbench build at NS = 128 (flat, six compilers) | 21 min wall, peak 6.93 GB, on 6 of 8 cores at a load of about 8 on the RTL of commit b9f836d, after two attempts that the kernel stopped when the machine ran out of memory during the translation; 53 min at a load of 20 to 40 on the RTL of commit ba3b524 | `make top-build NS=128` |
| simulation rate at NS = 128 | 137 cycles/s in the clean run above and 135 to 169 cycles/s in the accuracy and rotation runs on the RTL of commit b9f836d at a load of about 8 on 8 cores; 42 to 141 cycles/s on ba3b524 at loads of 13 to 56 | `make full-top` (its `rate:` line) |
| tg_cdc at NS = 128 | 17 of 17 checks, numpy.fft within 3.2 LSB, unit coefficients within 1 LSB, bank swap under traffic (on the RTL before the last tg_cdc timing change, which keeps every value) | `make unit-cdc NS=128` |
| half-symbol DGD at NS = 128 (DP-QPSK 20 dB, 0.45T or 0.5T at 45 degrees) | on the RTL of commit b9f836d the warm restart after 5,333 cycles without signal at -0.37 rad reaches TRACK 2,528 cycles after the signal returns, with no timing loss after LOS_HOLD and no cold start, 20.7 M bits without error, and the cold start at 0.5T without PDL reaches TRACK at cycle 11,623 in the first attempt with no error; on the RTL of commit ba3b524 these two, the warm restart at +0.37 rad (TRACK 2,528 cycles after the return) and the cold start with 0.2 dB of PDL (TRACK at cycle 12,071) pass, every bit right | `make top-test NS=128 SEED=1 TEST=los_warm_dgd_m037`, `_p037`, `pol_cold_45`, `pol_cold_45_pdl02` |
| static rotation in DP-16QAM at NS = 128 (17 dB, +2.22 GHz, 500 kHz per laser, 10,000 ps/nm, 0.03 and 0.22 rad, 70,000 cycles), RTL of commit b9f836d | both pass: first beat at cycles 12,197 and 12,261, BER 2.11e-3 (Q 9.13 dB) in both against 2.03e-3 and 2.04e-3 (Q 9.17 and 9.16 dB) from the double-precision model, `MON_SNR` 16.78 dB and `MON_Q` 9.55 dB in both against the model's 16.81 and 9.58 dB, 13 and 17 slips in 884 superframes, 2.7% and 3.0% of the beats flagged, no unflagged block a quadrant off (on ba3b524 both passed with the same Q-factor) | `make top-test NS=128 SEED=1 TEST=qam16_rot_003`, `qam16_rot_022` |
| acceptance targets at NS = 128 | 4 of 77 runs made on the RTL of commit b9f836d, 3 pass. The DP-16QAM runs at 17 dB and -2.5 and +2.5 GHz reach TRACK 9,995 and 10,117 cycles after ENABLE in the first cold attempt, with Q 9.13 dB from the unflagged BER (2.12e-3 and 2.11e-3) against 9.15 dB from the double-precision model (-0.02 and -0.03 dB, target within 0.5 dB); 49,809 and 49,748 of 51,156 blocks are unflagged, where 49,736 and 49,762 are needed, so `q_qam16_p2500` fails on its count (it passed on the RTL of commit ba3b524). The DP-QPSK runs at 12 dB reach TRACK 9,867 and 10,507 cycles after ENABLE, with Q 11.25 and 11.28 dB against 11.29 dB (-0.04 and -0.01 dB), and 51,059 and 51,088 blocks unflagged (51,050 and 51,068 needed). No unflagged block is a quadrant off, and every symbol is as the bit-true model gives it. The other 73 runs have not been made, so no target has a verdict over its runs. The budget of the whole set is about 16 to 20 core-hours (see the verification document) | `make NS=128 build/accept/ns128/<run>.result`, `make accept` |
| top-level tests, NS = 8 | 139 of 144 pass; the 5 that fail are listed with their causes: the cold start at 6 dB PDL, the two held-edge runs and two DP-16QAM timing-lock cases behind DGD or DGD and PDL, where the double-precision model's equalizer does not lock either. Every test places each unflagged beat of its run against the sent payload. No test that passed on the last landed tree fails | `python3 dv/regress.py` (see the verification document) |
| framing after a moved symbol stream, NS = 8 (22 dB) | no unflagged beat of no sent block after jumps of 5, 66 and 131 symbols, TRACK again 283 to 315 cycles after the jump; with the last X data symbol of block 63 equal to the header's quadrant, X at its own header in 15 of 15 acquisitions on two seeds; `CNT_PILOT_ERR` 129 of 55,692 pilot bits at 10 dB against 103 to 283 from the model | `make top-test NS=8 SEED=1 TEST=frame_jump_<k>`, `frame_early_x`, `frame_pilot_errors` |
| format change on a running link, NS = 8 (24 dB, QPSK to 16QAM and back) | output dropped for 2,047 cycles after each commit, first full superframe in the new format 2,304 cycles after the commit, 0 unflagged beats of no sent block with no beat excused, 0 errors in 786,240 bits | `make top-test NS=8 SEED=1 TEST=mode_change ARGS=+strict_commit RUN_TAG=_strict` |
| timing lock across polarization states, NS = 8 (cold starts on static channels, principal states linear at 0 to 90 degrees, circular, elliptic and drawn, DGD 0 to 0.5T, PDL up to 3 dB, DP-QPSK at 12, 16 and 20 dB, DP-16QAM at 17 dB) | 18 cases: timing lock 284 to 432 cycles into every TIMING visit and never lost after it outside a cold start; 16 reach TRACK and pass with every unflagged beat placed against the sent payload; the two DP-16QAM cases that fail (0.5T, and 0.25T with 3 dB PDL) reach no frame lock because the equalizer does not lock in time, where the double-precision model's equalizer does not lock either (see the known issues); 11 to 26 s of CPU per row | `python3 dv/regress.py --only top_tr_pol_` |
| inputs without a clock tone and warm restart at half-symbol DGD, NS = 8 | no timing lock on a CW carrier at 0.2 to 1.2 GHz; after 5,333 cycles without signal at 0.45T of DGD at 45 degrees, TRACK 2,584 to 2,592 cycles after the signal returns at four rotations, with no timing loss and no cold start | `make top-test NS=8 SEED=1 TEST=tr_tone_<f>`, `los_warm_dgd_<r>` |
| DP-16QAM at 17 dB, NS = 8 | frame lock and BER within the margin of the double-precision model at -5, -2.5, 0, +2.5 and +5 GHz and at +-0.98 Rs/8; cold starts in the fixed states at 22.5, 45 and 67.5 degrees, circular and elliptic, at +-200 ppm and in a random state at 40 dB reach frame lock (first beat 13,331 to 33,575 cycles) within the model's margin; the eight drawn states (0.5% to 100% of X in X) pass, and so do seven probes across -5 to +5 GHz with clock offsets of 50 to 200 ppm, drawn states and 0.1T to 0.3T of DGD with 1 dB of PDL (`qam16_probe_<case>`); no unflagged block a quadrant off or of no sent block in any run. On the tree before tg_frm's five-pilot rule, which flags one block more per slip, 2.6% to 6.7% of the beats were flagged | `make top-test NS=8 SEED=1 TEST=freq_qam16_<offset>`, `qam16_state_<state>`, `qam16_drawn_<offset>`, `qam16_probe_<case>` |
| regression coverage at NS = 8 | 99.3% of line points (2,507 of 2,524) and 97.9% of branch points (1,206 of 1,232) of the RTL, every unit above 90%, 22 of 22 cover points | `make test` then `make coverage` |
| flat netlist of tg_top at NS = 8 (2,100,817 cells, kit cell models without timing, four states), RTL of commit d5d5216 | from X every control output known through 266 cycles of reset; on the clean test with seeds 1, 2 and 3 from random register values the test passes, first beat at cycles 11,922, 11,899 and 12,023, every beat (27,612, 27,635 and 27,513) as the bit-true model gives it and no unknown output after reset, 85 to 94 s and 3.3 GB for the 40,000 cycles | `make gate-reset`, `make gate-clean SEED=<seed>` (the two parts of `make gate-test`) |
| clean DP-QPSK channel (20 dB, no CD), NS = 8 | first beat at cycle 11,922, 331,128 payload bits with no error, no suspect beat after lock, 8,225 cycles/s | `make top-test NS=8 TEST=clean SEED=1` |
| operating channel at -200 ppm, NS = 8 (12 dB, -1.5 GHz, 500 kHz per laser, random polarization, 200 ps/nm) | first beat at cycle 14,038, 290 counted errors in 541,284 bits (5.4e-4, 282 of them zero LLRs) against 5.4e-4 for the double-precision model counted the same way, and no fallback after the first beat | `make top-test NS=8 TEST=operating_neg SEED=1` |
| backpressure inside and outside the tready contract, NS = 8 | no drop inside, drops counted and cut superframes closed with tlast and tuser outside | `make top-test NS=8 TEST=backpressure_in` and `backpressure_out` |
| whole-block bit-true model against the design, NS = 8 | the same beats (LLRs, tlast, tuser) in 42 top-level tests on the RTL before the latest unit changes; 3 differ in 2 to 12 symbols, where the specification leaves reset contents open (tg_cpr's unwrap start, since fixed, and tg_ingress's deskew history). The regression compares `clean` and `escalation` on every change | `make bittrue-top NS=8 SEED=1 TEST=<test>` |
| acceptance subset (NS = 8, event lengths scaled, not product figures) | every run passes, with the bit-true model giving the same beats as the design in each: 2 of 2 acquisition seeds in TRACK (13,809 and 15,521 cycles); 0 source losses in 4 sweep cases, all 4 kept apart; 20 of 20 phase steps corrected within 128 symbols; warm restart to TRACK 2,598 cycles after the signal returns | `make accept-ci` |
| Q-factor set at NS = 8 (LLR scale 128, not product figures) | against the double-precision model that runs the design's algorithms and settings: DP-QPSK -0.11 to +0.05 dB and DP-16QAM -0.16 to +0.00 dB at -5, -2.5, 0, +2.5 and +5 GHz, and the bit-true model gives the same beats in 10 of 10 runs; 7 of 10 pass, because the design flags more blocks than the model's share allows in `q_qam16_m5000`, `q_qam16_m2500` and `q_qpsk_m2500` (see the known issues) | `make -j3 NS=8 ACCEPT_SET=full ACCEPT_ONLY=q accept-summary` |
| acquisition seeds and singularity sweep at NS = 8 (bounds scaled in symbols, not product figures) | on the tree with the timing mends of tg_tr and the four-pilot rule of tg_frm: 16 of 16 seeds reach TRACK 11,745 to 23,625 cycles after ENABLE in their first cold attempt (seed 7 the latest) and pass every check, with the bit-true model giving the same beats; 40 of 40 sweep cases made, no source loss, all 40 separated in their first cold attempt with no Y restart; TIMING lasts 479 to 1,919 cycles in the 56 runs and none enters HOLDOVER. The sweep set, run again after the mend of the bit-true model of tg_tr: all 40 pass every check, the bit-true comparison included | `make -j3 NS=8 ACCEPT_SET=full ACCEPT_ONLY=acquire accept-summary`, `ACCEPT_ONLY=sweep` |
| formal proofs | 3 of 3 proved by k-induction | `make formal` |
| deliberate test bugs (mutants) | 28 of 30 killed by their unit test, 2 waived with a reason (M24, and M32, which changes no value); M06 left the table when its line was restructured and M32 was drawn in its place, so 14 rows are control and 16 data | `make mutants` |
| lint of tg_top at NS = 8 and 128 (Verilator -Wall per unit and on tg_top at NS = 128, slang on the whole) | 216 s wall in CI pinned to two cores; the longest run is tg_cdc at NS = 128 (314 s CPU, 3.9 GB) | `make lint` |

Full-size synthesis at NS = 128, slow corner, by the layout estimate, with the earlier SDC
that gave every unit port the chip budgets (not run with the present budgets). tg_seq, tg_csr and
tg_ingress come from the one call of `make synth` that ran every stage (43 minutes), and every
other unit from its latest run alone (`make synth-block DESIGN=<unit>`). tg_ingress was fixed
after that call and met the clock alone by 30 ps. The whole is the sum of the rows, and its wall
time the sum of the stage times. The pre-rotator is not in the table: synthesized alone with the
present port budgets (`make synth-block DESIGN=tg_foe_prerotator`), it has 685,225 cells and
misses by 32 ps in a lane product.

| block | cells | registers | area (um2) | worst slack (ps) | wall time | peak memory |
|---|---|---|---|---|---|---|
| tg_seq | 595 | 72 | 74 | +235 | 0:01 | 0.1 GB |
| tg_csr | 15,050 | 3,936 | 2,168 | +2 | 0:06 | 0.1 GB |
| tg_frm | 218,830 | 43,047 | 30,023 | +8 | 0:46 | 0.6 GB |
| tg_demap | 280,201 | 40,470 | 43,341 | +41 | 1:17 | 0.6 GB |
| tg_ingress | 474,052 | 69,626 | 68,024 | -8 (+30 alone after its fix) | 3:46 | 1.8 GB |
| tg_srcmon | 708,133 | 84,479 | 103,255 | +17 | 6:29 | 2.2 GB |
| tg_foe | 778,863 | 80,735 | 105,409 | +35 | 3:36 | 1.8 GB |
| tg_cdc | 12,634,732 | 1,924,545 | 1,831,304 | -30 | 18:19 | 6.0 GB |
| tg_tr | 1,763,922 | 322,081 | 267,128 | -8 | 2:38 | 1.6 GB |
| tg_mimo | 7,678,108 | 923,032 | 1,161,541 | +1 | 13:08 | 4.1 GB |
| tg_cpr | 4,527,108 | 881,266 | 641,102 | -12 | 1:36 | 1.9 GB |
| top-level logic | 18 | 1 | 1 | +11 | 0:04 | 0.2 GB |
| whole | 29,079,612 | 4,373,290 | 4,253,370 | -30 | 51:46 | 6.0 GB |

Unit synthesis at NS = 8, slow corner, by the layout estimate (`make synth-unit DESIGN=<unit> NS=8`),
with port budgets between units that add up to the period (the implementation document gives
them and the unit ports that miss them). The estimate of tg_mimo and tg_tr moves by 50 to 80 ps
between runs of nearly the same RTL.

| unit | cells | registers | worst slack (ps) |
|---|---|---|---|
| tg_ingress | 39,075 | 6,449 | +11 |
| tg_foe_prerotator | 43,416 | 4,186 | -21 (a lane's 12 x 14 product) |
| tg_cdc (every register kept) | 455,134 | 78,229 | +22 |
| tg_tr (every register kept) | 206,948 | 40,071 | -23 (in the tone sums, `u_tones.tone16_reg` to `group17_reg`, which the layout meets) |
| tg_mimo | 864,784 | 111,210 | -40 (the register outputs alone, `centroid_out_reg` to `mimo_centroid`, because the estimate charges the clock tree to the output budget; every path inside the unit meets) |
| tg_srcmon | 68,346 | 9,731 | +4 |
| tg_foe | 70,078 | 10,157 | +7 |
| tg_cpr | 306,914 | 63,153 | -11 (the register output `out_x_data`, which the layout meets) |
| tg_frm | 15,673 | 3,731 | +16 |
| tg_demap | 29,995 | 7,151 | +24 |
| tg_seq | 659 | 81 | +3 |
| tg_csr | 14,713 | 3,845 | 0 |

At NS = 128 (`make synth-block DESIGN=tg_demap`), tg_demap now meets by 22 ps, where the output
gate's path from tg_foe through tg_seq missed by 80 ps: tg_foe exports its lock from a register
and tg_seq gates it with its own state.

Paths between units in tg_top synthesized flat at NS = 8 (`make between-units`, by the static
timing of the netlist without repair), on the present tree (2,044,508 cells, 311,321 registers,
20:18 of wall time with three threads, 7.5 GB). The target passes, and every path from a register
of one unit into another meets the clock. The tightest end in tg_mimo (+20.6 ps, from tg_csr's
`quiet_reg` into `metric_sum_reg`) and tg_tr (+103.6 ps, from tg_seq's state into the determinant
detector's `smoothed_reg`). tg_ingress, which now registers the DC shift on entry, has +643.2 ps
where it missed by 407.7 ps. By the estimate the whole misses the clock by 97 ps inside tg_mimo
(from `step_select_q` to `u_taps.sat_toggle_reg`), and synthesis then builds the rest of the
netlist against the period it can reach. The implementation document gives every boundary.

Layout of single units at NS = 8 (`make pnr DESIGN=<unit> NS=8`). Every net is routed with no
router violation in every row. `make pnr` fails on an open net, a router violation, a negative
slack or a figure it cannot read. tg_ingress (49,633 cells after layout besides fill and tap
cells, 55,196 nets), tg_seq, tg_frm (20,689 cells, 20,942 nets) and tg_cpr (430,189 cells, 455,532
nets) were laid out on the RTL of this tree and pass, with the routed netlist proved equal to the
RTL. So do tg_tr and tg_cdc (see below), whose RTL has not changed since their layout. tg_srcmon,
tg_foe and tg_demap (45,684 cells, 47,746 nets) pass on their present RTL under the present port
budgets. tg_csr and the pre-rotator passed on their present RTL and budgets earlier. tg_mimo fails
(see below). The other rows are from the earlier SDC and from before `make pnr` checked the
figures.

| unit | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) |
|---|---|---|---|---|
| tg_ingress | +137.2 | +67.7 | +415.1 | +4.9 |
| tg_srcmon | +72.2 | +68.4 | +335.1 | +4.3 |
| tg_foe | +41.2 | +55.0 | +114.3 | +5.7 |
| tg_tr | +32.8 | +61.9 | +321.6 | +8.8 |
| tg_csr | +51.1 | +66.6 | +75.5 | +4.0 |
| tg_foe_prerotator | +159.6 | +63.4 | +433.4 | +4.4 |
| tg_seq | +39.4 | +77.1 | +107.0 | +6.9 |
| tg_frm | +246.7 | +66.2 | +411.7 | +5.1 |
| tg_demap | +117.4 | +58.8 | +259.4 | +4.5 |
| tg_cpr | +45.2 | +54.5 | +310.3 | +8.3 |
| tg_cdc | +24.3 | +65.1 | +267.3 | +5.1 |
| tg_mimo (fails, see below) | **-133.3** | +9.9 | +181.6 | **-5.2** |

tg_tr was laid out on the RTL of commit fee918b (the sum tone's power in the detector's
reference and the mean frequency in every holdover) from a synthesis that keeps every register
under its source name, as tg_cdc's does (206,948 cells, 273,033 after layout besides fill and tap
cells, 37,312 um2 at 59% utilization, 10 minutes of layout with four threads at a peak of 3.4 GB).
All 314,340 signal nets are routed with no router violation, both corners meet, and the routed
netlist is proved equal to the RTL (10 minutes with three threads at a peak of 5.1 GB). An
earlier tg_tr layout had missed setup by 27.9 ps on paths from `rst_n` and `seq_freewheel` that
carried 8 to 30 hold buffers, because the 50 ps minimum input delay was taken against an ideal
clock while the capturing registers sit behind 315 to 320 ps of clock tree. Every unit input now
counts 250 ps of the sending unit's clock tree in its minimum delay, and the chip ports keep 50 ps.
tg_ingress holds at the fast corner by 1.0 ps. tg_cdc was laid out on its present RTL and budgets from a
synthesis that keeps every register under its source name (455,134 cells, 531,797 after layout
besides fill and tap cells, 74,395 um2 at 55% utilization, 30:54 of layout with four threads at
a peak of 6.4 GB). All 621,181 signal nets are routed with no router violation, both corners
meet, and the routed netlist is proved equal to the RTL (64 minutes with three threads at a peak
of 6.1 GB). tg_cpr had missed setup by 64.2 ps on paths from `cfg_mode` padded
with about 35 hold buffers, as tg_tr had. With the minimum input delay that counts the sender's
clock tree it passes on its present RTL (453,371 nets routed, no router violation, routed netlist
proved equal to the RTL, 11 minutes and 7.7 GB). On this tree its check took 12 minutes at a peak
of 8.7 GB with four threads.

tg_mimo fails `make pnr` on this tree. Its synthesis gives 864,784 cells, and the layout (42
minutes with four threads at a peak of 11.0 GB) routes all 1,172,788 signal nets with no router
violation. Every register-to-register and input path meets at the slow corner, the tightest a
filter product by 105.0 ps, but every register output misses, the filter outputs (`out_x_reg` to
`out_x_data`) by up to 133.3 ps, because the output registers sit behind up to 532 ps of clock
tree and the output budget is 600 ps. Hold misses by 5.2 ps at the fast corner from
`u_taps.sat_toggle_reg` to `sat_toggle_q`. Both must be fixed in the RTL, never by relaxing the
clock. The check of its routed netlist against the RTL is listed with
the known issues.

## Known issues

Tests that fail today stay in the regression and are listed in `dv/known_issues.list`, which the
regression reads, each with its reason. The main causes behind them are these.

- Full size: the present RTL differs from that of commit b9f836d in tg_frm (the alignment check
  also watches the lanes beside lane 0), tg_ingress (the GSOP lane select) and tg_mimo (timing
  changes that keep every value), and has not been run at NS = 128. On the RTL of commit b9f836d
  three of the four accuracy runs at +-2.5 GHz
  (`make NS=128 build/accept/ns128/<run>.result`) pass, 0.01 to 0.04 dB below the
  double-precision model's Q-factor, with no unflagged block a quadrant off and every symbol as
  the bit-true model gives it. `q_qam16_p2500` meets the figure but leaves 14 blocks fewer
  unflagged than the model's share allows, because tg_frm's wider trust rule flags about 6% more
  beats than on the RTL of commit ba3b524, where it passed (`accept_q_ns128`). tg_cpr's QPSK doubt
  test cut the flagged beats of the DP-QPSK runs from 706 and 648 to 111 and 78, so they now pass.
  On the same RTL the static rotation `qam16_rot_022` (`make top-test NS=128 SEED=1 TEST=<case>`),
  the clean 10,000 ps/nm run (`make full-top`, first beat at cycle 11,428, no error), the warm
  restart at 0.45T of DGD at 45 degrees (-0.37 rad) and the cold start at 0.5T pass, and so does
  `qam16_rot_003`. The rotation of 0.22 rad costs nothing that `MON_Q` shows (9.55 dB at both
  angles), where the RTL before this tree's unit changes read 0.21 dB less and slipped three
  times as often. On the RTL of commit ba3b524 the warm restart at +0.37 rad and the cold start
  with 0.2 dB of PDL passed as well, and have not been run on b9f836d. The bit-true cold starts on twelve static channels, the loss of signal and the
  phase steps passed on the RTL with tg_mimo's CMA acquisition, before its lane-phase lock metric
  and this tree's timing and framing mends, and have not been run again. The remaining 73
  acceptance runs have not been made. The testbench build at NS = 128 needs about 7 GB for a
  quarter of an hour and took 21 to 53 minutes.
- `make lint` at NS = 128 lints each unit alone and tg_top against port-only copies of the
  units, which brought it within its budget. Verilator finds UNOPTFLAT only on a flattened
  design, so a combinational loop that runs through two units at NS = 128 is no longer seen by
  that run. tg_top connects its units alike at every NS, the whole of tg_top is still linted at
  NS = 8, and `make elab` refuses combinational loops in the whole design at both sizes. The
  single full-size run stays available as `make lint-verilator-128` (outside CI).
- Timing at full size: tg_cdc misses by 30 ps in an inverse butterfly's 28-bit combination add,
  and by 5 to 12 ps at slice borders, after two attempts. tg_tr misses by 8 ps in a Farrow
  product and tg_cpr by 12 ps at the border of the shared derotator. Every other unit meets the
  clock. The pre-rotator misses by 32 ps in a lane's 12 x 14 product. These
  full-size figures predate the determinant detector, the latest tg_mimo changes and the
  present port budgets.
- Timing at NS = 8 by the synthesis estimate: the SDC gives the ports between units budgets
  that add up to the period (an output settles 600 ps after the clock, the reading unit starts at
  700 ps), so every path between units is timed in its two parts. The misses on `mucma_corr` and
  `tap_saturated` (tg_mimo), `in_valid` and `cfg_fine_shift` (tg_foe), `out_suspect` (tg_cpr),
  the determinant detector (tg_tr) and the monitor (tg_demap) are fixed in the RTL. Every path
  inside tg_mimo now meets by the estimate, the tightest (a FIR tap copy into a tap product) by
  15.8 ps, after carry-select sums, a registered step mantissa and register copies that keep
  every value and the update loop's latency (`make synth-unit DESIGN=tg_mimo NS=8`). Still
  missed by the estimate: the register outputs of tg_mimo (35 to 42 ps), tg_tr and tg_cpr, which
  sit on the free-running clock, whose tree the estimate charges to the 600 ps output budget (a
  plain register output such as tg_mimo's `out_valid` misses alike, so no change of the logic
  shortens it, and the layouts of tg_tr and tg_cpr meet); tg_tr by 23 ps in its tone sums, which
  its layout meets; the pre-rotator by 21 ps in a lane product. Hold between units is
  not budgeted, because it rests on the skew between clock trees that only a layout of tg_top
  gives. Each unit's minimum input delay counts 250 ps of the sending unit's clock tree (see the
  layout above). At NS = 128 only tg_seq, tg_csr, tg_demap, tg_cdc and the pre-rotator have been
  synthesized under these budgets.
- tg_tr drives its loop from the determinant of the 2x2 clock-tone matrix, with a single-period
  term from the sum tone beside it, so half-symbol DGD in any principal state no longer cancels
  the detector. With it the cold starts at 45 and 67.5 degrees and in circular states, the
  rotation and DGD sweeps while tracking and the warm restart at 0.45T pass (`top_pol_cold_*`,
  `top_pol_rotation_*`, `top_pol_dgd_sweep`, `top_pol_los_warm`, `top_los_dgd`, `top_los_cold`),
  and so does `top_freq_qpsk_m5000`. tg_frm's hunt takes the best-matching alignment, so the
  header landing in any output lane is aligned (design review D8, R25). With 6 dB of PDL at 45
  degrees timing locks, but tg_mimo's metric settles above its lock threshold
  (`top_pol_cold_45_pdl6`). With the balanced seeds of R15 the circular cold start also waits
  for tg_mimo past its first-lock window.
- tg_tr's lock test has a floor on the smoothed magnitude of Q, 7.4 dB below the weakest legal
  signal, and its warm-up restarts at every freewheel, so a CW carrier or noise raises no timing
  lock and a warm restart locks at least 256 vectors after LOS_HOLD. Every holdover, a
  freewheel command or the loop's own lock fall, holds the mean frequency of the last 1,024
  vectors, because the last integrator value is the least trustworthy one when a lock falls.
  The warm restart at 0.45T of DGD at 45 degrees and a rotation of -0.18 rad with a 3,551-cycle
  loss, where the timing lock was seen to fall in SOURCE after a Y restart, has not been
  reproduced at NS = 8. At 24 LSB RMS per component the loss-of-signal clear level (twice the
  reset `ING_LOS`) is barely reached and LOS_HOLD lasts 27,000 to 40,000 cycles, and at 28 and
  32 LSB over 12 seeds and 20 sampling phases the warm restart reaches TRACK 2,600 to 3,600
  cycles after the signal returns. With the recommended `ING_LOS`, whole raised cosines and
  unit CD coefficients (`top_los_warm_dgd_m018`) LOS_HOLD ends 25 cycles after the return and
  TRACK follows 4,763 cycles after it. There the noise outside the signal band reaches tg_tr,
  whose integrator then wanders by about 760 LSB RMS instead of 361, and over 21 seeds three
  lose the timing lock in TRACK once (see dv/known_issues.list).
  On a rank-one channel (the X source on both inputs, as the
  escalation row makes it) the determinant is zero, and tg_tr then normalizes by the sum tone's
  power, so that the single-period term holds the loop on the sum tone (in the escalation row the
  frequency word stays within -363 to 1,006 LSB, where it swung by up to 7,000 before). At NS = 8
  and 20 dB the unit test `rank_one` still tracks loosely, because the noise of Q keeps its block
  magnitude near the sum tone's power (`tr_rank_one_ns8`). Neither holdover rule has run at NS = 128 on the top level. There the tap-centroid term at its reset weight
  can exceed the determinant's peak once the centroid sits half a tap off, which would drop the
  timing lock in SOURCE, and the unit test `los_phase` at NS = 128 (`make unit-tr NS=128`, not in
  the regression) finds no lock on its 12 dB record by vector 16,000. A noiseless CW at 0.2 GHz
  drives the unlocked loop past 200 ppm and trips the re-packer's fill bound assertion in the
  unit testbench.
- tg_frm checks the alignment on its pilots: a data block leaves unflagged only when the offsets
  of its neighbours agree and at least 6 of the last 8 neighbouring pairs agree in both
  polarizations, and 6 of 8 differing in both drops the frame lock. A stream that moves by a
  number of symbols still lets one block of wrong data out unflagged in about 6e-4 of such
  moves (by a simulation of the rule outside the repository), and lone wrong pilots flag 6.2e-3
  of the blocks of DP-16QAM at 17 dB.
- A commit that changes `MODE` on a running link drops the output for 2,047 cycles, which covers
  the chain's latency at every NS. A superframe that the transmitter still sends in the old
  format after that is decided in the new one, so the transmitter must change format within a
  few superframes of the commit (interface specification, "Shadowed configuration and commit").
- The placement of unflagged beats is weak on single beats of the noisy NS = 8 links, where its
  per-beat bound is a few bits (a wrong QPSK beat at 12 dB passes with a chance of 7.3e-2), and
  only its sum over the run has strength there. With a clock step on seed 3 two unflagged beats
  carried zero LLRs just before the first lock fell.
- tg_mimo's per-tap levels have a floor from NS = 32 (64 at NS = 128) so that the delayed update
  loop stays stable once converged. It is checked by the bit-true model at NS = 128
  (`make link-model`, 12 of 12 cold starts hold TRACK) and by `make mcheck-mimo NS=32`, not by
  an RTL run at NS = 128.
- tg_mimo's per-tap steps sit near their slowest level in tracking, so a fast DGD change is
  followed slowly (design review M3).
- 16QAM cold starts (design review R22, R24): tg_mimo acquires with CMA until the first lock,
  retries from turned center starts, keeps the per-tap levels until the gear has run down, and
  decides its lock on the three largest of four lane-phase averages, which keeps the pilots of
  NS = 8 out of the decision, with a 192-cycle dwell of TIMING on `tr_lock`. With it the
  operating points at +-200 ppm, the random state at 40 dB and the fixed states at 22.5, 45 and
  67.5 degrees, circular and elliptic reach frame lock in their first cold attempt, and so does
  `top_qpsk_state_45`, as did acquisition seed 7 and sweep cases 9, 14 and 28 before the
  timing mends. In polarization states
  drawn near an even split the eight 17 dB cold starts pass on seed 1 (`top_qam16_drawn_*`).
  Three of them (`_m3300`, `_p0800`, `_p3600`) and four DP-16QAM probes at offsets with a clock
  offset (`top_qam16_probe_*`) failed while tg_ingress's GSOP statistics read lanes 0 and 1 only
  at NS = 8, because the clock offset slid the 16QAM pilots (inner ring, one symbol in four) onto
  and off those lanes and the GSOP gains stepped after tg_mimo's lock. The statistics now visit
  all eight lane positions equally, with one extra step per superframe so that the choice does
  not repeat with the superframe (a plain step through the lanes did, and at 0 Hz it biased X's
  matrix in `top_mode_change`). With 6 dB of PDL at 45 degrees tg_mimo's metric still
  settles above its lock threshold (`top_pol_cold_45_pdl6`).
- tg_frm flags every data block within one pilot after a quadrant change or two pilots before
  it, because a slip of the blind phase search can take several symbols and straddle a pilot, and
  at NS = 8 its window spans two blocks (design review R31). tg_cpr
  also flags every vector next to a window whose blind phase search finds no clear phase, because
  the estimate of such a window can be up to 45 degrees off while every pilot stays in its
  quadrant. In `top_qam16_state_40` and `top_qam16_drawn_m4600` such a window let one beat out
  unflagged with 6 of its 24 bits wrong, and both rows now pass. The excursion is already at
  tg_mimo's output, and tg_foe's rotation makes such windows two to ten times as frequent at
  tg_cpr's input. Its cause is not found. Together these rules flag 2.6% to 6.7% of the beats of DP-16QAM at 17 dB at
  NS = 8 (2.3% to 5.1% from tg_frm's rule alone), by the rows `top_freq_qam16_*`,
  `top_qam16_state_*`, `top_qam16_operating_*` and the passing `top_qam16_drawn_*`.
- The fiber's CD acts ahead of the hybrid, so a hybrid with Q inverted needs the conjugation at
  tg_ingress, ahead of tg_cdc. When tg_frm finds the frame conjugated, tg_seq moves the
  conjugation to tg_ingress and starts cold once, so that tg_cdc removes the CD with the right
  sign (`top_conj_cd`, `bittrue_conj_cd`), and a cold start keeps the conjugation once the
  equalizer has held its lock through SOURCE. A cold start after an attempt whose equalizer never
  locked still tries the other sign, which on a channel without Q inversion doubles the CD and
  can cost a whole EQUALIZE timeout (`conj_attempt_cd_ns8`).
- X's known symbols carry a DC line that the ingress DC removal takes out at 0 Hz (3 dB on the
  clean 16QAM channel, `ingress_framed_dc_ns8`). Seeds balanced at every NS from 8 to 128
  (`15'h02E3` for X, `15'h0FBB` for Y) fix it, and with the determinant detector
  `timeout_timing` no longer locks on them, but they raise the SNR of the 20 dB QPSK runs by
  about 3 dB, and then `imp_deskew` and `cd_bank_swap` read 0.7 dB below the double-precision
  model (0.3 and 0.45 dB with the present seeds), which fails `imp_deskew`. That gap is not yet
  explained, so the seeds are not in the design (design review R15; the work is in the history
  as commits and their reverts).
- With `FOE_KAPPA` at 0 the coarse correction is off and timing cannot hold at 4.18 GHz
  (`top_edge_qpsk_*_held`), as the tg_foe specification predicts. The fine loop alone at
  +-0.98 Rs/8 with unit CD coefficients passes (`top_edge_qpsk_*_plain`).
- A persistent coefficient parity fault logs an event per CD block and fills the event FIFO
  within about 32 blocks (design review R20).
- The bit-true model parts from the design in a few symbols where the specification leaves reset
  contents undefined (tg_ingress's deskew history).
- Layout after the mends: tg_ingress, tg_seq, tg_frm, tg_cpr, tg_srcmon, tg_foe, tg_demap, tg_cdc
  and tg_tr pass `make pnr` on their present RTL and budgets. tg_mimo routes but misses setup by
  133.3 ps on its filter outputs and hold by 5.2 ps (see flow_pnr_mimo_ns8).
- The netlist test (`make gate-test`) is a functional check at NS = 8 only. It runs the kit's cell
  models without their timing and only the clean test, which passes with seeds 1 to 3. The clean test on
  the RTL (`make gate-clean-rtl`) passes from a random two-state start. From four-state X the
  RTL does not lock, because tg_cpr_vv's window sums stay unknown.
- CI pinned to two cores takes 60 minutes on the present tree, inside the 90-minute budget, with
  no margin for a regression twice as long.