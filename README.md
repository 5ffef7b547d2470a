# Tongatapu-DSP

Tongatapu-DSP is the receive DSP of a dual-polarization coherent optical line card. It takes four
8-bit ADC lanes (XI, XQ, YI, YQ) of 128 samples per cycle at 533.33 MHz, recovers DP-QPSK or
DP-16QAM at 34.13 GBd and hands 4-bit LLRs to an external FEC over AXI4-Stream. Software controls
it over APB4. The RTL is Verilog-2005.

```
 ADC 4 x 128 x 8 bit                                                       FEC, AXI4-Stream
    |                                                                          ^
 tg_ingress -> tg_cdc -> tg_tr -> tg_mimo -> tg_foe -> tg_cpr -> tg_frm -> tg_demap
 deskew, DC,   overlap-  Gardner,  2x2 CMA,   coarse and  fourth     header,   LLRs, FIFO,
 GSOP, LOS     save CD   Farrow,   15 T/2     fine FO,    power,     pilots,   monitors
                         re-packer taps       rotator     BPS,       slips
                                      |                   unwrap
                                  tg_srcmon (cross-correlation, MUCMA, Y restart)
 tg_seq: acquisition order, fallbacks, timeouts       tg_csr: APB4 registers, counters, events, irq
```

## Features

The status of each feature is kept in the known-issues list below.

- Four ADC lanes with per-lane deskew, DC removal, GSOP per polarization, clip counting and loss
  of signal.
- Overlap-save CD equalizer with a 1,024-point FFT per polarization, double-banked coefficients
  with parity and an atomic bank swap.
- Gardner timing recovery with a cubic Farrow interpolator on an eight-sample tap window per
  slot, and an elastic re-packer that appends through a log-depth rotator.
- 2x2 MIMO equalizer of 15 T/2 taps with CMA and RDE, per-tap steps, tap centering, a source
  monitor with MUCMA and Y restart.
- Frequency estimation (spectral power ratio and fourth-power differential) and carrier phase
  estimation (fourth power for QPSK, blind phase search with 32 test phases for 16QAM) with
  window sums shared across lanes and a parallel unwrap.
- Header hunt per polarization, X/Y swap and conjugation, pilot quadrant and slip correction.
- Max-log LLRs, SNR, EVM and Q-factor monitors, AXI4-Stream output with a suspect flag.
- Acquisition sequencer with per-state timeouts and escalating fallbacks, and an APB4 register
  block with sticky flags, counters and an event log.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on tg_top at NS = 8 and NS = 128, side by side |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets and reads past the end of a vector |
| `make test` | the regression: unit testbenches, model checks, top-level tests and the acceptance subset at NS = 8 (this is the test command CI runs) |
| `make formal` | the three proofs (bank swap, sequencer progress, re-packer conservation) |
| `make mutants` | the 30 deliberate test bugs, each on a copy of the tree |
| `make unit-<unit> NS=8`, `make mcheck-<unit> NS=8` | one unit testbench, one unit against its bit-true model |
| `make top-test NS=8 TEST=<case> SEED=1` | one top-level test on its channel case `dv/tests/cases/<case>.json` |
| `make accept`, `make accept-<target>` | the acceptance targets at NS = 128 (`q`, `acquire`, `sweep`, `slips`, `los`), one resumable run per seed or case, each with the channel generator, the double-precision model, the testbench and the bit-true comparison (outside CI) |
| `make accept-ci` | the fixed CI subset of the acceptance runs at NS = 8: acquisition seeds 1 and 2, sweep cases 1 to 4, one run of 20 phase steps and the loss of signal, with bounds kept in symbols (not product figures) |
| `make synth` | full-size synthesis at NS = 128, one resumable stage per unit, with a table of cells, area and slack (outside CI) |
| `make full-top`, `make full-rate` | the testbench at NS = 128 on the clean 10,000 ps/nm channel, and its simulation rate (outside CI) |
| `make unit-cdc NS=128` | the tg_cdc testbench at full size (outside CI) |
| `make synth-unit DESIGN=<unit> NS=8`, `make pnr DESIGN=<unit> NS=8` | unit synthesis and layout at NS = 8 |

CI runs `.ci/run`, which installs the Python packages in `dv/requirements.txt` and runs `make lint`,
`make elab`, `make test`, `make formal` and `make mutants`. A run on a clean clone took 23 minutes
on 8 cores, of which the regression took about 8. The commands of the team's synthesis, simulation, layout and
equivalence tools are kept in [tools/](tools/README.rst).

The register map and the software view are in `doc/interface.rst` and `sw/tg_regs.h`.

## Measured results

The top-level figures were measured at NS = 8 with seed 1, and none of them stands for the
product size. The system targets of the requirements are specified at NS = 128 and have not been
run at that size yet (see the known issues).

