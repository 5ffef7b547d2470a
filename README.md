# Tongatapu-DSP

Tongatapu-DSP is the receive DSP of a dual-polarization coherent optical line card. It takes four
8-bit ADC lanes (XI, XQ, YI, YQ) of 128 samples per cycle at 533.33 MHz, recovers DP-QPSK or
DP-16QAM at 34.13 GBd and hands 4-bit LLRs to an external FEC over AXI4-Stream. Software controls
it over APB4. The RTL is Verilog-2005.

```
 ADC 4 x 128 x 8 bit                                                                      FEC, AXI4-Stream
    |                                                                                         ^
 tg_ingress -> pre-rotator -> tg_cdc -> tg_tr -> tg_mimo -> tg_foe -> tg_cpr -> tg_frm -> tg_demap
 deskew, DC,   coarse FO     overlap-  Gardner,  2x2 CMA,   coarse     fourth     header,   LLRs, FIFO,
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
- Gardner timing recovery with a cubic Farrow interpolator on an eight-sample tap window per
  slot, and an elastic re-packer that appends through a log-depth rotator.
- 2x2 MIMO equalizer of 15 T/2 taps with CMA and RDE, per-tap steps, tap centering, a source
  monitor with MUCMA and Y restart.
- Coarse frequency correction ahead of the CD equalizer by a sample-rate rotator whose word
  follows the spectral power-ratio estimate and then the fine loop.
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
| `make synth` | full-size synthesis at NS = 128, one resumable stage per unit, with a table of cells, area, slack, wall time and peak memory (outside CI) |
| `make full-top`, `make full-rate` | the testbench at NS = 128 on the clean 10,000 ps/nm channel, and its simulation rate (outside CI) |
| `make unit-cdc NS=128` | the tg_cdc testbench at full size (outside CI) |
| `make synth-unit DESIGN=<unit> NS=8`, `make pnr DESIGN=<unit> NS=8` | unit synthesis and layout at NS = 8 |

CI runs `.ci/run`, which installs the Python packages in `dv/requirements.txt` and runs `make lint`,
`make elab`, `make test`, `make formal` and `make mutants`. A run on a clean clone took 25 minutes
on 8 cores, of which the regression took about 8. The commands of the team's synthesis, simulation, layout and
equivalence tools are kept in [tools/](tools/README.rst).

The register map and the software view are in `doc/interface.rst` and `sw/tg_regs.h`.

## Measured results

Each row names the NS it was measured at. The top-level tests at NS = 8 ran with seed 1, and
none of them stands for the product size. The system targets of the requirements are specified
at NS = 128, where only two of the acceptance runs have been made (see the known issues).

| result | figure | measured by |
|---|---|---|
| clean DP-QPSK channel (20 dB, no CD), NS = 8 | first beat at cycle 11,977, every payload bit right, no suspect beat after lock; seeds 2 to 7 pass as well | `make top-test NS=8 TEST=clean SEED=1` |
| operating channel at -200 ppm, NS = 8 (12 dB, -1.5 GHz, 500 kHz per laser, random polarization, 200 ps/nm) | first beat at cycle 14,094, BER 8.8e-4 against 8.7e-4 for the double-precision model on the same stimulus, and no fallback after the first beat | `make top-test NS=8 TEST=operating_neg SEED=1` |
| backpressure inside and outside the tready contract, NS = 8 | no drop inside, drops counted and cut superframes closed with tlast and tuser outside | `make top-test NS=8 TEST=backpressure_in` and `backpressure_out` |
| top-level tests, NS = 8 | 38 of 60 pass; every QPSK channel from -5 to +5 GHz locks with BER and monitors within the model's margins | `python3 dv/regress.py --only top_` (see the verification document) |
| acceptance subset (NS = 8, not product figures) | 20 of 20 phase steps corrected within 128 symbols; 2 of 2 acquisition seeds in TRACK (16,307 and 35,767 cycles); source loss in 4 of 4 sweep cases; warm restart to TRACK 8,594 cycles after the signal returns; every run fails the bit-true comparison, which has no command yet | `make accept-ci` |
| acceptance targets at NS = 128 | 2 of 77 runs made: 0 of 20 phase steps corrected in `slips_01`, because the link never reached TRACK in 31,498 cycles of the clean channel (TIMING, SOURCE, COLD about every 800 cycles); testbench at 110 to 130 cycles/s, about 10 core-hours for the full set | `make accept-slips` |
| Q-factor at NS = 128, DP-QPSK 12 dB, 0 Hz (`q_qpsk_p0`) | none: no TRACK in 69,492 cycles, model Q 11.08 dB; target within 0.5 dB of the model | `make accept-q` |
| formal proofs | 3 of 3 proved by k-induction | `make formal` |
| deliberate test bugs (mutants) | 28 of 30 killed by their unit test, 1 waived with a reason, 1 surviving (listed below) | `make mutants` |
| lint of tg_top at NS = 8 and 128 (Verilator -Wall and slang, four runs side by side) | 776 s wall at a load of about 25 on 8 cores, over the 10-minute budget; all of it waits on Verilator at NS = 128 (402 s CPU on one thread, 4.2 GB) | `make lint` |
| testbench build at NS = 128 (flat, six compilers) | 66 min wall at a load of 12 to 40 on 8 cores, 76 min of CPU; peak 4.4 GB in the translator, 5.8 GB for the compilers together | `make top-build NS=128` |
| clean DP-QPSK channel at NS = 128 (20 dB, 10,000 ps/nm, 70,000 cycles) | fails: no frame lock, so no lock time; timing and equalizer lock, but timing lock drops about 1,030 cycles after each entry to SOURCE and the sequencer falls back to TIMING every 17,400 cycles (at 103 cycles/s) | `make full-top` |
| simulation rate at NS = 128 | 114 cycles/s (8,192 cycles in 72 s, 97% of one core) | `make full-rate` |
| tg_cdc at NS = 128 | 17 of 17 checks, numpy.fft within 3.2 LSB, unit coefficients within 1 LSB, bank swap under traffic | `make unit-cdc NS=128` |

Full-size synthesis at NS = 128, slow corner, by the layout estimate (`make synth`). The whole is
the sum of the unit stages and the top-level stage, whose units are black boxes, and its wall time
is that of all stages in one call of make on a shared 8-core machine with two threads per stage.
tg_mimo and tg_cpr are figures of the RTL before their last timing fixes, which have not been
measured again (see the implementation document, "Synthesis at full size").

| block | cells | registers | area (um2) | worst slack (ps) | wall time | peak memory |
|---|---|---|---|---|---|---|
| tg_seq | 595 | 72 | 74 | +235 | 0:01 | 0.1 GB |
| tg_csr | 15,050 | 3,936 | 2,168 | +2 | 0:06 | 0.1 GB |
| tg_frm | 259,610 | 24,267 | 32,634 | -57 | 2:56 | 0.7 GB |
| tg_demap | 271,824 | 35,133 | 41,783 | -59 | 0:52 | 0.6 GB |
| tg_ingress | 474,052 | 69,626 | 68,024 | -8 | 3:46 | 1.8 GB |
| tg_srcmon | 619,264 | 64,445 | 95,404 | +50 | 4:50 | 2.1 GB |
| tg_foe | 919,012 | 82,825 | 118,930 | -365 | 3:13 | 1.8 GB |
| tg_cdc | 11,747,542 | 1,840,073 | 1,700,437 | -38 | 16:45 | 8.5 GB |
| tg_tr | 1,588,878 | 289,764 | 241,350 | -73 | 3:07 | 1.3 GB |
| tg_mimo | 8,224,372 | 877,785 | 1,169,696 | -54 | 5:26 | 5.2 GB |
| tg_cpr | 4,554,100 | 886,386 | 644,135 | -40 | 1:52 | 3.3 GB |
| top-level logic | 18 | 1 | 1 | +11 | 0:04 | 0.2 GB |
| whole | 28,674,317 | 4,174,313 | 4,114,636 | -365 | 42:58 | 8.5 GB |

tg_frm, tg_ingress, tg_demap and tg_srcmon were changed for timing after this run and synthesized
again alone (`make synth-block DESIGN=<unit>`): tg_frm +10 ps with 150,899 cells, tg_ingress
+30 ps, tg_demap -19 ps and tg_srcmon -68 ps. The implementation document gives their figures in
"Timing at full size". tg_foe was synthesized again after its coarse window length was
registered: 923,043 cells and -282 ps.

Unit synthesis at NS = 8, slow corner, by the layout estimate (`make synth-unit DESIGN=<unit> NS=8`).

| unit | cells | registers | worst slack (ps) |
|---|---|---|---|
| tg_ingress | 39,035 | 6,439 | +1 |
| tg_cdc | 418,587 | 68,947 | +3 |
| tg_tr | 129,086 | 23,804 | -30 |
| tg_mimo | 781,519 | 96,677 | +7 |
| tg_srcmon | 61,036 | 8,291 | +17 |
| tg_foe | 69,866 | 10,067 | +74 |
| tg_cpr | 306,683 | 62,889 | +20 |
| tg_frm | 11,105 | 2,359 | +9 |
| tg_demap | 32,525 | 6,940 | +1 |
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

The tg_frm, tg_demap, tg_ingress, tg_foe and tg_srcmon layouts are from the RTL before the latest
changes to those units.

## Known issues

Tests that fail today stay in the regression and are listed in `dv/known_issues.list`, which the
regression reads, each with its reason. The main causes behind them are these.

- The full-size testbench build took 66 minutes on the shared machine under load, over its
  budget of 45. Its 76 minutes of CPU would take about 20 minutes on a quiet machine with 8
  cores (the translator's 9 minutes, then six compilers), but that has not been measured.
- The first full-size clean run (`make full-top`, `full_top`) does not reach frame lock. The
  equalizer converges, and the link then loses timing lock in SOURCE and starts again from
  TIMING. The two acceptance runs made at NS = 128 (`slips_01`, `q_qpsk_p0`) fail the same way,
  and the other 75 have not been run.
- `make lint` takes about 13 minutes on the shared machine under load. Its length is the
  Verilator run at NS = 128 (402 s of CPU), which runs Verilator's scheduling passes to find
  UNOPTFLAT loops, so it fits the 10-minute budget only where a core is free for it.
- Timing acquisition at +200 ppm on the 12 dB channel (`top_operating_pos`) fails. Before lock
  the acquisition frequency detector of tg_tr is biased by slot 0, which reuses the last pair of
  the vector before, and at NS = 8 it is mostly noise. Leaving slot 0 out and averaging over
  blocks of 64 slots pulls the clock frequency the right way and the frame locks, but the timing
  lock still drops in TRACK on this weak-tone channel, and the change costs the 16QAM mode change
  test two bit errors, so it is not in the design.
- The coarse frequency offset is removed ahead of the CD equalizer by tg_foe's pre-rotator, so
  the matched filter in the CD coefficients sees the signal near baseband. Every QPSK link from
  -5 to +5 GHz and at +-0.98 Rs/8 now locks with its BER and monitors within the margins of the
  model, and the 0 to 3 GHz drift passes. `top_freq_qpsk_m5000` and `top_freq_qpsk_m2500` still
  fail the exact pilot and header bit-error counts (one error over the model's none, and four
  header errors against three allowed). With `FOE_KAPPA` at 0 the correction is off and timing
  cannot hold at 4.18 GHz (`top_edge_qpsk_*_held`). The 16QAM channels at 17 dB now lock at every
  offset but slip and read about 2 dB low, as at 0 Hz. Nothing of this was run at NS = 128.
- DP-16QAM locks on clean channels with every bit right, but its monitors read SNR and Q 3 dB
  low against the model. At NS = 8 the known symbols of X carry a DC line that the ingress DC
  removal takes out while the model keeps it. The 17 dB operating channels do not lock, and the
  17 dB offset channels lock but slip and read about 2 dB low. Cold acquisition at
  half-symbol DGD at 45 degrees (`top_los_cold`, `top_los_dgd`) and the warm restart after a loss
  of signal (`top_los_warm`) fail. The warm restart fails because tg_ingress applies GSOP results
  from the noise during the loss and because tg_tr's own hold mutes the proportional path.
- MUCMA leaves Y on a mixture of sources for some seeds (`mimo_ns8_seed2`, `mimo_ns8_seed6`).
- The sweep cases of the acceptance subset end in source loss because timing lock keeps
  dropping. tg_tr's lock detector takes its contrast on |I| + |Q|, which a polarization rotation
  ahead of the receiver shrinks from 21% of the symbol-instant level to 1% at 53 degrees and turns
  negative at 45. A 53-degree rotation alone, with no DGD, PDL or offset, makes tr_lock drop
  within 10 cycles of every entry into EQUALIZE at NS = 8, while 60 ps of DGD or a 1 GHz offset
  alone reach TRACK. On the test pulse a contrast on |I|^2 + |Q|^2 stays at 5% of the power
  whatever the rotation. A lock detector on squared magnitudes was built and tried, but it made
  four passing tests fail (`top_timing_loss`, `top_mode_change`, `top_imp_combined`,
  `top_cd_bank_swap`) and did not lock the 16QAM operating channels, so it is not in the design.
- No bit-true model of the whole block exists (there is no sequencer model), so no acceptance run
  can compare the design with it symbol for symbol, and every acceptance run fails that check.
- The Python steps of the full-size acceptance runs are a large part of their budget: at
  NS = 128 the channel generator took 332 s and 3.9 GB for one 70,000-cycle run on the loaded
  machine, and the generator and the model each took about 12 s for 6,000 cycles. Scaled by the
  cycles, the 77 runs need roughly 5 to 9 core-hours of Python before any simulation.
- At NS = 8 a gradient block holds one lane per polarization, so a fixed step adapts 16 times
  slower than at NS = 128. With clamped steps the equalizer now locks at cycle 33,508 of the
  60,000 (`top_step_adapt` passes), which leaves little margin.
- The interface gives no way to corrupt a coefficient's parity from the ports (`top_cd_parity`).
- Timing at full size: the whole missed the clock by 365 ps, in tg_foe from the input
  `cfg_coarse_avg_log2` into the coarse estimator's moving sums. That input is now registered, and
  tg_foe alone then misses by 282 ps from the input `seq_coarse_run` into the pre-rotator's word
  and by 42 ps from its rotator's lane phases into the derotators (`make synth-block
  DESIGN=tg_foe`). tg_tr misses by 73 ps at a unit
  input that feeds the detector, tg_srcmon by 68 ps in its 12 x 12 lag products, whose register
  inputs each drive some fifteen multipliers, tg_demap by 19 ps in the monitor's group sums, and
  tg_cdc by 38 ps in its spectrum adder tree and by up to 34 ps at the borders of its lane slices.
  tg_mimo and tg_cpr missed by 54 ps and 40 ps before their last fixes, which have not been
  measured again. tg_tr at NS = 8 misses by 61 ps in the lock threshold products (an earlier run
  of the same products met with 33 ps to spare).
- Layout has not been run for tg_cdc, tg_tr, tg_mimo and tg_cpr, and the synthesized netlist has
  not been simulated from X.
- The coverage target (90% of lines and branches, cover points) is not built, so CI does not run
  it.
- Deliberate test bug M16 survives: the reset value of the unwrap base in tg_cpr reaches only the
  first output vector after a reset or restart, which is flagged suspect and whose value the
  specification leaves open.
- The unit testbenches share their score, input files and port bit fields, but each still drives
  its own clock and reset, and the tg_ingress and tg_tr models repeat a few fixed-point helpers.
