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
                         re-packer taps       rotator     unwrap     slips
                                      |
                                  tg_srcmon (cross-correlation, MUCMA, Y restart)
 tg_seq: acquisition order, fallbacks, timeouts       tg_csr: APB4 registers, counters, events, irq
```

## Features

The status of each feature is kept in the known-issues list below.

- Four ADC lanes with per-lane deskew, DC removal, GSOP per polarization, clip counting and loss
  of signal.
- Overlap-save CD equalizer with a 1,024-point FFT per polarization, double-banked coefficients
  with parity and an atomic bank swap.
- Gardner timing recovery with a cubic Farrow interpolator and an elastic re-packer.
- 2x2 MIMO equalizer of 15 T/2 taps with CMA, tap centering, a source monitor and Y restart.
- Frequency estimation (spectral power ratio and fourth-power differential) and feedforward
  fourth-power phase estimation with a parallel unwrap.
- Header hunt per polarization, X/Y swap and conjugation, pilot quadrant and slip correction.
- Max-log LLRs, SNR, EVM and Q-factor monitors, AXI4-Stream output with a suspect flag.
- Acquisition sequencer with per-state timeouts, and an APB4 register block with sticky flags,
  counters and an event log.

## Using it

| command | what it does |
|---|---|
| `make lint` | Verilator -Wall and slang on tg_top at NS = 8 and NS = 128 |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make test` | the regression: unit testbenches, model checks and top-level tests (this is the test command CI runs) |
| `make unit-<unit> NS=8` | one unit testbench |
| `make synth` | full-size synthesis at NS = 128 with a timing estimate (outside CI) |

CI runs `.ci/run`, which installs the Python packages in `dv/requirements.txt` and runs `make lint`,
`make elab` and `make test`. The commands of the team's synthesis, simulation, layout and
equivalence tools are kept in [tools/](tools/README.rst).

The register map and the software view are in `doc/interface.rst` and `sw/tg_regs.h`.

## Measured results

Every figure below was measured at NS = 8 on one seed, unless a line says otherwise. The system
targets of the requirements (Q-factor, acquisition time, singularity sweep, phase steps, warm
restart) are specified at NS = 128 and have not been measured yet: see the known issues.

| result | figure | measured by |
|---|---|---|
| clean DP-QPSK channel (AWGN 20 dB), first beat | cycle 11,142 | `make top-test NS=8 TEST=clean SEED=1` |
| clean channel, payload | 340,200 bits, 0 errors, 0 suspect beats after lock | `make top-test NS=8 TEST=clean SEED=1` |
| operating channel at -200 ppm (12 dB, -1.5 GHz, 500 kHz per laser, random polarization, 200 ps/nm), payload | 315,012 bits, BER 9.0e-4 against 8.4e-4 for the double-precision model on the same stimulus | `make top-test NS=8 TEST=operating_neg SEED=1` |
| backpressure inside the tready contract | 576,072 bits, 0 errors, 0 dropped beats | `make top-test NS=8 TEST=backpressure_in SEED=1` |
| backpressure outside the contract | 4,510 beats dropped and counted, 137 superframes cut, each closed by a flagged tlast beat | `make top-test NS=8 TEST=backpressure_out SEED=1` |
| formal proofs (bank swap, sequencer progress, re-packer conservation) | 3 of 3 proved by k-induction | `make formal` |
| deliberate test bugs (mutants) | 26 of 30 killed by their unit test, 1 proved equivalent, 2 waived with a reason, 1 surviving (listed below) | `make mutants` |
| top-level simulation rate at NS = 8 | 6,631 cycles per second (40,000 cycles in 6.0 s) | `make top-test NS=8 TEST=clean SEED=1` |

Unit synthesis at NS = 8, slow corner, with the estimate of the layout (`make synth-units NS=8`):

| unit | cells | registers | worst slack (ps) |
|---|---|---|---|
| tg_ingress | 38,515 | 6,429 | +10 |
| tg_cdc | 418,587 | 68,947 | +3 |
| tg_tr | 136,049 | 24,204 | -210 |
| tg_mimo | 756,469 | 96,148 | -30 |
| tg_srcmon | 63,313 | 8,659 | +17 |
| tg_foe | 69,313 | 10,027 | +17 |
| tg_cpr | 856,116 | 148,768 | -426 |
| tg_frm | 11,252 | 2,323 | +21 |
| tg_demap | 32,221 | 6,718 | +16 |
| tg_seq | 595 | 72 | +235 |
| tg_csr | 14,570 | 3,844 | +1 |

Layout of single units at NS = 8 (`make pnr DESIGN=<unit> NS=8`). Every net is routed with no
router violation, and the routed netlist is proved equal to the RTL in every run.