| result | figure | measured by |
|---|---|---|
| clean DP-QPSK channel (20 dB) | first beat at cycle 11,977, every payload bit right, no suspect beat after lock; seeds 2 to 7 pass as well | `make top-test NS=8 TEST=clean SEED=1` |
| operating channel at -200 ppm (12 dB, -1.5 GHz, 500 kHz per laser, random polarization, 200 ps/nm) | first beat at cycle 14,094, BER 8.8e-4 against 8.7e-4 for the double-precision model on the same stimulus, and no fallback after the first beat | `make top-test NS=8 TEST=operating_neg SEED=1` |
| backpressure inside and outside the tready contract | no drop inside, drops counted and cut superframes closed with tlast and tuser outside | `make top-test NS=8 TEST=backpressure_in` and `backpressure_out` |
| detection and recovery tests | 16 of 20 pass | `python3 dv/regress.py --only top_` (see the verification document) |
| format, frequency and impairment tests | 9 of 33 pass | the same |
| acceptance subset (NS = 8, not product figures) | 20 of 20 phase steps corrected within 128 symbols; 0 of 2 acquisition seeds; source loss in 4 of 4 sweep cases; back in TRACK 20,406 cycles after a loss of signal, but by a cold start; every run fails the bit-true comparison, which has no command yet | `make accept-ci` |
| acceptance targets at NS = 128 | 2 of 77 runs made: 0 of 20 phase steps corrected in `slips_01`, because the link never reached TRACK in 31,498 cycles of the clean channel (TIMING, SOURCE, COLD about every 800 cycles); testbench at 110 to 130 cycles/s, about 10 core-hours for the full set | `make accept-slips` |
| Q-factor at NS = 128, DP-QPSK 12 dB, 0 Hz (`q_qpsk_p0`) | none: no TRACK in 69,492 cycles, model Q 11.08 dB; target within 0.5 dB of the model | `make accept-q` |
| formal proofs | 3 of 3 proved by k-induction | `make formal` |
| deliberate test bugs (mutants) | 27 of 30 killed by their unit test, 2 waived with a reason, 1 surviving (listed below) | `make mutants` |
| Verilator lint of tg_top at NS = 128 | 850 s wall, 398 s CPU, 4.2 GB, on a loaded machine | `make lint` |
| tg_cdc at NS = 128 | 17 of 17 checks, numpy.fft within 3.2 LSB, unit coefficients within 1 LSB, bank swap under traffic | `make unit-cdc NS=128` |

Full-size synthesis at NS = 128, slow corner, by the layout estimate (`make synth`). tg_cdc, tg_tr,
tg_mimo and tg_cpr have not finished yet, so the whole has no total.

| unit | cells | registers | area (um2) | worst slack (ps) |
|---|---|---|---|---|
| tg_seq | 595 | 72 | 74 | +235 |
| tg_csr | 15,234 | 3,936 | 2,166 | +17 |
| tg_frm | 244,282 | 24,267 | 30,956 | -95 |
| tg_demap | 269,835 | 35,133 | 41,618 | -36 |
| tg_ingress | 467,352 | 69,334 | 67,301 | -73 |
| tg_srcmon | 674,854 | 70,491 | 97,745 | -368 |
| tg_foe | 918,341 | 82,856 | 118,889 | -346 |

Unit synthesis at NS = 8, slow corner, by the layout estimate (`make synth-unit DESIGN=<unit> NS=8`).

| unit | cells | registers | worst slack (ps) |
|---|---|---|---|
| tg_ingress | 38,646 | 6,439 | +15 |
| tg_cdc | 418,587 | 68,947 | +3 |
| tg_tr | 129,086 | 23,804 | -30 |
| tg_mimo | 781,519 | 96,677 | +7 |
| tg_srcmon | 61,771 | 8,033 | +38 |
| tg_foe | 69,866 | 10,067 | +74 |
| tg_cpr | 306,683 | 62,889 | +20 |
| tg_frm | 11,184 | 2,323 | +23 |
| tg_demap | 32,221 | 6,718 | +16 |
| tg_seq | 595 | 72 | +235 |
| tg_csr | 14,570 | 3,844 | +1 |

Layout of single units at NS = 8 (`make pnr DESIGN=<unit> NS=8`). Every net is routed with no
router violation, and the routed netlist is proved equal to the RTL in every run.

| unit | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) |
|---|---|---|---|---|
| tg_seq | +484.6 | +57.1 | +740.5 | +18.8 |
| tg_frm | +356.3 | +69.5 | +931.9 | +16.6 |
| tg_csr | +282.0 | +67.5 | +561.1 | +4.0 |
| tg_demap | +23.2 | +84.7 | +716.2 | +17.6 |
| tg_ingress | +28.7 | +90.6 | +653.1 | +16.0 |
| tg_foe | +8.1 | +87.3 | +704.5 | +15.8 |
| tg_srcmon | +67.9 | +74.7 | +817.2 | +14.6 |

The tg_frm, tg_demap, tg_ingress and tg_foe layouts are from the RTL before the latest changes to
those units.

## Known issues

Tests that fail today stay in the regression and are listed in `dv/known_issues.list`, which the
regression reads, each with its reason. The main causes behind them are these.

- Nothing has run at the product size except the tg_cdc testbench and part of synthesis. The
  testbench build at NS = 128 with hierarchical blocks ran out of memory on a shared machine
  after about 90 minutes, so the full-size clean run, its lock time and the simulation rate are
  not measured, and no acceptance target has been run at NS = 128.
- Timing acquisition at +200 ppm on the 12 dB channel (`top_operating_pos`) fails. The
  acquisition frequency detector of tg_tr is biased by slot 0, which reuses the last symbol of
  the vector before. Leaving slot 0 out corrects the sign but loses the -200 ppm channel, so it is
  not in the design.
- At carrier offsets of 2.5 GHz and more the CD coefficients used by the testbench, which carry
  the matched filter centred at 0 Hz, cut one band edge ahead of the frequency correction and
  remove the Gardner clock tone. Timing then never holds (`top_freq_*`, `top_edge_*`,
  `top_drift`, 16QAM operating channels). A matched filter that follows the coarse estimate, or
  a coarse correction ahead of the CD filter, is needed. Widening the filter by 5 GHz restores
  timing but costs the equalizer at 12 dB.
- DP-16QAM locks on clean channels with every bit right, but its monitors read SNR and Q about
  5 dB low against the model, and the 17 dB operating channels do not lock. Cold acquisition at
  half-symbol DGD at 45 degrees (`top_los_cold`, `top_los_dgd`) and the warm restart after a loss
  of signal (`top_los_warm`) fail.
- MUCMA leaves Y on a mixture of sources for some seeds (`mimo_ns8_seed2`, `mimo_ns8_seed6`).
- The sweep cases of the acceptance subset end in source loss because timing lock keeps
  dropping. tg_tr's lock detector takes its contrast on |I| + |Q|, which a polarization rotation
  ahead of the receiver shrinks from 21% of the symbol-instant level to 1% at 53 degrees and turns
  negative at 45. A 53-degree rotation alone, with no DGD, PDL or offset, makes tr_lock drop
  within 10 cycles of every entry into EQUALIZE at NS = 8, while 60 ps of DGD or a 1 GHz offset
  alone reach TRACK. On the test pulse a contrast on |I|^2 + |Q|^2 stays at 5% of the power
  whatever the rotation.
- No bit-true model of the whole block exists (there is no sequencer model), so no acceptance run
  can compare the design with it symbol for symbol, and every acceptance run fails that check.
- The Python steps of the full-size acceptance runs are a large part of their budget: at
  NS = 128 the channel generator took 332 s and 3.9 GB for one 70,000-cycle run on the loaded
  machine, and the generator and the model each took about 12 s for 6,000 cycles. Scaled by the
  cycles, the 77 runs need roughly 5 to 9 core-hours of Python before any simulation.
- At NS = 8 a gradient block holds one lane per polarization, so a fixed step adapts 16 times
  slower than at NS = 128 and clamped steps do not converge in time (`top_step_adapt`).
- The tg_foe and tg_tr model checks follow the current unit specifications (the coarse word and
  the pre-rotator, and tg_tr's detector select registered with the vectors). They do not build
  or do not match against a design without those yet (`model_foe_*`, `model_prerotator_*`, and
  the mode change run of `model_tr_*`).
- The interface gives no way to corrupt a coefficient's parity from the ports (`top_cd_parity`).
- Timing at full size: seven units were synthesized at NS = 128 and five of them miss the clock,
  tg_srcmon by 368 ps and tg_foe by 346 ps at a port that feeds a product or a long sum. tg_tr
  misses by 30 ps at NS = 8 from the sequencer's detector select into the detector sums.
  tg_cdc, tg_tr, tg_mimo and tg_cpr were killed for memory at NS = 128 and are not timed.
- Layout has not been run for tg_cdc, tg_tr, tg_mimo and tg_cpr, and the synthesized netlist has
  not been simulated from X.
- The coverage target (90% of lines and branches, cover points) is not built, so CI does not run
  it.
- The tg_frm hunt still makes 4 NSYM^2 two-bit compares per vector (16,384 at NS = 128), the one
  structure left that grows as NS squared.
- Deliberate test bug M16 survives: the reset value of the unwrap base in tg_cpr reaches only the
  first output vector after a reset or restart, which is flagged suspect and whose value the
  specification leaves open.
- The unit testbenches and the model checks repeat their clock, reset, stimulus and port-packing
  scaffolding, and the tg_ingress and tg_tr models repeat a few fixed-point helpers.