| unit | setup WC (ps) | hold WC (ps) | setup BC (ps) | hold BC (ps) |
|---|---|---|---|---|
| tg_seq | +484.6 | +57.1 | +740.5 | +18.8 |
| tg_frm | +356.3 | +69.5 | +931.9 | +16.6 |
| tg_csr | +222.9 | +49.8 | +532.2 | -3.7 |
| tg_demap | +23.2 | +84.7 | +716.2 | +17.6 |
| tg_ingress | +28.7 | +90.6 | +653.1 | +16.0 |
| tg_foe | +8.1 | +87.3 | +704.5 | +15.8 |
| tg_srcmon | -14.0 | +81.3 | +692.3 | +16.5 |

## Known issues

Tests that fail today stay in the regression and are listed in `dv/known_issues.list`, which the
regression reads. Each line below gives one issue and its reason.

- `top_operating_pos` (12 dB, +1.5 GHz, 500 kHz per laser, random polarization, +200 ppm) fails with
  no beat out. Timing recovery locks on a 12 dB channel in its own testbench (`noise_12db`), but here
  its lock keeps dropping after the sequencer has moved on to the equalizer, so the equalizer never
  acquires. The cause is not found yet. The same channel at -200 ppm passes, though the sequencer
  falls back to a new coarse estimate several times after the first lock (62 suspect beats, 4 cut
  superframes).
- The system targets at NS = 128 are not measured: Q-factor against the double-precision model for
  DP-16QAM at 17 dB and DP-QPSK at 12 dB, cold acquisition on 16 seeds, the 40-case singularity sweep,
  200 phase steps, and the warm restart after a loss of signal. The full-size testbench build did not
  finish within an hour, so the simulation rate at NS = 128 is not measured either.
- DP-16QAM, offsets beyond the fine estimator's range (the coarse estimator and its kappa at the top
  level), DGD, PDL, hybrid angle error, source loss, slips and the corner cases of the requirements have
  unit tests only, and no top-level test yet.
- Timing is not met everywhere. Unit synthesis at NS = 8 misses the clock in tg_tr (-210 ps), tg_cpr
  (-426 ps) and tg_mimo (-30 ps), and tg_top at NS = 8 misses by 110 ps in tg_mimo's FIR adder tree.
  After layout, tg_srcmon misses setup by 14 ps at the slow corner and tg_csr misses hold by 3.7 ps at
  the fast corner. The failing paths start at unit inputs that feed a product or a wide compare
  without a register, and are listed in the implementation document. This is the first measurement.
- Layout has not been run for tg_cdc, tg_tr, tg_mimo and tg_cpr, and full-size synthesis (`make synth`)
  has not been run. tg_cdc at NS = 8 is about 419,000 cells, tg_mimo 756,000 and tg_cpr 856,000, far
  above the 40,000 cells that a unit layout is meant to take.
- The synthesized netlist has not been simulated (one top-level test from X) yet.
- The coverage target (90% of lines and branches, cover points) is not built, so CI does not run it.
- `mimo_ns8_seed2`: MUCMA leaves the Y output on a mixture of sources for some seeds.
- `foe_ns8_seed2`: in 16QAM without pilots near -0.11 Rs the fine loop claims lock once during pull-in
  and drops it.
- At NS = 8 the X training header is four equal symbols (the first 13 outputs of the LFSR from its seed
  are zero), so the hunt can lock one symbol early after a data symbol that matches. The NS = 8 tests
  set four lock hits. At NS = 128 the header has no near match.
- Synthesis reads of a vector past its end (x in simulation, any value in the netlist) remain in
  tg_ingress, tg_tr, tg_frm, tg_seq and tg_csr (`make elab` warnings).
- tg_tr and tg_ingress have no bit-true model in the transaction model yet, and the model chain does
  not include tg_foe.
- tg_cpr with the blind phase search has not been simulated at NS = 128, and the Verilator lint of
  tg_top at NS = 128 takes about 20 minutes because of it.
- The bank-swap proof covers the coefficient store with a modelled block boundary, not the whole of
  tg_cdc. The sequencer's cycle bound is derived from two proofs, not proven directly.
- A timing-lock gain is visible only through the sequencer state-change event, not as its own event.
- GSOP takes about 8,200 cycles to settle with the default window at NS = 8.
- Deliberate test bug M16 survives: the reset value of the unwrap base in tg_cpr reaches only the first
  output vector after a reset or restart, which is flagged suspect and whose value the specification
  leaves open.
- The unit testbenches repeat their clock, reset and port-packing scaffolding, and tg_cpr and tg_foe
  repeat the same rounding and saturation functions. They are not yet shared.
