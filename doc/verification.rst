Verification
============

The top-level testbench drives tg_top in Verilator from stimulus that a Python channel generator
writes for a seed and a channel description. The generator also writes the transmitted payload
and the CD coefficients, and a double-precision model of the receive chain runs on the same
stimulus, so every expected value comes from the generator or the model and none from the
design. Unit testbenches and the bit-true models are described with their units.

Channel generator
-----------------

``dv/py/channel.py`` builds both polarizations from the block's own framing (see
:doc:`/framing`) with a PRBS23 payload per polarization, seeded from the run's seed. The
transmitter starts at a random symbol of a superframe. The chain below runs on whole records in
double precision.

============================ ==========================================================================
Step                         Model
============================ ==========================================================================
pulse shaping                root-raised cosine, roll-off 0.1, two samples per symbol, unit energy
transmit laser               Wiener phase noise with the per-laser linewidth
fiber                        CD as exp(-j pi D L lambda^2 f^2 / c) with lambda = 1,550 nm, then a
                             rotation, DGD and PDL (a random unitary on each side, or a fixed angle),
                             or first-order PMD in the receiver's basis (case key ``pmd``)
ADC clock                    band-limited (Kaiser-windowed sinc) resampling, ADC sample k taken at
                             transmit sample k (1 + ppm 1e-6) plus a random phase
local oscillator             frequency offset and its own Wiener phase noise
noise                        complex AWGN at the stated SNR per symbol (Es/N0 after a matched filter)
hybrid                       Q' = Q cos(theta) + I sin(theta) for a hybrid angle error theta
ADC                          one common scale to the stated RMS (40 LSB by default), rounding, clipping
                             to 8 bits, and one idle cycle in every 1,024 (valid low, random data)
============================ ==========================================================================

The sample rate is 128 x 533.33 MHz = 68.27 GS/s, and the symbol rate half of it. A positive ppm
offset means a transmitter faster than the ADC, so each valid vector carries slightly more than
NS/2 symbols.

The CD coefficients for tg_cdc are the inverse CD response times the matched root-raised-cosine
filter (peak 1.0), taken at the 8·NS bins of tg_cdc's FFT in natural order (bin K at K f_s / 8·NS
below 4·NS, and at (K - 8·NS) f_s / 8·NS above), rounded to 14 bits with 1.0 = 4096. The
testbench writes them into the coefficient window as described in :doc:`/interface`.

A run folder holds the following files.

================== =========================================================================
File               Contents
================== =========================================================================
stimulus.bin       per cycle one valid byte, then NS bytes each of XI, XQ, YI and YQ
payload.bin        per superframe, data symbol and polarization, the symbol's bits (b0 in bit 0)
cd_coef.txt        8·NS lines of real and imaginary coefficient
channel.json       the channel as run, with the random choices filled in
stimulus.txt       NS, cycles, mode and payload sizes for the testbench
model.txt          the model's bit count, errors and Q-factor (cases with ``model`` set)
model_record/      the record that the model runs where the case sets ``model_events`` false
writes.txt         from the testbench: ``rst_n`` changes, completed register writes and the last
                   cycle, each with its cycle
beats.bin          from the testbench: per beat the cycle (64 bits), a flag byte (``tuser`` in bit
                   0, ``tlast`` in bit 1) and ``tdata``
dump.txt           from the testbench with ``+dump``: the vectors leaving tg_mimo, tg_foe and tg_cpr
bittrue.txt        from the bit-true comparison: symbols compared, mismatches, first cycle
================== =========================================================================

Channel descriptions live in ``dv/tests/cases/`` as small JSON files written by
``make_cases.py`` beside them. A key such as ``ns128`` holds the overrides for that NS (for
example 10,000 ps/nm at NS = 128). Command-line options override the file.

Reference model
---------------

``dv/py/refchain.py`` runs the receive chain in double precision on a run folder and reports BER,
the Q-factor (from the BER and from the constellation's level means and deviations), rough lock
times, the frame position and the number of Y restarts. It runs the algorithms of the unit
specifications with the register reset values, so that a gap between the design and the model
is the design's fixed-point loss and not a difference of algorithm or setting. The table below
says what the model shares with the design.

======================= ====================================================================
Unit                    Same as the design
======================= ====================================================================
tg_foe pre-rotator      the coarse estimate ``kappa log10(P+/P-)`` over tg_cdc's default bins
                        and ``FOE_KAPPA``, and the split at Rs/64 between the word and the
                        fine term
tg_cdc                  overlap-save with tg_cdc's block sizes and the same quantized
                        coefficients
tg_tr                   the determinant detector: the four clock tones per vector (the pair
                        across the vector boundary included, scaled by 1/16 per slot), the
                        tone smoothers with the previous vector left out, ``Q`` and its
                        quadrature part normalized by the power-of-two shift of the smoothed
                        block magnitude at tg_tr's input level of 512 per component, and the
                        single-period term of the sum tone with its own power-of-two shift,
                        three vectors later; the PI loop per vector in tg_tr's units with the
                        gain shifts of ``TR_LOOP``, the loop delay of 27 vectors and the
                        tap-centroid term with the default weight of 16 while the equalizer
                        is locked; the lock on the coherence of ``Q`` above its tone floor,
                        held by the amplitude contrast, with its runs; and the half-symbol test
                        and step while the equalizer is not locked, with the smoothers negated
                        after a step
tg_mimo                 15 T/2 taps with the centre tap on the symbol sample and the three
                        centre starts (the spike of 4044/4096 and the two starts turned by
                        22.5 degrees), CMA against ``mimo_cfg_cma_r2`` and RDE against the
                        three rings of ``mimo_cfg_rde_r2`` chosen by the mid-radius
                        thresholds, gradients on NSYM/4 lanes per vector (the lane stepping
                        with the block in CMA and RDE), ``P`` blocks per update (16 at NS = 8,
                        8 at NS = 16 and 4 from NS = 32), the acquisition until the first lock
                        (CMA against ``Ra`` in 16QAM, again after a release before the settled
                        flag, and the ring error in the lock metric), the geared step for every
                        tap until the settled flag (the first lock in QPSK, a lock with the gear
                        run down in 16QAM), the per-tap step levels from that flag on with
                        their sign rule, clamp and bounds, the loop delay of 19
                        vectors from the last block of an update (17 with the fixed step), the
                        acquisition gear with its floor and its fall of one octave per 2,048
                        vectors of lock, the tap centroid every 16 vectors, the lock metric
                        with its hysteresis, and the window of 8,192 vectors for the first
                        lock with the retry from the next start at its end
tg_srcmon               the source-loss test on windows of 2^8 vectors (``|c(d)|^2`` above half
                        of ``Px Py`` at any lag, four windows in a row) and the Y reload of
                        equation (43), which also stands for tg_mimo's reload at the start of
                        MUCMA (see below)
tg_foe fine loop        the differential fourth power of QPSK-like pairs with tg_foe's ring
                        windows, the pilot lane in 16QAM once the frame is found, a gain of
                        2^-8 per vector, the loop delay of 26 vectors at NS = 8 (28 at 128),
                        the +-Rs/8 clamp, and a small coarse estimate as the start value
tg_cpr                  the fourth-power estimate and the blind phase search with 32 test
                        phases, both over ``2W + 1`` symbols with ``W = 8``, and the unwrap
tg_frm                  the flag of a data block from the known symbols around it, by the rule
                        of the tg_frm specification (three in a row must agree on its
                        quadrant), and the rotation by its own pilot
tg_demap                decisions, zero LLRs and monitors at the fixed nominal levels (229 and
                        687 for 16QAM, 512 for QPSK), with no gain correction
======================= ====================================================================

The model does not share the following:

* Every value is in double precision and no product is rounded. Only the timing loop keeps
  tg_tr's clamps (tones and detector terms at 32,767, the loop error, the proportional step of
  1/16 sample and the frequency word at +-2^14), because at NS = 128 its first normalization
  block holds no signal, so the shift is zero and the detector saturates for a few vectors. The
  integrator then stands up to about 150 ppm off, which only the rotation term pulls back.
* GSOP runs once over the whole record instead of every 2^k cycles on running estimates, and
  the DC removal is the leaky integrator of the tg_ingress specification on vector means.
* The coarse estimate averages the whole record instead of 64 blocks.
* The word transfer is applied as its end state from the start of a second pass, when the
  first pass ends with a fine term of Rs/64 or more (see below).
* There is no sequencer. Timing, the equalizer and the fine loop run from the first vector,
  with no restart or timeout. The one sequencer rule that the model follows is the move of the
  conjugation: when its frame hunt finds the frame conjugated, it runs the whole chain again
  with the signal conjugated after GSOP, ahead of the pre-rotator and the CD equalizer, as
  tg_ingress does once tg_seq has moved the conjugation. It does this once, and its rough lock
  times do not count the first pass. The timing loop's period starts at the channel's clock ratio
  instead of at zero, and the acquisition rotation term of tg_tr acts until the lock rises.
  tg_tr's lock gates the half-symbol test, and a fall of the lock holds the loop until it rises
  again, as tg_tr's own holdover does. Tap centering and MUCMA are not modelled.
* The timing loop takes a fixed number of NSYM slots per vector with the midpoint one sample
  after the symbol, so it has no re-packer, and its interpolator is the exact cubic at the exact
  fractional position.
* tg_mimo's reload of the Y filters at the start of MUCMA is not modelled on its own. In the
  top level it finds the taps at the centre spike at the first EQUALIZE after a cold start,
  where it changes nothing, and in Y_RESTART it falls on the vector of ``seq_y_restart``, which
  the model's reload after a source loss stands for. An EQUALIZE entered again before the first
  TRACK reloads the Y filters from adapted X taps, and the model has no such case.
* The lock metric and the gear move per block, without the pipeline delay of the design's
  metric. The model's reload after a source loss falls between two updates, so no update loses
  its Y half to it. The flags that choose the 16QAM error are read once per update
  instead of at block ``u + 8``, so around the first lock the model can take ``Ra`` for up to
  ``P + 8`` blocks more or fewer than the design. With no hold, every retry falls exactly 8,192
  blocks after the restart of the taps. With
  ``--mimo-step SHIFT MIN MAX`` the model runs other step settings, such as the clamped run of
  ``step_adapt``.
* The frame is found by correlating with the known header and pilots over the record, and a
  timing slip of a symbol or two is followed by a new search.

We ran the link tests below at NS = 8 with seed 1 (``make top-test NS=8 SEED=1 TEST=<test>``)
against the model as listed here, on the RTL with 16-block updates, the gear, the MUCMA start,
the stepped CMA lane and the first-lock window. Every one passed.

==================== ================ ============== ==========================================
Test                 Design BER       Model BER      Counted errors, allowed, SNR monitor
==================== ================ ============== ==========================================
freq_qpsk_0          2.68e-4          2.67e-4        151 of 358, 11.74 dB against 11.72 dB
freq_qam16_0         4.05e-3          3.14e-3        4,311 of 5,486, 16.37 dB against 16.54 dB
edge_qam16_pos_run   2.33e-3          2.14e-3        2,510 of 3,956, 16.81 dB against 16.87 dB
step_adapt           1.20e-4 clamped, 1.31e-4        66 of 197 clamped (equalizer lock at cycle
                     1.29e-4 adapting                10,760), 72 of 199 adapting
==================== ================ ============== ==========================================

On the same ``freq_qam16_0`` stimulus the model with four blocks per update had given a BER of
4.31e-3 and its equalizer lock near cycle 9,700, against 3.14e-3 and cycle 4,500 with
sixteen. On ``freq_qpsk_0`` the BER moved from 2.76e-4 to 2.67e-4.

Because the equalizer adapts as slowly as the design's, bits count from the later of the first
25% of the record and the point where the smoothed modulus error of both outputs stays within
30% of its end value, and never later than 60% of the record. It skips the bits of every block
that tg_frm would flag, as the scoreboard skips the flagged beat, and it still reports as suspect
blocks, per polarization, those whose pilot and closing symbol differ.

Before the model shared these settings it read up to 0.85 dB above the design on 16QAM at 17 dB.
It then had a fixed equalizer step with gradients on every symbol, started 16QAM with CMA, ran a
timing loop of about a quarter of the design's bandwidth (proportional only in 16QAM, with the
clock ratio of the channel), took the fine frequency from a 4,096-symbol average on both sides
of each symbol, and scaled the 16QAM decisions by a least-squares gain. Which of these made
most of the gap was not measured one by one.

With the shared settings, the 16QAM and QPSK link tests at NS = 8 gave the figures below
(``make top-test NS=8 SEED=1 TEST=<test>``, on the RTL of the main line at the commit "README: CI
run time"). The Q-factors are taken from the counted BER, the design's over its unflagged beats
after lock and the model's after its settling point, and the SNR is tg_demap's monitor against
the model's. The test's own margin adds three standard deviations and three errors to the BER of
a Q-factor 0.5 dB below the model's. The model here flags a block as tg_frm of that RTL does,
when its pilot and the next known symbol disagree. The last three rows ran against the model
before its timing loop took the centroid term and its gain at the nominal level, and were not
run again.

==================== ====== ============ ============ ======== ================ ===========
Test                 Result Q design     Q model      Gap      SNR design,      Slips,
                                                               model            model blocks
==================== ====== ============ ============ ======== ================ ===========
freq_qpsk_m5000      fail   ..           ..           ..       ..               ..
freq_qpsk_m2500      pass   11.14 dB     11.33 dB     -0.19 dB 12.17, 12.20 dB  14, 12
freq_qpsk_0          pass   10.78 dB     10.77 dB     +0.01 dB 11.65, 11.65 dB  64, 42
freq_qpsk_p2500      pass   11.37 dB     11.37 dB     0.00 dB  12.20, 12.19 dB  8, 12
freq_qpsk_p5000      pass   11.67 dB     11.31 dB     +0.36 dB 12.03, 12.18 dB  0, 13
freq_qam16_m5000     fail   8.34 dB      8.92 dB      -0.58 dB 16.28, 16.70 dB  515, 425
freq_qam16_m2500     pass   8.49 dB      9.04 dB      -0.55 dB 16.36, 16.75 dB  454, 362
freq_qam16_0         pass   7.90 dB      8.39 dB      -0.49 dB 15.92, 16.27 dB  876, 870
freq_qam16_p2500     pass   8.45 dB      8.98 dB      -0.53 dB 16.36, 16.77 dB  511, 398
freq_qam16_p5000     pass   8.76 dB      8.95 dB      -0.19 dB 16.54, 16.69 dB  425, 378
edge_qam16_pos_run   fail   8.33 dB      9.02 dB      -0.69 dB 16.23, 16.78 dB  505, 384
edge_qam16_neg_run   pass   8.46 dB      8.82 dB      -0.36 dB 16.27, 16.58 dB  495, 495
qam16_clean          pass   every bit    every bit    ..       23.44, 23.53 dB  0, 0
==================== ====== ============ ============ ======== ================ ===========

``freq_qpsk_m5000`` still reaches no frame lock (a known issue). The other QPSK tests read within
0.2 dB of the model or above it. 16QAM at 17 dB reads 0.5 to 0.6 dB below the model in the
Q-factor from the BER and 0.15 to 0.4 dB in SNR, and ``freq_qam16_m5000`` fails its BER margin
by 136 errors (4,675 against 4,539). ``freq_qam16_0``, ``_m2500`` and ``_p2500``, which failed
against the earlier model, now pass, two of them narrowly (4,144 against 4,151 at -2.5 GHz). The
other link tests run against the present model pass, with the monitors within 0.25 dB of it
(``imp_deskew``, ``swap_conj``, ``qam16_swap_conj``, ``header_bubble``, ``cd_bank_swap``,
``edge_qpsk_pos_run``), and ``imp_dgd``, which the earlier model missed by 0.5 dB in EVM before
its timing gain followed the S-curve, is within 0.06 dB. ``imp_rotation``, ``imp_pdl``,
``imp_combined``, ``imp_hybrid``, ``edge_qpsk_neg_run``, ``operating_pos`` and ``operating_neg``
passed against that earlier model and were not run again, and ``step_adapt`` still fails in its
clamped run. Because the model now runs the design's algorithms and
settings, the remaining 16QAM gap is the design's fixed-point loss or one of the differences
listed above, most likely in tg_mimo, where the earlier stage-by-stage runs placed it. It has not
been located further.

The DC removal is the leaky integrator of the tg_ingress specification in double precision.
Each lane's estimate follows the mean of every valid vector with a weight of 2^-10 (``ING_CFG``
at reset, a time constant of about 1,024 vectors), and each vector is corrected with the estimate
of the vectors before it. At NS = 8 this matters because the known symbols of X have a mean of
0.18 + 0.10j of the QPSK amplitude (the header opens with identical symbols and the 63 pilots are
a quarter of the symbols), so a channel without a frequency offset carries a DC line, and the
ingress removes it together with the part of the signal that lies in it. At NS = 128 the mean is
0.017 of the amplitude.

The word transfer moves any fine term beyond Rs/64 into the word until Rs/64 is left. When the
model's own fine term, averaged after the first quarter, stays at Rs/64 or more, it runs the
chain a second time with the end state of the transfer from the first sample and the fine loop
starting at Rs/64, where the design needs about 2^15 vectors per factor e of the residual beyond
Rs/64. In the test list this only happens in the held edge tests (``FOE_KAPPA`` 0 at 4.18 GHz),
where the whole offset stays ahead of the matched filter. The model is no reference for those
two tests, and the design does not settle either, as the tg_foe specification predicts, because
its fine loop only starts after timing lock.

Bit-true model
--------------

The bit-true transaction model in ``dv/model/`` is written from the unit documents alone and holds
one model per unit. Units whose pipeline advances only on valid vectors (tg_mimo, tg_cpr, tg_frm,
tg_demap and the loop of tg_tr) are modelled per vector, and the parts that run every cycle
(tg_ingress, the pre-rotator, tg_cdc, the re-packer of tg_tr and the coarse estimator, word and
estimator hold of tg_foe) per cycle. Every model takes NS as a parameter. Two compositions are
built from them:

* ``FrontModel`` runs tg_ingress, the pre-rotator, tg_cdc and tg_tr cycle by cycle from the ADC
  lanes, each unit taking what the unit before it showed after the previous clock edge. The
  pre-rotator's word comes in as an input, tg_foe's ``W`` of the same cycle.

* ``TopModel`` (``dv/model/tg_model_top.h``) is the whole block. It holds the register file as
  tg_csr keeps it (shadow and active copies, ``COMMIT``, ``CTRL``, ``CD_SWAP`` and the coefficient
  window), a model of tg_seq written from its document, ``FrontModel`` and every later unit, and
  clocks them all once per cycle. Every unit and tg_seq take what the units showed after the
  previous edge. tg_srcmon reads tg_mimo's output register in the cycle after each advance and
  hands its correlations to tg_mimo's next vector, a low ``src_ok`` is ORed into the flag of
  tg_mimo's vectors, frame lock and the pilot lanes reach tg_foe from tg_frm's latest step, and
  tg_demap takes the sequencer's ``out_enable`` and ``lock_down`` of the same cycle. A tap reset
  of tg_mimo and a restart of tg_cpr also act in a cycle without a vector, as their documents
  say, and a restart of tg_srcmon only with an advance.

A model check (``make mcheck-<unit> NS=8``, source in ``dv/mcheck/``) runs one unit in Verilator
beside its model on the same stimulus and compares every output vector and status port in every
cycle. The regression runs them as the ``model_`` entries. With seed 1 at NS = 8 they gave:

====================== ============================================================ =================
Check                  Stimulus                                                     Result
====================== ============================================================ =================
mcheck-ingress         hybrid angle and gain errors with DC offsets, GSOP window of pass
                       256 vectors, deskew set on a drained pipeline, bubbles,
                       conjugation and swap changed in traffic, a dead input, Q
                       lanes at zero, fixed scaling
mcheck-cdc             unit coefficients, random gains and a dispersion response    pass
mcheck-tr              raised-cosine QPSK at +-200 ppm with the idle cycle, noise,  pass
                       centroid term, freewheel, dead input, restart, starved
                       output (underflow), half-symbol DGD at 45 degrees with
                       bubbles, loop and lock settings changed in traffic, and
                       half-symbol jumps of the transmit clock
mcheck-tr              with ``ARGS=+tr_overflow_expected``: +200 ppm without the    pass
                       idle cycle over 48,000 cycles, so the re-packer overflows
mcheck-mimo            CMA and RDE, step size, per-tap steps, hold, centering, tap  pass
                       reset, Y restart, MUCMA and its start, saturation, the
                       register reset values, the fixed step at exponent 12
                       through the whole gear, with lock releases, commands and
                       centering shifts under lock, and a lock threshold that opens
                       past the first-lock window, with and without a taps reset
                       and held vectors, CMA and RDE swapped in traffic, and 16QAM
                       and QPSK acquisitions at an even split whose lock opens
                       only after retries from the two turned starts, with held
                       vectors and a taps reset in the QPSK run
mcheck-srcmon          independent and identical sources, a partial lag             pass
mcheck-foe             QPSK and 16QAM with pilots, bubbles, holds, a coarse rerun,  pass
                       a restart, bubbles of the pre-rotator's input, an estimate
                       below Rs/64 that starts the fine term, a fine term above
                       Rs/64 that the word takes over, the loop shift stepped
                       every 7 cycles under a running loop, the first fine vector
                       on live symbols, the coarse word in every cycle (loads,
                       estimator hold, transfers) and both lock outputs
mcheck-foe_prerotator  words across the whole range and at its limits, bubbles,     pass
                       suspect vectors, full-scale inputs, restarts and a reset in
                       traffic
mcheck-cpr             QPSK with windows of 0 or 3, 10 and 15, bubbles, restart,    pass
                       16QAM blind phase search with ``W = 12``, 16QAM with
                       ``W = 8`` and Y turned by 45 degrees over 8 symbols every 97
                       vectors, noise only
mcheck-frm             straight, swap and conjugation, late polarizations, slips,   pass
                       echoed headers, loss and relock, noise, known symbols
                       turned by a quarter alone and two in a row, and a hunt
                       threshold one difference short of the full count with the
                       header in lanes 1 to ``NSYM-1``
mcheck-demap           QPSK and 16QAM, backpressure, output enable, FIFO overflow,  pass
                       soft resets
====================== ============================================================ =================

The overflow run stands alone because the re-packer's fill bound is asserted in every other run.
mcheck-ingress found ``gsop_settled`` high from the first cycle after reset while ``cfg_gsop_en``
was 0, where the tg_ingress document sets it only when the first good GSOP result is applied, and
the design was corrected. The tg_tr model follows the determinant detector of the tg_tr document
(clock tones, smoothed references, normalization, half-symbol step, lock on the determinant),
and the tg_seq model has no detector hypothesis.

The models of tg_frm, tg_foe and the register file follow the latest unit documents: tg_frm holds
a block four steps and passes it unflagged only when the known symbol before it, its own and the
three after it agree on its quadrant and its alignment check trusts the frame, its
hunt checks the pilot before the header, its hunt table takes the best-scoring alignment of a vector and decides
``3 + log2(4 NSYM)`` steps after the vector, tg_foe's magnitude average takes only measured vectors and ``disagree`` needs
``fine_lock``, and ``CD_INJECT`` inverts the stored parity of the next accepted coefficient
write. mcheck-frm (39 checks) and mcheck-foe (28 checks) pass against the designs of those
documents with seed 1 at NS = 8, and mcheck-frm (47 checks) with seed 2 at NS = 16.

The tg_foe document leaves two points to the reader, which the model settles as follows. The
estimator hold clears the coarse estimator as a low ``seq_coarse_run`` does, but not the load
flag, because a run loads its estimate once. A load below Rs/64, which goes to the fine term and
leaves the word alone, starts the hold as a load into the word does. The design agrees on both.

In tg_ingress the delay of a lane has no stated switching point and the deskew history is
undefined after reset, so the check starts with zero delays and sets them on a drained pipeline.
The tg_ingress document does not give the cycle in which ``gsop_settled`` rises, only that it
rises when the first good result is applied, so the check accepts anything from the matrix stage
to the output of the first vector that used a GSOP matrix. The whole block needs the exact cycle,
because tg_seq leaves SETTLE on it and the one-cycle states that can follow decide which vectors
meet ``seq_hold``, ``seq_center_en`` and ``seq_mucma_en``. The model raises it as that vector
enters the matrix product, four cycles before the vector leaves, and the whole-block comparison
agrees with the design only with that choice. The tg_ingress document now states that cycle, and
mcheck-ingress passes at NS = 8 (seed 1) and NS = 16 (seed 2) on the design that follows it.

The tg_tr document gives the vector at which the loop error, the centroid registers, the gain
shifts, the lock products and comparisons and the power check are taken, but not the vector at
which the tone smoothers, the block sums and ``C`` sample ``seq_freewheel``, which vectors count
as live, when a new block magnitude reaches the shift ``s``, or which vector's half-symbol test a
lock decision counts. The model takes the smoother update of vector v when vector v + 20 arrives
and the normalization, the block sums and ``C`` when vector v + 24 arrives, each with
``seq_freewheel`` as it is then, and counts every vector from 0 as live. It normalizes with the
shift of ``M`` as it stood two vectors earlier, so that a block completed by vector v first
changes the shift of vector v + 3, and the decision made when vector n arrives counts the test
of vector n - 26. These choices are what the design does, and the document should state them.

Two points of the document are read the way the design does them. A completed block reaches
``M`` in the next vector even when ``seq_freewheel`` is high then ("``M`` takes a block in the
vector after its last one"). The model used to hold ``M`` there as well, and because the last
errors of a freewheel reach the loop after it ends, ``freewheel_over_dead`` parted from the
design at NS = 16 at that point. The document takes the level, the shift and the start of the
single-period term ``S`` "as for ``q_v``" and calls the level the lock detector's ``dn``, which
contradict each other in the design's timing. The design takes all three from ``M`` one vector
later than the shift of ``q`` and one vector earlier than ``dn``, so a block completed by vector
v first reaches ``S`` of vector v + 2, and with either reading of the document the check parts
from the design at the first block.

The check's ``config_change`` run changes the gain shifts, the centroid weight and the lock
levels at random under traffic. It fails when the gain shifts are taken one vector late.
``half_symbol_jumps`` moves the transmit clock by half a symbol three times, so that the loop
sits on the other zero of ``Q`` with timing lock up until the half-symbol test steps the NCO and
the smoothers are negated. The overflow run now uses +200 ppm without the idle cycle over four
times the usual length, because at +450 ppm the loop never locked and the re-packer never filled.

On the design of the tg_tr and tg_seq documents with the single-period term, ``make mcheck-tr
NS=8 SEED=1`` passes all 24 groups (three half-symbol steps in ``half_symbol_jumps`` and one in
``config_change``), the overflow run passes its 3 groups with 24 overflows in the model, and
``make mcheck-tr NS=16 SEED=2`` passes all 24. The whole-block comparison agrees with the design in
all 165,684 symbols of ``make bittrue-top NS=8 SEED=1 TEST=clean`` and in all 231,876 of
``TEST=escalation``, and the escalation test itself passes there (four Y restarts, the last with
MUCMA, then the cold start). On the design before these changes it failed, because timing lock
fell in SOURCE after the first Y restart and the HOLDOVER timeout sent the link cold first.

At NS = 16 mcheck-ingress, mcheck-foe, mcheck-foe_prerotator and mcheck-tr pass with seed 2.
The other model checks have not been run at NS = 16 and none at NS = 128.

Whole-block comparison
~~~~~~~~~~~~~~~~~~~~~~

``dv/accept/bittrue.cpp`` runs ``TopModel`` on a run folder that the testbench has played. The
testbench logs every change of ``rst_n``, every register write that completes, with its cycle, and
the last cycle it simulated (``writes.txt``), and every beat that transfers (``beats.bin``). The
model replays the same ADC records and writes. Because the datapath reset is registered once, its
units take their first vector in the cycle after the first cycle with ``rst_n`` high. The beats
are then compared in order, symbol by symbol: a symbol matches when its four LLRs are equal and
its beat's ``tlast`` and ``tuser`` are too. The result goes to ``bittrue.txt`` (``symbols``,
``mismatches``, ``first_cycle`` and the beat counts). With ``+dump`` the testbench also writes the
vectors that leave tg_mimo, tg_foe and tg_cpr (``dump.txt``), and the comparison then reports, per
stage, how many vectors differ and the first one that does. Only vectors that the model computes
from real data are compared.

The model replays ``rst_n``, ``SOFT_RST`` and ``m_axis_tready`` as the testbench drove them. The
datapath units and tg_seq take the registered datapath reset, and tg_demap takes ``SOFT_RST`` as
``CTRL`` holds it, one cycle earlier, because no new beat may leave once the bit is set. The
interface document gives that rule for the port but not the cycle in which tg_demap sees the bit,
and ``resets`` matches the design only with this choice. A run whose logs are missing or cannot
be read, or that changes a setting that a unit takes only while idle or in restart, stops the
comparison with an error and fails.

``make bittrue-top TEST=<test>`` plays a top-level test in a folder of its own with the dump and
then compares. It fails when the test fails or any symbol differs, and it compares in either case.
The regression runs it on the clean channel (``bittrue_clean``), on the escalation test
(``bittrue_escalation``) and on ``conj_cd``, where the sequencer moves the conjugation
(``bittrue_conj_cd``, 38,713 beats the same), at NS = 8, and every acceptance run has it as its ``bittrue`` step.

With seed 1 at NS = 8 (``make bittrue-top NS=8 SEED=1 TEST=<test>``) the model and the design
gave the same beats in every test below. In each of them tg_mimo and tg_foe also left the same
vectors as the model in every cycle.

===================== ============ =====================================================
Test                  Beats        Note
===================== ============ =====================================================
clean                 27,678       two cold starts before TRACK
resets                4,403        rst_n and SOFT_RST in traffic, a held beat, closing beats
operating_pos         43,606       the test itself fails (known issue)
operating_neg         37,196
qam16_clean           28,623       16QAM, the test fails on its monitors (known issue)
freq_qam16_0          47,410       16QAM with slips, the test fails (known issue)
edge_qam16_pos_run    43,882       the test fails (known issue)
swap_conj             27,363       the test fails on its monitors (known issue)
imp_combined          36,626
header_bubble         37,434
cd_bank_swap          17,418       coefficients written and swapped in traffic
backpressure_out      43,155       tready outside the contract, drops and closing beats
slip_data             13,418
slip_header           13,427
slip_last_block       13,418
frame_loss            16,980
frame_loss_header     16,980
frame_loss_drop       17,105
disagree              20,467
source_loss           19,199
timeout_coarse        23,154
timeout_rehunt        22,469
timeout_los_hold      14,623
timeout_y_restart     22,323
timing_loss           43,623
drift                 72,434
los_warm              8,036        the test fails (known issue)
freq_qpsk_0           22,147
freq_qpsk_p5000       45,583
freq_qam16_m5000      46,087       the test fails (known issue)
freq_qam16_m2500      45,142       the test fails (known issue)
edge_qam16_neg_run    35,692       the test fails (known issue)
qpsk_monitors         37,192       the test fails (known issue)
los_cold              8,036        the test fails (known issue)
los_dgd               18,684       the test fails (known issue)
backpressure_in       47,350
imp_rotation          37,261
imp_dgd               37,450
imp_pdl               37,198
imp_hybrid            37,450
freq_qpsk_m5000       46,402       the test fails (known issue)
freq_qam16_p5000      47,221       the test fails (known issue)
timeouts              0            no beat leaves in either
timeout_timing        0            no beat leaves in either
qam16_operating_neg   0            no beat leaves in either, the test fails (known issue)
qam16_operating_pos   0            no beat leaves in either, the test fails (known issue)
edge_qpsk_pos_held    0            no beat leaves in either, the test fails (known issue)
===================== ============ =====================================================

Three more tests differ in a few symbols, for reasons the documents leave open, while tg_mimo and
tg_foe match in every vector:

===================== ============ =====================================================
Test                  Differ       Reason
===================== ============ =====================================================
imp_deskew            2 of 165,306 ``ING_DESKEW`` is written right after reset, so the
                                   first vectors take samples from the deskew history,
                                   which the tg_ingress document leaves undefined after
                                   reset. The DC estimates and GSOP sums keep a trace of
                                   them, and tg_mimo's vectors differ by 1 LSB from the
                                   first one on.
qam16_swap_conj       5 of 171,360 the quadrant that tg_cpr's unwrap starts from after
                                   reset (see below). With the design's quarter turn on X
                                   the model gives every beat.
edge_qpsk_pos_run     12 of        as qam16_swap_conj, here a quarter turn on both
                      280,680      polarizations. Two beats, the first at cycle 30,865,
                                   carry ``tuser`` in the model and not in the design.
                                   With the design's quarter turns the model gives every
                                   beat.
===================== ============ =====================================================

At NS = 16 with seed 2 (``make bittrue-top NS=16 SEED=2 TEST=clean``) the 28,196 beats are
equal, and so is every vector that tg_mimo, tg_foe and tg_cpr leave. This needs the model's reset
values of ``MIMO_STEP`` to grow with NS as the interface specification gives them. With the
NS = 8 values, 13,165 of the 394,744 symbols of the same run differed, from the first beat on.

``make accept-ci`` gave the same beats in every run that sends any (acquire_01 and acquire_02,
slips_01, los_01 and sweep_01), and in the three sweep runs that never reach TRACK the model
takes the same sequencer path as the design. ``mode_change`` is not covered, because it changes
``MODE`` in traffic, and tg_cpr's output is undefined until its next restart after that.

The tg_seq document once read two ways on a fall of ``src_ok`` during SOURCE (``escalation``).
It now watches ``src_ok`` from COARSE on, as its fallback table did, and the model gives all
38,535 of the design's beats in that test.

The model and the design part in one place.

* tg_cpr's vectors differ from the dump until its first restart after real data. After reset
  its first unwrapped vector (input vector ``12 - V - L``) takes a window that reaches back into
  the first vectors from tg_mimo and tg_foe, whose pipelines are not reset and so hold undefined
  data. The quadrant that the unwrap starts from, and with it the phase of every later vector of
  tg_cpr, then depends on the state after power-up (a quarter or half turn on X in the runs
  above). tg_frm takes each block's quadrant from its pilot, so most beats are the same, but a
  derotation by a phase a quarter turn apart followed by tg_frm's quadrant rotation does not
  round exactly like the derotation alone, and in 16QAM a few LLRs move by one step
  (``qam16_swap_conj``).

The per-tap steps of tg_mimo are on with the register reset values (``mimo_cfg_step_min = 2``
below ``mimo_cfg_step_max = 12``), as the tg_mimo document says. With them off, the model's beats differ from the first one. The tg_seq
document does not order a lost lock, progress and a timeout that fall in one cycle. The model
takes them in that order, and no run so far has needed more than that.

Testbench
---------

``dv/tb/bench.h`` holds the clock loop and the port models, and ``dv/tb/tb_top.cpp`` the start-up,
register, reset and backpressure tests. The detection and recovery tests are in
``tests_recovery.h``, and the format, frequency and impairment tests in ``tests_link.h``. Each
test runs its own channel case ``dv/tests/cases/<test>.json``, which may name the testbench test
(``bench``) and ask for the double-precision model (``model``). ``apb.h`` is an APB4 master that checks
``pslverr`` on every transfer, ``axis.h`` the tready patterns and a monitor that checks a
presented beat stays unchanged until it transfers, ``scoreboard.h`` the superframe and payload
checks, ``stimulus.h`` the run folder and ``registers.h`` the register map as the interface
specification gives it. Every run starts from random initial state (``+verilator+rand+reset+2``)
and with assertions on, and stops at a cycle watchdog.

Each cycle drives the next ADC vector and tready, samples the ports before the rising edge and
then clocks. The ADC stream runs from the first cycle, including through resets. The start-up
sequence writes ``MODE`` and ``COMMIT``, the 8·NS coefficient words, ``CD_SWAP``, polls
``STATUS.SWAP_PENDING`` and sets ``CTRL.ENABLE``.

The scoreboard cuts the stream into superframes at ``tlast``. A superframe of 63 beats is complete
and one of fewer beats must end with a beat that has ``tlast`` and ``tuser`` set. Beat j of a
superframe is frame block j + 1. The first superframe is matched against every transmitted one,
and each later one against a window of four after the last match, or against all of them again
after a gap (a frame loss, say). A superframe that matches none with fewer than 10% bit errors is
counted as unaligned, which fails the test. Bits are recovered from the
LLR signs (a zero LLR counts as an error) and compared on every beat without ``tuser``. Every beat
is also checked for the QPSK ``tkeep`` pattern and for zero unkept bytes.

Placement of unflagged beats
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The superframe match leaves a gap where most beats of a superframe are flagged. Its few unflagged
bits (12 at NS = 8 for one QPSK beat) then match some transmitted superframe by chance, and a wrong
beat among them goes uncounted. The common checks of every top-level test therefore place each
unflagged beat of the run on its own, from the first beat to the last, with the rules below.

* A superframe (the beats from one ``tlast`` to the next) with at least 128 unflagged bits is an
  anchor when a search of the whole payload finds a transmitted superframe that these bits match
  with at most 10% wrong. Random bits pass this test with a probability of
  P(Bin(128, 1/2) <= 12) = 7.8e-23 per candidate, so even 2,000 candidates for each of 5,000
  superframes of a run leave a false anchor below 1e-15.
* An unflagged beat of an anchor must carry its block of the anchor's superframe.
* Any other unflagged beat is placed by time. The nearest anchor before it and the nearest after
  it, between the same two hard resets, each give the transmitted superframe of the beat's cycle
  at one block per ADC vector. The beat must carry its block of that superframe or of one on either
  side, which covers symbol jumps and clock offsets between the anchors.
* An unflagged beat with no anchor between the same two hard resets fails.

A beat carries its block when no more of its bits are wrong or zero than a per-beat bound k. On a
run with the double-precision model, k is the smallest count for which P(Bin(n, p) > k) is at
most 1e-4 divided by the number of unflagged beats of the run. Here n is the number of bits in a
beat and p is the model's bit error rate worsened to a Q-factor 0.5 dB lower, the margin of the
link tests. We use the binomial because noise errors of one beat are independent at these rates
and the bound must hold for every beat of the run at once. The model has no sequencer, so on a
run with a long event (the loss-of-signal acceptance run reads 0.5) its rate says nothing about
the link. A model rate above 1e-2 is therefore used only where it held over the record, on a
channel that is not clean (see below): the rate is at most 5e-2, and the rates of the earlier and
later halves of the model's counted superframes (``late_bits`` and ``late_bit_errors`` of its
result) differ by at most ten standard deviations of a binomial count at the whole record's rate.
The ten rather than five allow for the bursts of a noisy channel. A model that loses the link part
way reads about 0.5 over the rest and fails this. The 16QAM run at 17 dB with 3 dB of PDL on both
polarizations (``tr_pol_qam16_lin0_pdl3``) is such a channel: the model locks its equalizer at
cycle 4,024 and reads 1.77e-2 and 1.73e-2 over its two halves. Without a usable model, k is 0 when the
AWGN bit error rate of the channel's SNR is below 1e-9, which holds for every such run of the
suite (QPSK at 20 dB and more gives about 1e-23, 16QAM at 24 dB about 5e-13), so one wrong bit
fails. On any other channel a run with unflagged beats fails, because no bound can be set. The
wrong bits of all placed beats together must also stay within the link tests' allowance at the
same rate (none where k is 0 for want of a model).

A loss of signal with no receiver noise (``noise`` false) feeds the model zeros, and its equalizer,
which no sequencer holds, diverges there (BER 0.5 on los_warm_dgd_m018). A case can therefore set
``model_events`` false. The generator then writes a second record of the same channel and seed
with the events left out (``channel.py --no-events``), which equals the test's stimulus in every
vector outside the events, and the model's rate on it sets k and the allowance. The recovery tests
that require no wrong unflagged bit after the link has recovered take the same allowance, so on a
clean channel they still allow none.

A beat of random data passes with a probability of at most the number of candidates times
P(Bin(n, 1/2) <= k). At NS = 8 with k = 0 that is 2.4e-4 in an anchor and 1.5e-3 with six
candidates in QPSK (n = 12), 6e-8 and 3.6e-7 in 16QAM (n = 24), and below 1e-75 at NS = 128. On
the noisy NS = 8 links k is a few bits, where one beat tells little (0.44 at 3 of 12 bits with six
candidates), and the sum over all beats carries the check. Each run prints its anchors, bound and
this probability on its ``placement:`` lines. The mode change test places its beats with the
format of each transmitted superframe.

The test ``placement_selfcheck`` checks the placement itself on the beat log of a passing clean
run. It replays the log through a new scoreboard three times: as written, where every unflagged
beat must be placed, then with one LLR sign of one unflagged beat flipped, and with that beat
carrying the data of the beat before it. Each change must be caught at the beat's cycle, the last
one also with every other beat of its superframe flagged, so that the beat is placed by time. The
bench rewrites ``beats.bin`` in its own folder, so the test runs in another one:

.. code-block:: sh

   make top-test NS=8 SEED=1 TEST=clean
   mkdir -p build/top_ns8/selfcheck && cd build/top_ns8/selfcheck
   ../Vtg_top +test=placement_selfcheck +stim=../clean_s1 +beats=../clean_s1/beats.bin

The bound checker ``dv/sva/tg_top_checker.sv`` holds the port rules and the flag rule.

====================== ================================================================================
Assertion              Rule
====================== ================================================================================
a_reset_*              from the second cycle of ``rst_n`` low, tvalid, irq and pready are low
a_axis_*               a beat presented with tready low stays, with every field unchanged
a_flag_lock_down       a new beat is flagged if ``lock_down`` was high in any cycle since the last
                       beat was first presented in which tg_demap was in RUN or held a beat (the
                       tuser rule of tg_demap)
a_flag_out_enable      the same for ``out_enable`` low
a_apb_*                master phases and stable address and data, zero wait states (one for a
                       transfer set up during reset), prdata 0 on writes and refused transfers
====================== ================================================================================

Cover points: a stalled beat, a closing beat (tlast with tuser), a clean tlast, a lock drop
under a stalled beat and a refused APB transfer.

Tests
-----

The tests run at NS = 8 in CI (``TOP_TESTS``), in DP-QPSK.

=================== ==================================== ===============================================
Test                Stimulus                             Pass when
=================== ==================================== ===============================================
clean               20 dB SNR, no other impairment,      frame lock within 60,000 cycles, every payload
                    40,000 cycles                        bit recovered, tlast every 63 beats, no suspect
                                                         beat
operating_pos       12 dB, 1.5 GHz offset, 500 kHz per   frame lock within 60,000 cycles, errors below
                    laser, random polarization,          the margin below, at least half of the bits of
                    +200 ppm, 200 ps/nm, 60,000 cycles   complete superframes unflagged, no unflagged
                                                         beat while a lock is down, no fallback after
                                                         the first beat (no sequencer state change in
                                                         the event log, ``STATUS.SEQ_STATE`` at TRACK
                                                         in a poll every 32 cycles)
operating_neg       as above with -200 ppm and -1.5 GHz  as above
resets              20 dB, 250,000 cycles                see below
registers           no ADC traffic until the swap check  every reset value, access type and refusal
backpressure_in     20 dB, single tready low cycles      no drop (``CNT_DROP`` 0, ``STICKY.DROP`` 0),
                    64 to 95 cycles apart                no cut superframe, every bit recovered
backpressure_out    20 dB, tready low 24 of every 256    drops counted and flagged, cut superframes
                    cycles after lock                    closed with tlast and tuser
=================== ==================================== ===============================================

Checking ends with the stimulus, because ``s_adc_valid`` then stays low against the ADC contract
and the locks drop. The backpressure tests read ``CNT_DROP`` and ``STICKY`` right at the end of
the stimulus.

The BER margin of the operating tests is the BER of a Q-factor 0.5 dB below the model's (from its
BER), plus three standard deviations and three errors, over the bits the design delivered
unflagged. The scoreboard counts a bit as wrong when its LLR has the wrong sign or is zero, and
the model counts its bits the same way: it forms tg_demap's metrics at the nominal levels and
erases a bit whose metric lies within 2048 / ``llr_scale`` LSB of its threshold, at the scale the
test programs (32 at reset). At the reset scale the zone is 64 LSB, an eighth of the QPSK level,
and on the operating channel the model then counts 341 erasures beside 59 hard errors. At NS = 8 the overlap of tg_cdc is only 16 samples, which covers about 700 ps/nm with
this pulse, so the operating tests use 200 ps/nm there. At NS = 128 they use 10,000 ps/nm.

The resets test locks, waits 2,000 cycles and then takes three steps, each followed by a new lock:

#. ``rst_n`` low for 4 cycles in mid-traffic, released with an APB read of ``ID`` whose setup
   phase falls in reset and which must take exactly one wait state, then low for 4 cycles again
   and released with a read of ``ID`` whose setup phase is the first cycle after reset and which
   must take none. A valid ADC vector arrives in the first cycle after each release. ``CTRL`` must
   read 0.
#. ``SOFT_RST`` set for 64 cycles in mid-traffic and cleared, then ``CTRL`` and ``MODE`` read back
   unchanged in the next access, with a valid ADC vector as the reset ends.
#. ``SOFT_RST`` set while a beat is presented with tready low. The beat must stay unchanged for
   100 cycles, transfer when tready rises, be followed by no new beat while the bit is set and,
   if it was not a tlast beat, by a closing beat once the bit clears.

The registers test reads every register after reset against the interface specification,
writes all ones and all zeros to every RW register (CTRL excepted), checks that writes to RO and
RP registers and to every gap of the map are refused and change nothing, that W1C and WP registers
read 0, that byte strobes are honoured, and then checks the coefficient window: 28-bit read-back,
bits 31:28 ignored, a partial-strobe write refused, a write refused while ``SWAP_PENDING`` is
set, ``ACTIVE_BANK`` after the swap and a write accepted afterwards.

Detection and recovery tests
----------------------------

Each of these tests brings up the clean channel (20 dB SNR, DP-QPSK, no other impairment unless
the table says so), waits for TRACK and then meets one event that the channel generator places on
top of the channel. ``dv/py/events.py`` holds the events, and the case file lists them with a start
cycle and a length in transmit symbols. Because the length is in symbols, an event covers the same
stretch of signal at NS = 8 as at NS = 128 and lasts 16 times as many cycles at NS = 8. For
example the 5,333-cycle loss of signal of the acceptance target is 341,312 symbols, which is
85,328 cycles at NS = 8. Corrupted headers are counted in superframes instead, because tg_frm
counts hits and misses per superframe and a superframe lasts 64 cycles at any NS. The events
start at cycle 20,000, where the clean channel of seed 1 has been in TRACK for about 9,000
cycles (the loss of signal of los_dgd starts at 34,000, after the DGD steps).

========================= ==================================================================
Event                     Model
========================= ==================================================================
``phase_step``            one polarization multiplied by j from a chosen symbol of a data
                          block, of block 63 or of the header (lane NSYM/2) on
``frame_corrupt``         header symbols, and optionally pilots, of both polarizations
                          replaced by random QPSK symbols for a number of superframes
``symbol_drop``           one transmit symbol removed from both polarizations
``freq_step``,            extra local-oscillator frequency, as a step or a linear ramp
``freq_ramp``
``pol_transient``         the Y input replaced by the X input, with raised-cosine edges, so
                          both equalizer outputs see the X source
``clock_step``            ADC clock offset changed by a number of ppm for a while, then back
``dgd_change``            DGD at an angle switched on from a cycle, as a fractional delay
``pmd_sweep``             the principal state, DGD or PDL of ``pmd`` moved linearly to new
                          values over a number of symbols
``los``                   ADC codes replaced by the receiver noise alone (the channel's AWGN at
                          the same ADC scale)
``symbol_jump``           the transmitted stream advanced by a number of symbols between two ADC
                          samples, with the sampling phase and the carrier continuous
========================= ==================================================================

The testbench looks at the block only through its ports and registers. It alternates reads of
``STATUS`` with reads of the event FIFO, so ``STATUS`` is sampled at least every six cycles and
the log is drained as it fills. The sequencer path and the time spent in each state are taken
from the ``STATUS`` samples, because a flood of slip events can push other entries out of the
FIFO. A measured state length is therefore good to one sampling gap at each end, and a state
passes when it leaves within its timeout plus 16 cycles. The loss-of-signal tests take the order
of the states after LOS_HOLD from the event log instead. When timing lock is still up as the
signal returns, TIMING lasts one cycle, and a poll every six cycles misses it. Every
state-change entry names the state it leaves and the state it enters, so a lost entry breaks
the chain, and the check then fails. A read shows the unit outputs of the
cycle before its setup phase, and a beat that leaves in a cycle for which ``STATUS`` shows
``LOCK_DOWN`` must carry ``tuser``. A beat between two samples is checked
as well when both samples show the same state other than TRACK with ``LOCK_DOWN`` set.

At the event the counters are read and ``STICKY`` is cleared, and both are read again shortly
before the stimulus ends. Payload bits are checked by the scoreboard on unflagged beats. Where
the event itself corrupts unflagged data by design (random pilots that happen to agree, or the
Y output carrying X before the source loss is declared), bits are counted from the first
superframe that ends after the sequencer is back in TRACK, and every superframe from there on
must match a transmitted one. The placement of unflagged beats (see Testbench) still covers the
whole run, the stretch from the event to TRACK included. On the clean channel the model's BER is
zero, so the allowed error count is zero.

The register map has no tap read-back. Where a test asks for held taps it reads the centroid in
``MON_TR``, which tg_mimo computes from a snapshot of all four filters every 16 vectors, and
requires one value while the hold lasts. In the source-loss test the X polarization of every
complete superframe, flagged beats included, must match a transmitted superframe, which shows
that the X filters kept their taps.

Some tests set registers first. The source-loss and escalation tests shorten the tg_srcmon window
to 32 vectors (``SRC_CFG``), so that a loss is declared within about 160 cycles, and raise the
frame loss count to 15 misses, so that the source row and not the frame row answers the event.
The loss-of-signal tests raise the ``LOS_HOLD`` timeout to 4,096 units because 85,328 cycles
exceed its reset value of 65,536, and shorten the ``TIMING`` timeout to 64 units (4,096 cycles).
The determinant detector relocks on the channel that los_cold switches on during the loss, so
the warm restart there would succeed. That test therefore cuts the ``TIMING`` time to 2 units
(128 cycles) as ``LOS_HOLD`` begins and sets it back to 64 units in ``COLD``. tg_tr raises its lock
no sooner than 256 vectors after the freewheel ends, so the warm restart must time out, and the
cold start then acquires on the changed channel with the usual ``TIMING`` time. The timing-loss test raises
tg_mimo's lock threshold to 0xFFFF from the event until the first cold start. On a sliding clock
tg_mimo's metric, averaged over 16 blocks, crosses its threshold well before tg_tr's detector,
smoothed over 64 vectors, drops the timing lock, and the equalizer row would go cold at once.

Every case below runs at NS = 8 in DP-QPSK on seed 1. The path is the list of sequencer states
entered after the event up to the next TRACK.

===================== ========================================= ===========================================
Test                  Event                                     Checked
===================== ========================================= ===========================================
slip_data             quarter turn on X inside data block 21    no state change, exactly four suspect beats
                                                                (blocks 19 to 22), one slip counted, ``SLIP``
                                                                set, no frame loss, every bit
slip_last_block       quarter turn on Y inside block 63         as above, the suspect beats are blocks 61 to
                                                                63, the tlast beat last
slip_header           quarter turn on X at header lane NSYM/2   no state change, exactly three suspect beats
                                                                (blocks 62 and 63 before the header and block
                                                                1 after it) and no slip, every bit
frame_loss            header and pilots random for 6            path REHUNT TRACK within 4,096 cycles,
                      superframes                               ``MIMO_LOCK`` never low, one centroid value
                                                                in REHUNT, ``FRAME_LOSS`` and
                                                                ``FRAME_LOCK`` set, no cold start or
                                                                timeout, bits after recovery
frame_loss_header     headers random for 6 superframes          as above, and every bit of the run
frame_loss_drop       one symbol dropped                        as frame_loss
disagree              -1.25 GHz to +1.25 GHz step               first move PHASE, COARSE or REHUNT, COARSE
                                                                visited, carrier states only, no cold
                                                                start, ``DISAGREE`` or a fine-lock loss
drift                 0 to 3 GHz ramp over 240,000 symbols      no state change, no disagreement, no
                                                                suspect beat, every bit
source_loss           Y input taken by X for 800 symbols        first move Y_RESTART and only one, warm
                                                                states only, ``SRC_LOSS`` set, X bits right
                                                                on every beat, flagged ones included
escalation            Y input taken by X for 32,000 symbols,    four Y restarts (limit 3 plus the MUCMA
                      SOURCE time 512 cycles                    run) with no TRACK between them, then COLD
                                                                without a timeout, TRACK again
timing_loss           ADC clock -5,000 ppm for 262,144 symbols  HOLDOVER with no cold start before it,
                                                                HOLDOVER leaves to COLD after its 2,048
                                                                cycles, timeout logged, ``TIMING_LOSS`` and
                                                                ``TIMEOUT`` set, TRACK again
los_warm              loss of signal for 341,312 symbols        LOS_HOLD first, then TIMING, one centroid
                                                                value in LOS_HOLD, no cold start, TRACK
                                                                within 10,000 cycles of the signal's return,
                                                                ``LOS`` set, both LOS events
los_cold              as los_warm, with half-symbol DGD at 45   LOS_HOLD, then TIMING, which leaves to COLD
                      degrees switched on during the loss,      after 128 cycles, then a cold start, TRACK
                      TIMING time 128 cycles from LOS_HOLD to   again
                      the next COLD
los_dgd               DGD raised to half a symbol at 45         LOS_HOLD, then TIMING, TRACK again after
                      degrees in eight steps while tracking,    the detector mode retries
                      then the loss of signal
timeouts              one register setting per stage (below),   SETTLE, EQUALIZE, FINE, PHASE and HUNT each
                      1.5 GHz offset                            leave to COLD after exactly 1,024 cycles,
                                                                timeout logged with its state and counted
timeout_timing        ADC clock +5,000 ppm                      every TIMING attempt leaves to COLD after
                                                                1,024 cycles, no beat
timeout_coarse        step as in disagree, COARSE time 256      COARSE entered by the fallback leaves to
                      cycles                                    COLD after 256 cycles, TRACK again
timeout_rehunt        headers random for 40 superframes,        REHUNT leaves to COLD after 1,024 cycles,
                      REHUNT time 1,024 cycles                  TRACK again
timeout_los_hold      loss of signal for 16,000 symbols,        LOS_HOLD leaves to COLD after 1,024 cycles,
                      LOS_HOLD time 1,024 cycles                TRACK again
timeout_y_restart     as source_loss, Y_RESTART time 1,024      Y_RESTART leaves to COLD after 1,024
                      cycles, tg_mimo threshold 0 once it       cycles, TRACK again
                      starts
===================== ========================================= ===========================================

Every test also checks that each state it passes leaves within its timeout, that no beat leaves
unflagged while a lock is down, and the stream rules of the other top-level tests.

The timeouts test stops the sequencer (``ENABLE`` low), sets one register, commits and restarts
for each stage in turn: ``ING_LOS`` threshold 0xFFFF keeps ``los`` high in SETTLE, a tg_mimo lock
threshold of 0 keeps EQUALIZE unlocked, ``FOE_KAPPA`` 0 with a fine loop shift of 31 leaves the
1.5 GHz offset to a frozen fine loop in FINE, a tg_cpr threshold of 0xFFFF asks for a ratio above
2.4 in PHASE, and a hunt threshold of 255 keeps HUNT from a hit. TIMING and COARSE need their own
cases. A timing lock threshold of 0xFFFF does not stop the timing lock at 20 dB, so timeout_timing
uses a clock far outside the loop's range. The coarse estimate of a cold start is ready long
before COARSE (the estimator starts in TIMING and averages at most 64 blocks), so timeout_coarse
enters COARSE through a fallback, where the estimate restarts and needs 64 + 384 cycles.

Results at NS = 8 with seed 1. The times are wall-clock, including the channel generator, from
runs on the shared build machine under load, and the results are those of the latest regression.
The placement of unflagged beats (see Testbench) also covers the stretch between the event and
TRACK. Before tg_frm checked the alignment on its pilots it failed frame_loss (5 unflagged beats
turned by random pilots that agreed by chance), frame_loss_drop (7 beats of the stream shifted by
the dropped symbol) and escalation (X one symbol early in the first acquisition, 994 beats).
source_loss failed on one zero LLR of Y at cycle 20,124 and passes with the alignment check too.

===================== ======= ======== ===================================================================
Test                  Result  Time     Failure
===================== ======= ======== ===================================================================
slip_data             pass    20 s
slip_last_block       pass    17 s
slip_header           pass    22 s
frame_loss            pass    10 s
frame_loss_header     pass    24 s
frame_loss_drop       pass    9 s
disagree              pass    25 s
drift                 pass    114 s
source_loss           pass    13 s
escalation            pass    21 s
timing_loss           pass    84 s
los_warm              pass    112 s
los_cold              fail    162 s    no cold start acquires at half-symbol DGD
los_dgd               fail    232 s    tracking lost after the last DGD step, before the loss
timeouts              pass    43 s
timeout_timing        pass    23 s
timeout_coarse        pass    26 s
timeout_rehunt        pass    32 s
timeout_los_hold      fail    70 s     20 unflagged zero-LLR bit errors after TRACK (known issue)
timeout_y_restart     pass    28 s
===================== ======= ======== ===================================================================

In los_warm (``make top-test NS=8 TEST=los_warm``) the warm restart reaches TRACK 2,590 cycles
after the signal returns, with no cold start. The event log shows the path LOS_HOLD, TIMING,
EQUALIZE, HOLDOVER, EQUALIZE, SOURCE, FINE, PHASE, HUNT, TRACK. TIMING lasts one cycle, because
timing lock is up as LOS_HOLD ends, and the ``STATUS`` samples miss it together with FINE and
HUNT. Timing lock rises and falls on the receiver noise during the loss (a timing-lock-lost
event every few hundred cycles), and here it falls again 9 cycles into EQUALIZE, which costs a
HOLDOVER of 258 cycles. The warm restart needs two things. tg_ingress drops the GSOP
results taken from the receiver noise during the loss, so the warm restart starts from the
matrices of before it, and tg_tr unmutes its proportional path when the sequencer's freewheel
ends during its own hold, so the loop can pull the timing phase in again with the frequency held
at its mean.

The drift, timing-loss and loss-of-signal tests run 86,000 to 150,000 cycles each and stay out of
CI. They are listed as comments in the regression list and run with ``make top-test``.

Not covered yet: the acceptance set of 200 quarter-turn steps and its 95% target, NS = 128 runs
of these cases and 16QAM.

Framing tests
-------------

These tests move the transmitted symbol stream under a locked frame, or send a payload that
mimics the X header, and hold tg_frm to its rule that no unflagged data block may be decided a
quadrant or a symbol off. They run at NS = 8 in DP-QPSK on a clean 22 dB channel, except
frame_pilot_errors, with the ``Link`` helpers of the recovery tests.

=================== ============================================= ==========================================
Test                Stimulus                                      Checked
=================== ============================================= ==========================================
frame_jump_5,       the stream advances by 5, 66 or 131 symbols   path REHUNT TRACK within the relock bound,
frame_jump_66,      (``symbol_jump``) at cycle 20,000             ``FRAME_LOSS`` and ``FRAME_LOCK`` set, no
frame_jump_131                                                    cold start or timeout, every unflagged
                                                                  beat of the run right and placed
frame_clock_step    ADC clock -5,000 ppm for 8,000 symbols from   TRACK again at the end, every unflagged
                    cycle 20,000 (seed 4)                         beat of the run right and placed
frame_early_x       the last X data symbol of block 63 sent as    TRACK within the relock bound after every
                    bits 00 in every superframe, 14 jumps of 1    jump, X aligned and never one symbol early
                    to 18 symbols (none a multiple of 4), 1,500   in each of the 15 acquisitions, every
                    cycles apart from cycle 18,000, TRACK time    unflagged beat right and placed
                    512 cycles (seeds 1 and 2)
frame_pilot_errors  10 dB, 30,000 cycles, double-precision model  ``CNT_PILOT_ERR`` against the model's
                                                                  pilot errors and against the header count
=================== ============================================= ==========================================

Every unflagged beat of these runs is placed as described under Testbench, and on the clean
channel a placed beat must be right in every bit.

The relock bound adds four parts: the chain from the ADC to tg_frm (about 106 cycles at NS = 8
from the unit specifications, taken as 128), ``cfg_loss_misses + 1`` superframes for the loss,
``2 (cfg_lock_hits + 1)`` superframes for the hunt, and twice the hunt delay of 7 vectors and 16
cycles of ``STATUS`` sampling. The hunt is allowed twice its count because at NS = 8 a random
symbol beside the X header matches on one superframe in four and can restart the count (tg_frm
specification, Lock). With superframes of 65 cycles and the reset values that is 1,003 cycles.
frame_early_x shortens the TRACK time to 8 units so that the fallback counts clear between the
jumps and no frame loss escalates to a cold start.

A pilot is a QPSK symbol at the data level, so frame_pilot_errors takes its expected count from
the model, which decides every pilot in the quadrant that the known symbols on either side agree
on (``pilot_errors_by_neighbours`` of ``pilot_bits_by_neighbours``). ``CNT_PILOT_ERR`` must lie
between the lower 1e-4 tail of a binomial count at the model's rate and the count the link tests
allow at a Q-factor 0.5 dB below the model's. The header count gives a second figure without the
model. A header block is turned by its own symbol 0, so each of its other ``NSYM - 1`` symbols
carries its own errors and one more bit whenever symbol 0 is wrong, which puts the header rate
per bit at about ``2 (NSYM - 1) / NSYM`` times the pilot rate (1.5 at NS = 8, and the model reads
1.8 on this channel). Given the sum of both counts the pilot count is binomial whatever the error
rate, and it must not fall in the lower 1e-4 tail with the header rate taken as twice that
factor.

Results at NS = 8 (``make top-test NS=8 TEST=<test> SEED=<seed>``). Every test passes. Before
tg_frm checked the alignment on its pilots, each of them failed: the jumps left 2 to 4 unflagged
beats of no sent block, the clock step 2, the early X lock was taken in 10 of 15 acquisitions, and
``CNT_PILOT_ERR`` read 2.

=================== ============================================================================
Test                Seen
=================== ============================================================================
frame_jump_5        TRACK 315 cycles after the jump, no unflagged beat of no sent block
frame_jump_66       TRACK 295 cycles after the jump, no unflagged beat of no sent block
frame_jump_131      TRACK 283 cycles after the jump, no unflagged beat of no sent block
frame_clock_step    cold start after the step, no unflagged beat of no sent block (seed 4)
frame_early_x       X at its own header in 15 of 15 acquisitions on either seed, no unflagged
                    beat of no sent block
frame_pilot_errors  ``CNT_PILOT_ERR`` 129 of 55,692 bits (2.32e-3) against 103 to 283 from the
                    model, ``CNT_HEADER_ERR`` 18 of 3,536 bits, over 221 superframes
=================== ============================================================================

On seed 1, acquisition 13 (TRACK at cycle 36,303) locks X one symbol early. Before tg_frm also
watched the lanes next to lane 0 that lock held for 17 superframes and let 11 wrong bits through
unflagged. Now the pilots found in lane 1 drop it before a superframe leaves (REHUNT at cycle
36,309), every beat in between is flagged, and X locks at its own header at cycle 36,687.

With the same checks on seed 1, jumps of 2, 130 and 254 symbols left no unflagged beat of wrong
data. The clock step left none on seeds 1 and 2 (and at +5,000 and -3,000 ppm on seed 1). On seed
3 two unflagged beats, just before the first lock fell, carried zero LLRs but no slipped data.

Timing at any polarization state
--------------------------------

tg_tr must acquire from cold and track at any polarization state with DGD up to half a symbol,
and the summed Gardner S-curve vanishes at half a symbol in every basis. These tests put the
channel's first-order PMD (case key ``pmd``) at the states where the single projections fail as
well and move it while the link tracks. They run on the clean 20 dB DP-QPSK channel at 0 ppm, and
a DGD of 0.5T is 14.65 ps at 34.13 GBd.

``pol_cold`` starts cold and requires TRACK within the lock limit of 60,000 cycles, TRACK held to
the end, every state left within its timeout, no unflagged beat while a lock is down and every
payload bit right. ``pol_track`` acquires, marks the link 256 cycles before the first
``pmd_sweep`` and then requires no sequencer move, no frame loss and no timing loss (by the log
and by ``STICKY``), no unflagged beat while a lock is down and every unflagged payload bit right
over the whole run. Both read ``MON_TR_FREQ`` and the tap centroid every 1,024 cycles and report
their range. The rotation cases acquire at 22.5 degrees and a quarter symbol, where the present
loop holds, and reach their DGD by tracking before the state turns. The warm restart runs the
``los_warm`` checks on a channel with the PMD fixed from the start.

==================== ========================================================= ==================================
Test                 Channel                                                   Bench
==================== ========================================================= ==================================
pol_cold_45          fast state linear at 45 degrees, 0.5T, 66,000 cycles      ``pol_cold``
pol_cold_67          linear at 67.5 degrees, 0.5T                              ``pol_cold``
pol_cold_circular    circular (ellipticity 45 degrees), 0.5T                   ``pol_cold``
pol_cold_45_pdl6     45 degrees, 0.5T, 6 dB PDL on the slow state              ``pol_cold``
pol_cold_45_pdl02    45 degrees, 0.5T, 0.2 dB PDL on the slow state            ``pol_cold``
pol_rotation_045     22.5 degrees and 0.25T, DGD to 0.45T over 40,000 symbols  ``pol_track``
                     from cycle 20,000, then the state turned to 112.5 degrees
                     over 180,000 symbols from cycle 32,000, 82,000 cycles
pol_rotation_050     as pol_rotation_045 with the DGD raised to 0.5T           ``pol_track``
pol_dgd_sweep        45 degrees, DGD from 0.30T to 0.45T over 120,000 symbols  ``pol_track``
                     from cycle 20,000, 60,000 cycles
pol_los_warm         45 degrees and 0.45T, loss of signal for 341,312 symbols  ``los_warm``
                     (85,328 cycles) from cycle 62,000, after the lock limit,
                     161,000 cycles
==================== ========================================================= ==================================

Results at NS = 8 with seed 1 (``make top-test NS=8 TEST=<test> SEED=1``) on the RTL of commit
9747749, before the determinant detector. They are not product figures.

==================== ====== =========================================================================
Test                 Result Seen
==================== ====== =========================================================================
pol_cold_45          fail   no TRACK in 65,500 cycles and 18 cold starts. Timing lock rises within
                            300 to 700 cycles of every TIMING entry and falls within 300 to 550
                            cycles of every EQUALIZE, and ``MON_TR_FREQ`` is pulled to 8,000 to
                            16,383 on a 0 ppm channel
pol_cold_67          fail   as pol_cold_45, 20 cold starts, ``MON_TR_FREQ`` up to 15,651
pol_cold_circular    fail   as pol_cold_45, 18 cold starts, ``MON_TR_FREQ`` up to 15,676
pol_cold_45_pdl6     fail   TRACK at 29,726 after an EQUALIZE of 18,330 cycles, then two PHASE
                            fallbacks, 216 slips and 940 unflagged bits wrong in 417,156 (878 zero
                            LLRs), where the weaker state's 14 dB would leave a few
pol_rotation_045     fail   TRACK holds through the DGD ramp, but unflagged bits go wrong from cycle
                            30,623 (0.45T), frame lock is found again through PHASE at 50 degrees,
                            and timing lock falls at 82 degrees (cycle 62,000), followed by 7 cold
                            starts without TRACK. 114 unflagged bits wrong, 107 of them zero LLRs
pol_rotation_050     fail   timing lock falls at about 0.47T during the DGD ramp (cycle 28,913),
                            before the rotation, then 19 cold starts without TRACK. No unflagged
                            bit wrong
pol_dgd_sweep        fail   TRACK held with no sequencer move and no suspect beat, but 19 unflagged
                            bits wrong (all zero LLRs) from about 0.38T (cycle 35,876) on, and
                            ``MON_TR_FREQ`` wanders from -1,993 to +4,625 while the centroid reads 0
pol_los_warm         fail   TRACK at 12,316 with unflagged errors before the loss. After the return
                            TIMING lasts one cycle, timing lock falls 38 cycles into EQUALIZE, and
                            HOLDOVER times out to COLD. TRACK 7,340 cycles after the return, but
                            through a cold start, and 35 unflagged bits wrong after it
==================== ====== =========================================================================

The pol_los_warm row above is from its first form, with the loss at cycle 20,000, which the
present cold starts do not always reach in time. On the determinant detector (tg_tr of commit
6763d3f with tg_ingress of 64ab5a7, merged at baa8520) the same tests gave the following.

==================== ====== =========================================================================
Test                 Result Seen
==================== ====== =========================================================================
pol_cold_45          pass   TRACK at 46,778 after one cold start (an EQUALIZE of 15,000 cycles and a
                            HUNT that failed), then held with every bit right
pol_cold_67          fail   TRACK at 12,430 and held, one zero LLR in 625,212 bits and no hard error
pol_cold_circular    fail   TRACK at 31,200 after an EQUALIZE of 20,000 cycles, held, one zero LLR
                            in 403,704 bits
pol_cold_45_pdl6     fail   no TRACK: timing locks at once, but EQUALIZE times out after 32,768
                            cycles and the second attempt is still in EQUALIZE at the end
pol_rotation_045     fail   TRACK held with no sequencer move through the DGD ramp and the rotation,
                            three zero LLRs in 818,748 bits and no hard error
pol_rotation_050     fail   as pol_rotation_045 with six zero LLRs
pol_dgd_sweep        pass   no sequencer move, every bit right, ``MON_TR_FREQ`` within -543 to +735
pol_los_warm         fail   the cold start does not reach TRACK by 60,000 cycles: timing locks at
                            once, but each time about 300 cycles into SOURCE, where tg_mimo's lock
                            brings in the centroid term and ends the half-symbol test, timing lock
                            falls, and HOLDOVER times out to COLD. After the loss the same happens
                            and no TRACK follows
los_warm             pass   TIMING now lasts 259 cycles, because a freewheel drops the lock, and
                            TRACK comes 2,782 cycles after the return
==================== ====== =========================================================================

The zero LLRs are erasures at the reset LLR scale of 32, whose zone is an eighth of the QPSK
level. The double-precision model is no reference at these states. With its former summed
Gardner loop it locked only near the end of pol_cold_67 and pol_rotation_050 and read a BER of
3.4e-2 and 5.1e-2. With the determinant loop its timing locks within the first 3,300 vectors of
pol_cold_45 (seed 1) and holds, but its equalizer locks only late in the record (the centroid
term first acts near vector 59,000), and the model reads a BER of 1.5e-1. Once the centroid
term acts, it pulls the sampling off the determinant's zero, and the ratio of the lock detector
falls from 0.83 to about 0.3, near the release level of 0.25. DGD and rotation are unitary, so the tests keep the zero-error rule
of the clean channel. The eight tests were run again on the tg_tr of commit 107abe6 (merged at
82f420f), which moves the half-symbol step behind the NCO update, with the same results, except
that pol_rotation_050 then showed five zero LLRs. Each failure is listed in the known issues with
its test.

With the determinant detector in the design (tg_tr of commit 396f41e, with the best-count hunt of
tg_frm and the balanced training seeds of commit c70ec47), the tests that had failed on zero LLRs
and the loss-of-signal tests gave the following (``make top-test NS=8 TEST=<test> SEED=1``,
NS = 8, not product figures). No unflagged bit was wrong or zero in any of them, and
pol_cold_circular sent no beat.

==================== ====== =========================================================================
Test                 Result Seen
==================== ====== =========================================================================
pol_cold_67          pass   TRACK at 13,010, 618,408 bits
pol_cold_circular    fail   timing locks 287 cycles into TIMING and holds, but EQUALIZE times out
                            after 32,768 cycles, and the conjugated attempt is still in EQUALIZE at
                            the end (it passed with the former training seeds, TRACK at 20,249)
pol_rotation_045     pass   no sequencer move, 817,236 bits
pol_rotation_050     pass   no sequencer move, 817,236 bits
pol_los_warm         pass   TRACK 2,588 cycles after the signal returned, no cold start
los_warm             pass   TRACK 2,638 cycles after the signal returned, no cold start
los_cold             pass   the warm TIMING leaves to COLD after 129 cycles, TRACK 12,406 cycles
                            after the signal returned, 289,164 bits
los_dgd              pass   TRACK 2,604 cycles after the signal returned
==================== ====== =========================================================================

Timing lock across polarization states
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``pol_timing`` bench starts cold on a static channel (0 ppm, no CD, no carrier offset or
linewidth) and judges timing acquisition on its own, apart from the later stages. The principal
states are set by the case key ``pmd`` (linear at an azimuth, or elliptic with an ellipticity),
and a drawn case also sends the signal through a random unitary of its own (``rotation`` random
with ``pol_seed``) ahead of the PMD. The bench programs the LLR scale of 128, as the link tests
do, so that the noisy cases can be placed against the double-precision model.

The tg_tr specification gives no acquisition time, so the bound is the TIMING time of the
interface specification (``SEQ_TIMEOUT1`` at reset, 16,384 cycles). A run passes when:

* every TIMING visit sees ``STATUS.TR_LOCK`` and is left within that time by the lock, which
  tg_seq takes once it has stood for 192 cycles, and not by a cold start;
* from the first timing lock to the end, every STATUS sample shows ``TR_LOCK``, no timing-loss
  event is logged and HOLDOVER is never entered. A cold start restarts tg_tr, so the samples from
  COLD to the next lock in TIMING and the loss event logged as COLD begins are left out, and the
  cold starts are counted;
* TRACK comes within the lock limit of 60,000 cycles and is held to the end, every state is left
  within its time, no beat leaves unflagged while a lock is down, and the common checks pass,
  with every unflagged beat placed against the sent payload.

The states were chosen around those that the rows above already hold (fast state linear at 45 and
67.5 degrees and circular at 0.5T, 45 degrees with 0.2 and 6 dB of PDL, the ``qam16_state_*``
rotations without DGD and the drawn link states), so that linear states at 0, 22.5, 45, 67.5 and
90 degrees, circular and elliptic states, DGD from 0 to 0.5T and PDL up to 3 dB each occur in at
least one new case. Every case runs 66,000 cycles.

================================== ======================================================== =======
Test                               Channel                                                  Model
================================== ======================================================== =======
tr_pol_lin0_dgd50                  QPSK 20 dB, linear at 0 degrees, 0.5T                    no
tr_pol_lin22_dgd50                 QPSK 20 dB, linear at 22.5 degrees, 0.5T                 no
tr_pol_lin90_dgd25                 QPSK 20 dB, linear at 90 degrees, 0.25T                  no
tr_pol_lin45_dgd10                 QPSK 20 dB, linear at 45 degrees, 0.1T                   no
tr_pol_lin45_dgd33                 QPSK 20 dB, linear at 45 degrees, T/3 (where the         no
                                   half-symbol test of tg_tr stops firing)
tr_pol_lin45_pdl3                  QPSK 20 dB, no DGD, 3 dB PDL on an axis at 45 degrees    no
tr_pol_lin45_dgd40_pdl3            QPSK 20 dB, linear at 45 degrees, 0.4T, 3 dB PDL         no
tr_pol_lin67_dgd50_pdl3            QPSK 20 dB, linear at 67.5 degrees, 0.5T, 3 dB PDL       no
tr_pol_circular_dgd25              QPSK 20 dB, circular, 0.25T                              no
tr_pol_elliptic_dgd50              QPSK 20 dB, azimuth 30 and ellipticity 20 degrees, 0.5T  no
tr_pol_drawn_dgd45                 QPSK 20 dB, drawn state (``pol_seed`` 7), then linear    no
                                   at 45 degrees and 0.45T
tr_pol_drawn_dgd20_pdl2            QPSK 20 dB, drawn state (``pol_seed`` 11), then linear   no
                                   at 10 degrees, 0.2T, 2 dB PDL
tr_pol_qpsk12_lin45_dgd50          QPSK 12 dB, linear at 45 degrees, 0.5T                   yes
tr_pol_qpsk16_circular_dgd40_pdl1  QPSK 16 dB, circular, 0.4T, 1 dB PDL                     yes
tr_pol_qam16_lin45_dgd50           16QAM 17 dB, linear at 45 degrees, 0.5T                  yes
tr_pol_qam16_lin22_dgd25           16QAM 17 dB, linear at 22.5 degrees, 0.25T               yes
tr_pol_qam16_lin0_dgd25_pdl3       16QAM 17 dB, linear at 0 degrees, 0.25T, 3 dB PDL        yes
tr_pol_qam16_lin0_pdl3             16QAM 17 dB, no DGD, 3 dB PDL on X and Y                 yes
================================== ======================================================== =======

Results at NS = 8 with seed 1 on the tree of "README: the two-core CI run and the regression
coverage of the present tree" (``python3 dv/regress.py --only top_tr_pol_``, the last row in a
run of its own). They are not product figures. The CPU time is that of the row with its
generator and model, in a build without coverage counters, on the shared machine. The 18 rows
take 252 s of CPU together, about 2 minutes of CI on two cores before the cost of the coverage
counters. The cycles count from reset, and TIMING begins at cycle 8,217 in every run, after the
GSOP settling of SETTLE.

================================== ====== ======= ======================================================
Test                               Result CPU     Seen
================================== ====== ======= ======================================================
tr_pol_lin0_dgd50                  pass   12.0 s  tr_lock 286 cycles into TIMING, TRACK at 12,305,
                                                  626,724 bits with no error
tr_pol_lin22_dgd50                 pass   11.4 s  286 cycles, TRACK at 13,329, no error
tr_pol_lin90_dgd25                 pass   11.1 s  286 cycles, TRACK at 11,985, no error
tr_pol_lin45_dgd10                 pass   11.6 s  342 cycles, TRACK at 11,921, no error
tr_pol_lin45_dgd33                 pass   11.1 s  286 cycles, TRACK at 24,221, no error
tr_pol_lin45_pdl3                  pass   11.6 s  286 cycles, TRACK at 12,049, no error
tr_pol_lin45_dgd40_pdl3            pass   11.2 s  286 cycles, TRACK at 25,181, no error
tr_pol_lin67_dgd50_pdl3            pass   12.0 s  286 cycles, TRACK at 13,525, no error
tr_pol_circular_dgd25              pass   11.9 s  286 cycles, TRACK at 11,985, no error
tr_pol_elliptic_dgd50              pass   12.0 s  286 cycles, TRACK at 14,743, no error
tr_pol_drawn_dgd45                 pass   11.1 s  286 cycles, TRACK at 16,533, no error
tr_pol_drawn_dgd20_pdl2            pass   11.4 s  286 cycles, TRACK at 13,393, no error
tr_pol_qpsk12_lin45_dgd50          pass   17.7 s  286 cycles, TRACK at 25,949, 276 of 460,572 bits
                                                  wrong (per-beat bound 3, model BER 5.9e-4)
tr_pol_qpsk16_circular_dgd40_pdl1  pass   16.8 s  286 cycles, TRACK at 32,933, 2 of 383,232 bits wrong
tr_pol_qam16_lin22_dgd25           pass   19.7 s  284 cycles, tg_mimo's lock falls in SOURCE and the
                                                  cold start locks timing again after 284 cycles,
                                                  TRACK at 24,046, 4,832 of 885,312 placed bits wrong
                                                  (bound 6, model BER 4.8e-3)
tr_pol_qam16_lin45_dgd50           fail   17.3 s  286 cycles and held, but EQUALIZE times out after
                                                  32,768 cycles, the second attempt is still in
                                                  EQUALIZE at the end, and no beat leaves. The
                                                  model's equalizer does not lock
tr_pol_qam16_lin0_dgd25_pdl3       fail   17.5 s  432 cycles and held, then as above (model BER 4.7e-2)
tr_pol_qam16_lin0_pdl3             pass   35 s    286 cycles and never lost, TRACK at 15,637 and
                                                  held to the end with the near hit of tg_frm's
                                                  header check (see below), no unflagged block a
                                                  quadrant off, every unflagged beat placed (bound
                                                  8, model BER 1.8e-2), 11,777 of 761,928 placed
                                                  bits wrong
================================== ====== ======= ======================================================

The 3 dB PDL of ``tr_pol_qam16_lin0_pdl3`` leaves Y at a lower SNR than X after the equalizer,
in the design and in the model alike (MON_SNR 14.8 dB over both). We read tg_cpr's input and output
at NS = 8 from ``make top-test NS=8 SEED=1 TEST=tr_pol_qam16_lin0_pdl3 ARGS=+dump``. A
double-precision search with the same window on tg_cpr's own input (``python3 dv/units/cpr/bps_top.py``) slips more often than the design (106 X and 490 Y
quarter-turn slips against 117 and 438) at the same BER, so the slips come with the Y SNR and not
from tg_cpr. tg_frm's rule replayed on both streams from cycle 16,000 (``python3
dv/units/frm/slips_top.py RUN``, with ``--double 8`` for the search) leaves no unflagged block a
quadrant off in either, and 88 (design) and 105 (double precision) unflagged block-polarizations
with more than a quarter of their bits wrong, which is the noise of the channel. The replay leaves
out tg_cpr's flag, with which the scoreboard counts 21 such blocks. The same script finds that
Y's header check (five differences of six inner-ring symbols, all of which had to hold at
``NS = 8``) missed on 20% of the superframes and X's on 4.4%, so four misses in a row, which drop
the lock, came about once in 800 superframes, and they did so at cycle 39,712. With the near hit of
the tg_frm document the replay counts 4.3% and 0.4% misses and at most three in a row, and the row
passes. The replay figures were taken before tg_frm's rule of five agreeing pilots, which leaves
tg_cpr's output as it was. This row and ``tr_pol_qam16_lin22_dgd25`` were run again on the
present tree, and the other rows of the table were not.

The checks were tried on a timing loss as well. The stimulus of ``timing_loss`` (a clock step of
-5,000 ppm at cycle 20,000) run with the ``pol_timing`` bench fails the TIMING check, the
timing-loss check and the held TRACK. The lock drops in HUNT at cycle 20,213, HOLDOVER follows, and
three TIMING visits run out without a lock.

Timing locked in every TIMING visit of every case, in 284 to 432 cycles, close to the 256 decisions
that the lock detector waits after a restart, and no case lost it afterwards other than through a
cold start. Across the 18 rows ``MON_TR_FREQ`` stayed within -4,716 to +5,511 and the tap centroid
within -1 to 0. Two failures are equalizer acquisitions of 16QAM behind DGD, where the
double-precision model does not converge either. The third, 16QAM with the weaker polarization at
14 dB, fails after TRACK on its slips and a frame loss, and not in timing. All three are listed in
the known issues. Probes of the same 16QAM channel (not in the regression) reach TRACK at cycle
18,715 at 0.25T with the principal states at 0 and at 45 degrees, and fail like
``tr_pol_qam16_lin45_dgd50`` at 0.4T and 45 degrees.

Inputs without a symbol clock, warm restart at half-symbol DGD, clip count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests use three keys of the channel generator. ``substitute`` replaces the ADC codes from a
cycle on by a CW tone per polarization or by Gaussian noise, ``clips`` places samples at -128 or
+127 in chosen vectors (limit values in the ignored idle-cycle data are moved one step inward
unless ``clip_keep_idle`` is set), and ``rotation_after_deg`` turns the field after the fiber's
DGD, with ``rotation_after_phase_deg`` as the phase of that rotation. For los_warm_dgd_m018 three
more keys apply. ``pulse`` set to ``raised_cosine`` sends the whole raised cosine and writes unit
CD coefficients (4096 + 0j), a ``los`` event with ``noise`` false puts 0 on every lane instead of
the receiver's noise, and ``registers`` names register values that the testbench writes and
commits after reset, before the mode and the coefficients. The loss starts at cycle 16,000,
because on this channel EQUALIZE lasts 3,000 to 6,000 cycles and the cold start reaches TRACK
between cycles 7,656 and 10,020 (seeds 1 to 3 and 12 to 29). At cycle 9,474 the loss had met 8
of these 21 seeds still in SOURCE or FINE.

``tr_no_clock`` requires that ``TR_LOCK`` is never set, that the sequencer never passes TIMING
and that one TIMING visit lasts its whole timeout. ``tr_noise_los`` requires no timing lock
before the signal returns, a LOS_HOLD that ends on the noise, every timing lock at least 256
vectors after the LOS_HOLD before it (a few vectors are allowed for the log stamp and the
registers on the way), no cold start and TRACK within 10,000 cycles of the return.
``los_warm_dgd`` requires TRACK at least 256 cycles before the loss, LOS_HOLD and then TIMING,
no COLD, no HOLDOVER and no timing lock lost after LOS_HOLD, and TRACK within 10,000 cycles of
the return and held. ``clip_count`` requires
``CNT_CLIP`` to step by the number of limit samples placed in each vector and to equal their sum,
and checks that the stimulus holds no other limit sample in a valid vector.

===================== ========================================================== ===============
Test                  Channel                                                    Bench
===================== ========================================================== ===============
tr_tone_<f>           one CW carrier at f (0.2, 0.45, 0.7 or 1.2 GHz) on both    ``tr_no_clock``
                      polarizations, 40 and 30 LSB, the ADC's rounding as the
                      only noise, 45,000 cycles
tr_tone_700_noise     as tr_tone_700 with 1 LSB of Gaussian noise                ``tr_no_clock``
tr_noise_los          loss of signal from cycle 20,000 for 32,000 symbols, with  ``tr_noise_los``
                      Gaussian noise of 40 LSB from 21,000 to 27,000
tr_tone_los           loss of signal from cycle 20,000 for 64,000 symbols, with  ``tr_noise_los``
                      the carrier of tr_tone_200 from 21,000 to 35,000 at the
                      signal's 40 LSB RMS per lane
tr_tone_los_noise     as tr_tone_los at 0.7 GHz with 1 LSB of Gaussian noise     ``tr_noise_los``
los_warm_dgd_<r>      0.45T of DGD with the transmitted polarizations at 45      ``los_warm_dgd``
                      degrees to its axes, rotation r after it (-0.37, 0 or
                      +0.37 rad, or 45 degrees - 0.37 rad for pmd_m037), loss
                      of signal from cycle 62,000 for 5,333 cycles (21,332
                      symbols at NS = 8, 341,312 at NS = 128)
los_warm_dgd_m018     DP-QPSK sent as whole raised cosines with unit CD          ``los_warm_dgd``
                      coefficients, 24 LSB RMS, sampling phase 0.6988 sample,
                      a rotation of 45 degrees (phase -0.957 degrees) onto the
                      DGD axes, 0.45T, then -10.4 degrees (phase 151.3
                      degrees), ``ING_CFG`` 0x1A, ``ING_LOS`` 0x000F0240, and 0
                      on every lane from cycle 16,000 for 14,204 symbols
                      (3,551 cycles), the model run without the loss
clip_count            loading of 20 LSB, 3, 5, 7 and 4 limit samples before      ``clip_count``
                      idle cycles 0, 1, 3 and 6, 6 and 4 at cycles 2,600 and
                      4,500
clip_count_idle       as clip_count with the limit values of the idle-cycle      ``clip_count``
                      data kept
===================== ========================================================== ===============

Results at NS = 8 (``make top-test NS=8 TEST=<test> SEED=<seed>``, seed 1 unless given), on the
RTL of the present tree. They are not product figures. Before tg_tr's lock test took a floor on
the tone magnitude, restarted its warm-up at every freewheel and held the mean frequency through
a loss of signal, tr_tone_200 and tr_tone_700 locked on the carrier, tr_noise_los locked 185
vectors after LOS_HOLD, the carrier rows locked on the carrier after LOS_HOLD, and the
los_warm_dgd rows other than m037 stayed in EQUALIZE for 14,642 to 28,462 cycles, because the
loop relocked half a symbol away from the held taps.

========================== ====== ====================================================================
Test                       Result Seen
========================== ====== ====================================================================
tr_tone_200                pass   no timing lock, the sequencer never past TIMING
tr_tone_450                pass   no timing lock in three TIMING visits
tr_tone_700                pass   no timing lock, the sequencer never past TIMING
tr_tone_1200               pass   no timing lock in three TIMING visits
tr_tone_700_noise          pass   no timing lock in three TIMING visits
tr_noise_los               pass   no lock on the noise, ``TR_LOCK`` 257 vectors after LOS_HOLD ends,
                                  TRACK 2,575 cycles after the return
tr_noise_los (seed 2)      pass   no lock on the noise, TRACK after the return
tr_tone_los                pass   no lock on the carrier, ``TR_LOCK`` 300 vectors after the second
                                  LOS_HOLD ends, TRACK 4,719 cycles after the return
tr_tone_los_noise          pass   as tr_tone_los, ``TR_LOCK`` 260 vectors after LOS_HOLD, TRACK 4,711
                                  cycles after the return
los_warm_dgd_m037          pass   TRACK 2,592 cycles after the return
los_warm_dgd_0             pass   TRACK 2,584 cycles after the return, EQUALIZE 213 cycles
los_warm_dgd_p037          pass   TRACK 2,586 cycles after the return
los_warm_dgd_pmd_m037      pass   TRACK 2,586 cycles after the return
los_warm_dgd_m018          pass   LOS_HOLD ends 25 cycles after the return, ``TR_LOCK`` 327 vectors
                                  later, a Y restart after the first SOURCE, TRACK 4,763 cycles
                                  after the return, no wrong bit (the model none either)
clip_count                 pass   ``CNT_CLIP`` steps by 3, 5, 7 and 4 before idle cycles and by 6
                                  and 4 elsewhere, 29 for 29 samples
clip_count_idle            pass   as clip_count, the two limit values of the idle-cycle data not
                                  counted
========================== ====== ====================================================================

Format, frequency and impairment tests
--------------------------------------

These tests take the block through DP-16QAM, the whole frequency range and the corner cases of
the requirements. They all run at NS = 8. The generator keeps the product's symbol rate of
34.13 GBd at every NS, so an offset in GHz is the same fraction of the symbol rate as in the
product (5 GHz is 0.146 Rs, and the fine estimator's edge Rs/8 is 4.27 GHz). Durations are in
cycles of NS = 8, where one cycle carries one block of four symbols per polarization.

Each case names one of the testbench tests in ``tests_link.h``. All of them start the same way:
hard reset, ``ING_DESKEW`` as the channel requires, any unit settings of the test, the start-up
sequence and the wait for the first beat. One superframe after the first beat the counters and
``STICKY`` are cleared. From then on ``STATUS`` is read every 1,024 cycles, and while
``FRM_LOCK`` is set ``MON_SNR_Q`` and ``MON_EVM`` are read and averaged (a monitor window of
2^8 data blocks closes about every 260 cycles, so each reading is a new window). The error
counters and ``STICKY`` are read 600 cycles before the stimulus ends.

Margins
~~~~~~~

The payload BER is held to the rule of the operating tests above, with erasures counted on both
sides. The tests program ``DEMAP_CFG.LLR_SCALE`` to 128 (case key ``llr_scale``), where the zone
is 16 LSB, so that the count stays close to the hard errors. At the reset value of 32 the zone
is 0.28 of the 16QAM level ``a``. The monitors are defined
exactly in the tg_demap specification, but no document states how closely they must follow the
channel, so we hold the mean of the readings within 0.5 dB of the model's value, which is the
Q-factor accuracy the requirements ask for. The model evaluates the same definitions on its own
data symbols at the equalizer's nominal levels (every data symbol, where tg_demap uses lanes 1 to
NSYM/2).

Header and pilot bit errors are random counts, and the model sees too few of them to take their
rate from its own count (it often sees none). Their bounds come instead from the Q-factor of the
model's known symbols, the mean of their folded components over the deviation, which the model
reports for the header (``header_q_db``, after the rotation by header symbol 0) and for the
pilots (``pilot_q_db``, each turned by the quadrant its two neighbors agree on, as tg_frm gives
it to tg_demap). As for the BER, that Q-factor is
lowered by 0.5 dB and turned into a probability with the Gaussian tail,
``p = erfc(Q / sqrt(2)) / 2``. A count of n trials, each wrong with probability p, is then allowed
up to the smallest k for which a binomial count exceeds k with a probability of at most 1e-4.

* A header bit is wrong with probability p. tg_frm turns a header block by the quadrant of its
  symbol 0, so a wrong symbol 0 (probability 2p per polarization and header) also turns the other
  NSYM - 1 symbols, one bit each. The bound is the 1 - 5e-5 quantile of the bits
  (4 NSYM per superframe) plus NSYM - 1 times the 1 - 5e-5 quantile of the symbols 0 (two per
  superframe at 2p).
* tg_frm gives tg_demap each pilot against the quadrant its two neighbors agree on, and the model
  counts the same way. A pilot bit is decided on a sign at the distance of a data bit from its
  threshold, so it is wrong with the larger of p and the same tail taken of the model's BER
  Q-factor (``q_ber_db``, lowered by the margin too), because in impaired channels the level
  Q-factor understates the tail (``imp_combined``: 25 pilot bit errors in the model where p gives
  12). The bound is the 1 - 1e-4 quantile of the pilot bits (252 per superframe).

For example, the model gives ``freq_qpsk_m2500`` a header Q-factor of 11.8 dB, so p is 1.1e-4
after the margin, and the 708 superframes of the measurement allow 20 header bit errors, against
4 seen (``make top-test NS=8 TEST=freq_qpsk_m2500``). A rate taken from the model's own count
would rest on one or two errors in 11,200 bits.

The clean tests need every payload bit right, no suspect beat after the first, frame lock held
from the first beat to the end (``FRM_LOCK`` at every reading, ``STICKY.FRAME_LOSS`` clear) and
no superframe cut, skipped or repeated. They also check ``STATUS.FRM_HYPOTHESIS`` against the
channel. The expected swap bit is the channel's, and the expected conjugation bit is 0, because
the sequencer moves a conjugation that tg_frm finds to tg_ingress before it tracks (tg_seq,
Hypotheses). The assertions of the bound checker, including the flag
rule, run in every test.

Channel generator and model additions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================== ==========================================================================
Case key           Effect
================== ==========================================================================
lane_skew          delay of XI, XQ, YI and YQ in whole samples, ahead of quantization
swap_xy            X and Y lanes exchanged
invert_q           XQ and YQ negated (conjugation)
header_gap_cycle   frame position chosen so that the idle cycle at or after this cycle cuts the
                   stream in the middle of a header
mode_switch        cycles after which the transmitter changes format at the next superframe
cd_alt_ps_nm       a second coefficient set for this dispersion, in ``cd_coef_alt.txt``
foe_kappa          ``FOE_KAPPA`` for the model's coarse estimate (the held edge tests set 0)
llr_scale          ``DEMAP_CFG.LLR_SCALE`` for the model's erasures (128 in every link test)
pmd                first-order PMD on the sampled field: the fast principal state by its angle
                   and ellipticity in degrees (``angle_deg``, ``ellipticity_deg``), the DGD in
                   symbols (``dgd_symbols``) and the PDL of the slow state (``pdl_db``)
payload_force      the payload bits of one data symbol position set in every superframe, given
                   by polarization, block, data symbol (-1 is the last) and bits
pol_seed           seed of the random polarization state alone, so that cases run with one
                   seed still differ in their state. The power of sent X left in received X
                   (``x_to_x_power``, ``|M11|^2`` of the two rotations) goes to ``channel.json``
================== ==========================================================================

The ``pmd`` element works in the receiver's basis, unlike the static rotation ahead of ``dgd_ps``.
A fast principal state at 45 degrees with half a symbol of DGD therefore leaves X and Y each with
half of each delayed copy, so the clock tones of both outputs and of their sum vanish, while the
diagonal projection (X + Y)/sqrt 2 keeps its full tone. At 67.5 degrees X and the diagonal keep
0.707 each with opposite signs, and with circular states (ellipticity 45 degrees) only the
circular projection (X + jY)/sqrt 2 keeps a tone. Each state projection is delayed by a
band-limited interpolator whose delay follows the sweep sample by sample, so the state can move
during a run.

The generator also writes ``link.txt`` for the testbench: the ``ING_DESKEW`` word that delays
every lane to the latest one, the swap and conjugation of the channel, the idle cycles that fall
within half a block of a header, the format of every superframe and the cycle at which each
format change enters the ADC.

In 16QAM the model converges with CMA over the first 10% of the record and then runs RDE on the
rings 0.2, 1.0 and 1.8 of unit energy. The fine frequency estimate uses only pairs of QPSK-like
symbols (``|y|^2`` below 0.6 or at least 1.4), and the phase comes from a blind phase search over 32
test phases across a quarter turn with a window of 17 symbols, unwrapped by quarter turns. The
data are scaled by a decision-directed gain before they are decided. The timing loop runs the
same way in both formats, with the centroid term while the equalizer is locked. The coarse frequency offset is removed
ahead of the CD equalizer as described under the reference model, in both formats. Both formats use a phase window of 17 symbols, as ``CPR_CFG`` does after
reset, and the model applies the same deskew as the testbench.

Test list
~~~~~~~~~

SNRs are per symbol, linewidths per laser, and "operating" is 500 kHz, a random polarization and
200 ps/nm over 60,000 cycles.

=================== ================================================ ====================================== ===========
Test                Channel                                          Checks                                 Margin
=================== ================================================ ====================================== ===========
qam16_clean         16QAM, 28 dB, 40,000 cycles                      clean checks, monitors                 exact, 0.5 dB
qam16_operating_pos 16QAM 17 dB operating, +1.5 GHz, +200 ppm        BER, monitors                          Q 0.5 dB
qam16_operating_neg 16QAM 17 dB operating, -1.5 GHz, -200 ppm        BER, monitors                          Q 0.5 dB
qpsk_monitors       QPSK 12 dB operating, -1.5 GHz, -200 ppm         BER, monitors                          Q 0.5 dB
freq_qpsk_*         QPSK 12 dB operating, 0 ppm, offsets -5, -2.5,   BER, monitors                          Q 0.5 dB
                    0, +2.5 and +5 GHz
freq_qam16_*        16QAM 17 dB operating, 0 ppm, the same offsets   BER, monitors                          Q 0.5 dB
qam16_state_*       16QAM 17 dB operating, 0 ppm, +1.5 GHz, a fixed   BER, monitors                          Q 0.5 dB
                    state instead of the random one: linear at 22.5,
                    40, 45 and 67.5 degrees, circular (45 degrees
                    with Y turned by 90 degrees) and elliptic (30
                    degrees, 60 degrees)
qpsk_state_45       QPSK 12 dB operating, 0 ppm, linear at 45         BER, monitors                          Q 0.5 dB
                    degrees
qam16_drawn_*       16QAM 17 dB operating, eight offsets from -4.6   BER, monitors                          Q 0.5 dB
                    to +4.8 GHz, three with +80, -80 and +60 ppm,
                    each in a random state of its own (``pol_seed``)
                    with ``|M11|^2`` from 0.005 to 1, three of them
                    at 0.43 to 0.54
qam16_drawn_26db_*  the same at 26 dB, -1.2 and +3.1 GHz, 0 ppm,       BER, monitors                          Q 0.5 dB
                    ``|M11|^2`` 0.48 and 0.53
qpsk_drawn_*        QPSK 12 dB operating, -3.8 GHz at -60 ppm and     BER, monitors                          Q 0.5 dB
                    +2.6 GHz at 0 ppm, ``|M11|^2`` 0.47 and 0.49
qam16_probe_[mp]*   16QAM 17 dB operating, -5, -4, -1.5, +1.5, +4    BER, monitors                          Q 0.5 dB
                    and +5 GHz at +200, -150, +50, -50, +120 and
                    -200 ppm, ``pol_seed`` 104 to 109 (``|M11|^2``
                    0.60, 0.12, 0.25, 0.78, 0.64 and 0.19)
qam16_probe_dgd*    16QAM 17 dB operating, DGD of 0.1 to 0.3T and    BER, monitors                          Q 0.5 dB
                    PDL of 1 or 2 dB between the two rotations,
                    ``pol_seed`` 110 to 113, -2 to +3 GHz, -100 to
                    +100 ppm
qpsk_probe_*        QPSK 12 dB operating, -4.5 GHz at +150 ppm and   BER, monitors                          Q 0.5 dB
                    +4.5 GHz at -150 ppm, ``|M11|^2`` 0.35 and 0.33
acquire_drawn_<n>   QPSK 12 dB operating, run with seed n (17 to     frame lock within 60,000 cycles, BER,  Q 0.5 dB
                    40), which draws the state, and an offset and    monitors
                    clock drawn across +-5 GHz and +-200 ppm
conj_cd             QPSK 20 dB, Q inverted, 200 ps/nm, 60,000 cycles  clean checks with the hypothesis,      exact, 0.5 dB
                                                                     monitors
edge_qpsk_*_held    QPSK 12 dB operating, +-0.98 Rs/8,                BER, monitors                          Q 0.5 dB
                    ``FOE_KAPPA`` 0 and ``FOE_DISAGREE`` 0xFFFF
                    (fine loop alone)
edge_*_run          QPSK 12 dB and 16QAM 17 dB operating,            BER, monitors                          Q 0.5 dB
                    +-0.98 Rs/8 with the coarse estimator at its
                    reset settings
imp_rotation        QPSK 14 dB, +0.5 GHz, rotation 30 degrees        BER, monitors                          Q 0.5 dB
imp_dgd             as above, 10 ps DGD at 22.5 degrees              BER, monitors                          Q 0.5 dB
imp_pdl             as above, 3 dB PDL at 22.5 degrees               BER, monitors                          Q 0.5 dB
imp_combined        as above, random rotations, 10 ps DGD, 3 dB PDL  BER, monitors                          Q 0.5 dB
imp_hybrid          as above, 10 degree hybrid angle error           BER, monitors                          Q 0.5 dB
imp_deskew          QPSK 20 dB, lanes skewed by 0, 3, 7 and 12       clean checks, monitors                 exact, 0.5 dB
                    samples, ``ING_DESKEW`` 12, 9, 5 and 0
swap_conj           QPSK 20 dB, X and Y swapped, Q inverted          clean checks with the hypothesis,      exact, 0.5 dB
                                                                     monitors
qam16_swap_conj     the same in 16QAM at 28 dB                       as above                               exact, 0.5 dB
header_bubble       QPSK 20 dB, +100 ppm, the idle cycle of cycle    an idle cycle cutting a header after   exact
                    30,719 in mid-header, 50,000 cycles              lock, clean checks
cd_bank_swap        QPSK 20 dB, 200 ps/nm, 50,000 cycles             coefficients of 150 and 200 ps/nm      exact
                                                                     swapped every 2,500 cycles under
                                                                     traffic, clean checks
cd_parity           QPSK 20 dB, 40,000 cycles                        a coefficient written with inverted    exact
                                                                     parity through ``CD_INJECT``, swapped
                                                                     in and out under traffic
step_adapt          QPSK 12 dB operating, -1.5 GHz, -200 ppm, run    BER of each run, outputs differ        Q 0.5 dB
                    twice: steps clamped (``MIMO_STEP`` 12, 12, 12)
                    and adapting (12, 2, 12)
mode_change         QPSK 24 dB, 65,000 cycles, 16QAM from the        recovery in each format, every         exact
                    superframe after cycle 25,000, QPSK again after  unflagged bit right
                    cycle 45,000
=================== ================================================ ====================================== ===========

The probe cases were each run once with ``make top-test NS=8 SEED=<n> TEST=<case>`` (seed 1,
and seed n for ``acquire_drawn_<n>``), and ten of them are rows of the regression. These are
NS = 8 figures, not product figures.

============================ ====== ================================================================
Case                         Result First beat (cycle) and cause of a failure
============================ ====== ================================================================
qam16_probe_m5000            pass   33,761, BER 3.9e-3 against the model's 4.6e-3
qam16_probe_m4000            fail   59,530 in the third cold attempt, no monitor reading. FINE
                                    times out in the first attempt and the conjugated second
                                    attempt cannot lock the equalizer
qam16_probe_m1500            fail   none. The model's equalizer locks only near cycle 49,800 (BER
                                    3.2e-2), so the case is not a row
qam16_probe_p1500            fail   18,522. A level step at tg_tr's input in TRACK, then one
                                    unflagged beat of no sent block at cycle 20,644 and the frame lost
qam16_probe_p4000            fail   22,490. tg_mimo's output 1.2 dB under the model's SNR in TRACK
qam16_probe_p5000            pass   19,101, BER 4.1e-3 against 3.6e-3
qam16_probe_dgd10_pdl1       fail   none. FINE times out, then as ``qam16_probe_m4000``
qam16_probe_dgd20_pdl2       fail   none. The model's equalizer locks near cycle 58,500, not a row
qam16_probe_dgd30_pdl1       pass   21,275, BER 6.4e-3 against 8.2e-3
qam16_probe_dgd30_pdl2       fail   none. The model's equalizer locks near cycle 58,600, not a row
qpsk_probe_m4500             pass   15,700, BER 1.6e-4 against 1.5e-4
qpsk_probe_p4500             pass   15,832, BER 1.3e-4 against 1.2e-4
acquire_drawn_17 to _40      pass   24 of 24 in the first cold attempt, 11,988 to 21,655
conj_cd                      pass   20,635 in the second attempt, after the sequencer moved the
                                    conjugation that tg_frm found in the first to tg_ingress
                                    (SNR monitor 16.72 dB against the model's 16.77 dB). Before
                                    the move the first attempt tracked with 400 ps/nm of CD left,
                                    1.8 dB under ``swap_conj``
============================ ====== ================================================================

On seed 2, ``qam16_probe_m5000``, ``_p5000`` and ``_dgd30_pdl1`` pass again, 0.3 to 0.4 dB
under the model's monitors, while ``qam16_probe_p4000`` reaches no frame lock and
``qam16_probe_p1500`` fails on seeds 2 and 3. Every passing 16QAM probe delivers 2 to 4 unflagged
blocks with more than a quarter of their bits wrong, which the tests count but do not fail on.
The failing rows and the weakness of the conjugated cold attempt are in the known-issues list.
The CD coefficients stay as loaded when the sequencer conjugates the signal, so every attempt
whose conjugation differs from the channel's sees twice the CD. The sequencer therefore keeps
the conjugation after an attempt whose equalizer locked and moves a conjugation that tg_frm finds
to tg_ingress (tg_seq, Hypotheses).

In ``cd_bank_swap`` each swap writes the other set into the inactive bank under traffic, requests
the swap and at once writes one more word, which must be refused, then polls ``SWAP_PENDING``.
``ACTIVE_BANK`` must toggle and the refused word must read back unchanged. ``CNT_PARITY`` and
``STICKY.PARITY`` must stay clear.

``cd_parity`` covers the parity half of that corner case from the interface specification
(Coefficient window, Parity injection). After frame lock it checks the arming rules of
``CD_INJECT`` (a write without ``pstrb[0]`` is ignored, a write of 0 disarms, a refused window
write with a partial strobe leaves it armed, the accepted write clears it), writes word
``4 NS + 3`` with inverted parity and the rest of the idle bank with the coefficients in use, and
waits 2,048 cycles, in which nothing may be reported. It then swaps the bank in and requires the
bank swap event and a parity event with the word's index exactly 5 stamps apart, one count of
``CNT_PARITY`` per CD block (the valid ADC vectors over six, within two), ``MON_PARITY``,
``STICKY.PARITY`` set again after a W1C clear, ``irq`` with only ``IRQ_EN.PARITY`` set, lost
events counted once the log is full, the sequencer in TRACK with frame lock and no lock bit moved.
Every beat from 1,024 cycles after the swap to the swap back must carry ``tuser``, and the
complete superframes among them must match a transmitted superframe with no wrong or zero LLR,
since the datapath uses the word as written. The test then loads the other bank, swaps back,
rewrites the word without the bit and swaps it in once more, and no parity error may be counted
after either swap. No beat may be suspect before the first swap or from 1,024 cycles after the
swap back.

``step_adapt`` plays one stimulus twice. The tg_mimo specification states the step rule but no
figure that adaptation must reach at the top level, so the test requires the model's margin in
both runs and different equalizer outputs (a hash of every beat), which shows that the steps
adapt at all. The equalizer lock cycle of each run is printed.

In ``mode_change`` ``MODE`` and ``COMMIT`` are written in the cycle at which the first symbol of
the new format enters the ADC. tg_demap drops the output for 2,047 cycles after a change of
``MODE`` (interface specification, "Shadowed configuration and commit"), so every unflagged beat
must be right in its own format. The superframes that end within 264 cycles of a commit are still
counted apart, and the placement of unflagged beats (see Testbench) excuses the beats of those
264 cycles. With ``+strict_commit`` (row ``mode_change_strict``) it excuses none. After a gap of
more than three superframes in the output the next superframe is searched for over the whole
stimulus. Each format must deliver a complete superframe within the lock limit of its change.

Open points in the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests follow the specification where it speaks. These points are left open, and the tests
take the reading given here:

* No monitor has an accuracy figure against the channel. We use 0.5 dB for SNR, Q-factor and EVM.
* 16QAM acquires with CMA against ``Ra`` until the first lock after a restart of the taps, and
  again while a lock released before the settled flag is down, and runs RDE otherwise, as the
  tg_mimo specification says. ``MODE`` switches tg_mimo, tg_foe,
  tg_cpr and tg_demap together, and no register setting changes that order.
* The coarse estimator cannot be held from the ports (``seq_freq_hold`` belongs to tg_seq). The
  held edge tests zero ``FOE_KAPPA`` instead and raise ``FOE_DISAGREE`` to its maximum. The whole
  offset then stays ahead of the matched filter, where the tg_foe specification says tg_tr loses
  its clock tone from about 0.1 Rs on, so these tests cannot pass as the chain is specified. At
  the top level the fine estimator only sees its edge when the pre-rotator leaves Rs/8, and no
  register setting does that.
* The interface specification says ``MIMO_STEP.STEP_MIN`` and ``STEP_MAX`` are not used yet,
  while the tg_mimo specification adapts the steps whenever the minimum is below the maximum,
  which the reset values (2 and 12) already are. We follow tg_mimo. Neither gives a figure that
  adaptation must reach at the top level.

Results
~~~~~~~

Every test above was run with seed 1 at NS = 8 on the shared build machine, and the times are
wall-clock including the generator and the model. Every row except ``mode_change`` (which has no
model) is from the run after the model took up the ingress DC removal, the pre-rotator, the
erasures of zero LLRs and the skipping of slip blocks, with the header and pilot bounds above
(``python3 dv/regress.py --only <test>``). The runs took two at a time and about 40 minutes in
all, most of it in the model and the generator. The two ``mode_change`` rows are from the whole
regression on the present tree. The failures are listed as known issues.

=================== ====== ===== ================================================================================================================
Test                Result Time  Seen
=================== ====== ===== ================================================================================================================
qam16_clean         pass   33 s  every bit right, SNR 23.38 dB against the model's 23.26 dB
qam16_operating_pos fail   ..    no frame lock, timing lock keeps dropping (TIMING to HOLDOVER), not rerun
qam16_operating_neg fail   ..    as qam16_operating_pos, not rerun
qpsk_monitors       pass   86 s  71 counted errors, 223 allowed, SNR 12.05 dB against the model's 11.96 dB
mode_change         pass   20 s  output dropped for 2,047 cycles after each commit, 0 errors in 786,240 bits, 6 beats excused
mode_change_strict  pass   21 s  no beat excused, 0 unflagged beats of no sent block, first new-format superframe 2,304 cycles after each commit
freq_qpsk_m5000     pass   140 s 90 counted errors, 375 allowed, 1 pilot bit error, 5 allowed
freq_qpsk_m2500     pass   145 s 115 counted errors, 357 allowed, 4 header bit errors, 20 allowed
freq_qpsk_0         pass   97 s  79 counted errors, 204 allowed, 8 header bit errors, 25 allowed
freq_qpsk_p2500     pass   113 s 85 counted errors, 246 allowed
freq_qpsk_p5000     pass   67 s  71 counted errors, 246 allowed
freq_qam16_m5000    pass   136 s 2,920 counted errors, 3,349 allowed, monitors 0.3 dB below the model
freq_qam16_m2500    fail   135 s 3,749 counted errors against 3,298 allowed, 446 slips against the model's 346
freq_qam16_0        pass   127 s 5,825 counted errors, 6,947 allowed, 7 pilot bit errors, monitors 0.2 dB below the model
freq_qam16_p2500    pass   121 s 3,008 counted errors, 3,390 allowed
freq_qam16_p5000    fail   53 s  4,415 counted errors against 3,467 allowed, monitors 0.6 dB below the model
edge_qpsk_pos_held  fail   151 s no frame lock, TIMING to HOLDOVER (coarse correction off), model BER 5.7e-2
edge_qpsk_neg_held  fail   149 s no frame lock, TIMING to HOLDOVER (coarse correction off), model BER 5.5e-2
edge_qpsk_pos_run   pass   106 s 59 counted errors, 241 allowed
edge_qpsk_neg_run   pass   109 s 67 counted errors, 244 allowed
edge_qam16_pos_run  fail   92 s  4,224 counted errors against 3,062 allowed, monitors 0.6 dB below the model
edge_qam16_neg_run  fail   79 s  3,998 counted errors against 2,523 allowed, monitors 0.7 dB below the model
imp_rotation        pass   102 s 2 counted errors, 21 allowed, monitors within 0.33 dB
imp_dgd             pass   99 s  11 counted errors, 54 allowed, monitors within 0.08 dB
imp_pdl             pass   96 s  67 counted errors, 248 allowed, monitors within 0.31 dB
imp_combined        fail   94 s  426 counted errors against 395 allowed, 209 slips against the model's 86
imp_hybrid          pass   100 s no error, monitors within 0.33 dB
imp_deskew          pass   88 s  every bit right, monitors within 0.24 dB
swap_conj           pass   58 s  every bit right, hypothesis right, monitors within 0.29 dB
qam16_swap_conj     pass   59 s  every bit right, hypothesis right, monitors within 0.21 dB
header_bubble       pass   38 s  frame lock held through the bubble, every bit right
cd_bank_swap        pass   37 s  six swaps, every bit right, frame lock held
cd_parity           pass   92 s  bank swap event at stamp 16,291 and parity event with index 35 at 16,296, 3,666 beats all flagged, every bit right
step_adapt          fail   55 s  the adapting run passes (71 counted errors, 223 allowed), the clamped run has 391
                                 against 144
=================== ====== ===== ================================================================================================================

``cd_parity`` ran on the RTL that adds ``CD_INJECT`` (``make top-test NS=8 SEED=1 TEST=cd_parity``).
The 16QAM and QPSK link tests were run again against the present double-precision model, and
their figures are in the section on that model.

Three tests that passed before fail against the model as it is now. ``imp_combined`` and
``step_adapt`` passed while the model counted the bits of its own slip blocks, which the
scoreboard skips in the design, and while it left a 1.5 GHz offset ahead of its matched filter.
On ``step_adapt`` the old model gave a Q-factor of 9.9 dB and allowed 493 errors in the clamped
run, where the model that follows the chain's order gives 11.0 dB. ``freq_qam16_m2500`` failed
on its pilot count before and now fails on its BER. Away from 0 Hz the 16QAM channels count 10% to
30% more slips in the design than slip blocks in the model, and the design's monitors stay 0.2
to 0.7 dB below the model's.

Beside the list, three channels were run once to narrow the slip failures: lane skews of 0, 2, 5
and 7 samples recover every bit (with the monitors 2.3 dB low, as in ``swap_conj``), the Y lanes alone 4 samples late fail like ``imp_deskew``,
and +100 ppm at a random frame position fails like ``header_bubble``. Of the 16QAM channels at 17 dB only
``freq_qam16_0`` reaches frame lock. With seed 2 it, and with seeds 2 and 3 the 16QAM operating
channel without a clock offset, keep losing timing lock as ``qam16_operating_neg`` does. Other seeds and NS = 128 were
not run.

At NS = 128 the clean channel was run first (``make full-top``, case ``clean_cd``, seed 1:
DP-QPSK at 20 dB with 10,000 ps/nm of CD, no offset, no clock error, no rotation, 70,000 cycles,
0.15% of the ADC samples clipped). Before tg_seq held the adaptive units through SETTLE and before
the equalizer's step defaults grew with NS, it never locked the frame and is listed as
``full_top``. The sequencer went through these states.

====== ========== ========== =================================================
Cycle  State      STATUS     Locks up
====== ========== ========== =================================================
3,102  SETTLE     0x00042042 none (source monitor only)
8,232  EQUALIZE   0x00043054 timing
12,336 TIMING     0x000430c3 coarse estimate done, timing lost
28,752 SOURCE     0x000432f5 timing, equalizer, coarse estimate, phase
29,778 TIMING     0x000430c3 coarse estimate done, timing and equalizer lost
46,194 SOURCE     0x000432f5 as at 28,752
47,220 TIMING     0x000430c3 as at 29,778
63,122 SOURCE     0x00043275 timing, equalizer, phase
64,148 TIMING     0x00043043 timing and equalizer lost
====== ========== ========== =================================================

A trace of the loop state on the same build and channel shows three causes. The timing loss is
not one of them, because the lock detector's ratio ``qm/dm`` stayed near 1.0 whenever the
timing loop had settled.

* tg_tr and tg_mimo adapted during SETTLE on the fixed ingress scaling. At cycle 8,200 the first
  GSOP result raised the level at tg_tr by about 1.6 times in amplitude (``pm`` from 2,270 to
  3,620). The sequencer then passed TIMING and EQUALIZE at once, and the equalizer's error metric
  ``M`` climbed past the unlock level within a few hundred cycles of SOURCE.
* At NS = 128 the per-tap steps may fall to their minimum exponent of 2, which there is 16 times
  the per-vector step that the defaults were chosen for at NS = 8. The equalizer taps spread over
  four positions and ``M`` swung between about 4,500 and its 65,535 limit every
  600 cycles, with centering shifts at each swing. ``mimo_lock`` fell in SOURCE, and the
  sequencer went to COLD, whose restart also clears the timing lock.
* Every cold start flips the ingress conjugation. Under 10,000 ps/nm a conjugated input sees
  20,000 ps/nm after the CD equalizer, so the clock tone is gone (``qm`` near 0 and ``dm`` near
  1,800 against about 26,000 on the right hypothesis), and TIMING runs out after 16,384 cycles.
  This gives the period of about 17,400 cycles, and it is the expected cost of a wrong
  hypothesis.

The testbench build of the RTL with the determinant timing detector of tg_tr, the best-count
header hunt of tg_frm and the balanced training seeds (``make top-build NS=128 JOBS=3``, at most
three compilers) was first started four times on the shared build machine,
each time with 8 GB or more free, and each time the kernel stopped the translation when the
machine ran out of memory. The translator held 6.8 GB four minutes in and up to 6.92 GB after
that, where the whole build of the earlier RTL peaked at 4.77 GB. The longest attempt had begun
to write the C++ (433 files) when it was stopped, so no compiler ran.

======= ========= ==================== =========== ==========================================
Attempt Wall time CPU (user + system)  Peak memory Stopped in
======= ========= ==================== =========== ==========================================
1       5:10      224 s + 14 s         6.82 GB     translation
2       11:13     605 s + 9 s          6.92 GB     translation
3       15:09     711 s + 19 s         6.92 GB     writing the C++, 433 files out
4       5:59      225 s + 13 s         6.82 GB     translation
======= ========= ==================== =========== ==========================================

The translator therefore needs about 7 GB for a quarter of an hour before the compilers start,
and the build should be started only where that much stays free for the whole translation.

The half-symbol DGD cases run at NS = 128 as they stand. Their DGD is given in symbols, and the
state timeouts that the testbench checks, their records and the lock limit of 60,000 cycles are
counted in cycles, which hold 16 times as many symbols as at NS = 8. The loss of signal in
``los_warm_dgd_m037`` and ``los_warm_dgd_p037`` lasts 341,312 symbols (5,333 cycles), set by the
cases' ``ns128`` key. On the RTL of commit ba3b524 the four cases below pass (``make top-test
NS=128 SEED=1 TEST=<case>``, the channel prepared ahead of the build and then the testbench
step). Every unflagged beat is placed against its sent block, and no unflagged bit is wrong or
zero.

================== ====== ========================================================================
Case               Result Seen
================== ====== ========================================================================
los_warm_dgd_m037  pass   first TRACK at cycle 11,636. The signal goes at 62,000 and returns at
                          67,338. LOS_HOLD lasts 5,338 cycles, TIMING 450, EQUALIZE 1 and SOURCE
                          2,048, and TRACK comes 2,528 cycles after the return, with ``TR_LOCK``
                          258 vectors after LOS_HOLD ends. No cold start, HOLDOVER or timeout,
                          and no timing loss after LOS_HOLD. 3 suspect beats as the signal goes,
                          one cut superframe, one slip counted, 20,794,032 bits
los_warm_dgd_p037  pass   as los_warm_dgd_m037 at +0.37 rad: the same state times, TRACK 2,528
                          cycles after the return, ``TR_LOCK`` 256 vectors after LOS_HOLD ends,
                          no slip, 20,794,032 bits
pol_cold_45        pass   TRACK at cycle 12,135 in the first cold attempt (EQUALIZE 660 cycles),
                          no timeout, no slip, no suspect beat, 13,208,832 bits
pol_cold_45_pdl02  pass   TRACK at cycle 12,071 in the first cold attempt (EQUALIZE 643 cycles),
                          no timeout, no slip, no suspect beat, 13,224,708 bits
================== ====== ========================================================================

The testbench ran at 58 to 101 cycles per second beside other jobs. In the warm restarts the
output cuts the open superframe as the signal goes, so tg_csr logs a burst of dropped beats and
loses two of its events (``CNT_EV_LOST``), none of them a state change. On the RTL with tg_mimo's
CMA acquisition the two cold starts reached TRACK only at cycles 23,413 and 23,285.

The RTL of commit b9f836d adds GSOP statistics over all eight lane positions in tg_ingress, the
bounded detector gain and the mean holdover of tg_tr, the conjugation move of tg_seq, the wider
pilot rule and near header hit of tg_frm and the QPSK doubt test of tg_cpr. On it
``pol_cold_45`` and ``los_warm_dgd_m037`` were run again in the same way, with channel and model
made by that commit's generator ahead of its build.

================== ====== ========================================================================
Case               Result Seen
================== ====== ========================================================================
los_warm_dgd_m037  pass   first TRACK near cycle 11,828 (status poll), then the same path as on
                          ba3b524: LOS_HOLD 5,338 cycles, TIMING 450, EQUALIZE 1, SOURCE 2,048,
                          TRACK 2,528 cycles after the return, ``TR_LOCK`` 256 vectors after
                          LOS_HOLD ends, no cold start, HOLDOVER, timeout or timing loss after
                          LOS_HOLD, 3 suspect beats as the signal goes, one slip counted,
                          20,746,656 bits, 136 cycles per second
pol_cold_45        pass   TRACK at cycle 11,623 in the first cold attempt (EQUALIZE 52 cycles),
                          no timeout, no slip, no suspect beat, 13,335,840 bits, 143 cycles per
                          second
================== ====== ========================================================================

``los_warm_dgd_p037`` and ``pol_cold_45_pdl02`` have not been run on that RTL.

Without the testbench, ``make link-model`` runs the whole-block bit-true model alone at NS = 128.
It plays the testbench's programming sequence with unit CD coefficients on twelve static clean
channels (case ``static_rotation``, DP-QPSK at 22 dB, 40,000 cycles, seeds 1 to 12 with rotations
up to 0.5 rad) and fails unless every run reaches TRACK within 60,000 cycles of ENABLE and holds
it with ``mimo_lock`` high. Its results and what it found are in the tg_mimo document, under
Verification. The model's beats are not compared with the design there.


Running
-------

``make top-build NS=8`` builds ``build/top_ns8/Vtg_top``, ``make top-test NS=8 TEST=clean SEED=1``
generates the channel (and runs the model for the operating tests) in
``build/top_ns8/<test>_s<seed>/`` and runs the test there, and ``make top-tests NS=8`` runs the
whole list with a log per test. Extra plusargs go in ``ARGS`` (``+lock_limit=``, ``+watchdog=``).

At full size ``make top-build NS=128`` builds ``build/top_ns128/Vtg_top`` and writes its wall
time, CPU time and peak memory to ``build/top_ns128.time``. ``make full-rate`` runs a short smoke
test that programs the block, plays 8,192 cycles of the clean channel, checks only the port rules
and prints the simulation rate. ``make full-top`` runs the clean DP-QPSK channel at 20 dB with
10,000 ps/nm of CD (case ``clean_cd``, 70,000 cycles) through the product framing. It passes on
frame lock within 60,000 cycles, every payload bit right, ``m_axis_tlast`` on every 63rd beat and
no suspect beat after lock, and prints the cycle of the first beat as the lock time.
On the RTL of commit b9f836d it passes with the first beat at cycle 11,428, 14,510,664 payload
bits without error in 914 superframes and no suspect beat, at 137 cycles per second (the
testbench step on a channel made ahead of the build with that commit's generator). On the RTL of
commit ba3b524 it passed with the first beat at cycle 11,557 and 14,478,912 bits without error
in 912 superframes, at 75 cycles per second beside other jobs.

The model alone runs as ``python3 dv/py/refchain.py <run folder>``. ``make model-check`` runs it on
the clean channel, where its hard-decision BER must stay at or below 1e-5, and on the
``operating_pos`` channel, where it must stay at or below 1e-3. With seed 1 at NS = 8 it counts
0 hard errors in 352,284 bits and 47 in 527,964 with the determinant timing loop (84 in 528,432
with the former summed Gardner loop). It then runs the model at NS = 128 (``make
model-check-ns128``, up to 0.8 GB) on 12,000 cycles of the clean channel, where it counts 0
errors in 2,190,636 bits with seed 1, and on 6,000 cycles of ``qam16_rot_003``, where the
hard-decision BER must stay at or below 1e-2 and reads 2.0e-3 (4,217 errors in 2,060,856 bits).
That record starts the timing loop far enough off that only the rotation term brings it to
lock.

``python3 dv/py/mimo_trace.py <run folder>`` runs the model's timing loop and equalizer alone and
prints, every 2,048 blocks, the share of the first source in each output's power (from the
channel's Jones matrix and the taps, over the band up to Rs/2), the output powers, the CMA or RDE
errors, the lock metric, the lock, the centre start and the gear. It keeps the equalizer input in
the run folder, and ``--replay`` runs the equalizer again on it in about a minute. On
``qpsk_state_45`` at NS = 8 with seed 1 the model shows a first lock at block 9,508, 1,316 blocks
after its retry to start 1. Before the model took the acquisition of the tg_mimo specification,
the same trace held both outputs at a share of 0.500 for all 60,000 blocks, with the per-tap
levels at 94 to 95 of the slowest 96, which is the saddle of the CMA cost at an even split.

On the fixed-state channels the model now acquires. The table gives its BER at NS = 8 with seed 1
(``python3 dv/py/refchain.py`` on the run folder of ``make top-test NS=8 SEED=1 TEST=<test>``),
before and after it took the acquisition of the tg_mimo specification. The 16QAM channel of
``qam16_state_45`` turned to 0 degrees, which is not a test, is there for comparison.

===================== ============== =============================== ========================
Channel               Before         After                           First lock (model)
===================== ============== =============================== ========================
``qpsk_state_45``     0.52           1.06e-4 (Q 11.37 dB)            block 9,508, start 1
``qam16_state_45``    0.51           1.10e-2 (Q 7.20 dB)             block 10,100, start 1
``qam16_state_67``    0.31           1.24e-2 (Q 7.02 dB)             block 1,715, start 0
16QAM at 0 degrees    ..             2.45e-3 (Q 8.99 dB)             block 1,171, start 0
===================== ============== =============================== ========================

The 16QAM runs in the rotated states lock with 2 to 4% of the other source left in each output
(a share of 0.96 to 0.97 in the trace), and the per-tap levels, which start at the first lock near
their slowest value, take some 50,000 vectors to remove it. That costs the model 1.8 to 2 dB of Q
against the state at 0 degrees. The design shares the loss. On ``qam16_state_45``
(``make bittrue-top NS=8 SEED=1 TEST=qam16_state_45``) it gave a BER of 1.045e-2 against the
model's 1.10e-2 and an SNR monitor of 15.39 dB against 15.30 dB, so that test measures the design
against a model with the same weakness.

With ``ARGS=+dump`` the testbench writes the output vectors of tg_mimo, tg_foe and tg_cpr to
``dump.txt`` in the run folder. ``python3 dv/py/stages.py <run folder> --from-cycle N`` then
finishes each stage with the model's later stages and prints, per polarization, the monitor
results at the nominal levels, the gain and the SNR after a least-squares gain, with the model's
own chain below them. A loss shows first at the stage that causes it.

The regression in CI
~~~~~~~~~~~~~~~~~~~~

``dv/regress.py`` runs as many rows at once as three quarters of the cores it may use, and at
least two. The testbench and the bit-true model are built once, while the unit groups run, and
no top-level row starts before both are built. The top-level rows then start longest first, by
the cycles of their case (doubled where the model runs too), so that no long test is left to run
alone at the end. The log of every row is in ``build/regress/``.

Every row records its wall time and its CPU time, which is the user and system time of its make
and of every child that make waited for. The regression prints the rows by CPU time with the
totals and writes the same table to ``build/regress/times.list``. ``.ci/run`` records both times
for each stage in ``build/ci_stages.list`` and prints them by CPU time when it ends, also after a
failure. The build machine is shared and often runs at a load of 30 to 50 on 8 cores, so a wall
time taken there says little about two idle cores. We estimate the time on two cores as the CPU
time over two, plus any part that runs alone (the longest compile of a build, or a last row).

Shared builds
~~~~~~~~~~~~~

The coverage build of the testbench (``build/top_ns8_cov``) is made once by the regression's own
build row and used by every top-level row, by both bit-true rows and by the acceptance runs of the
CI subset, which all pass the same ``COVERAGE=1``. Every model compiles through a compiler cache
in ``build/ccache``. The bit-true models and the Verilator runtime, which every unit testbench
and model check links, are therefore compiled once with coverage and once without. The unit
testbench and the model check of one unit verilate the same design with the same options, so the
second build takes the generated model from the cache and compiles only its own testbench. For
tg_foe at NS = 8 the unit build took 14.5 s of CPU and the model check build after it 6.7 s
(``make build-unit-foe NS=8`` then ``make build/mcheck_foe_ns8/Vtg_foe NS=8``, cache hits read
from the cache's statistics log).

``make mutants`` uses the same cache. The first mutant of each unit fills it, and the other
mutants of that unit start after it. The runner prints the CPU time of every build and run and
the cache's hit rate, and ``MUTANT_VFLAGS`` passes options to every mutant build. We measured
whether Verilator's DFG pass keeps the later mutants of a unit from the cache, since the pass
numbers its temporaries across the design. It does in some cases. For the second tg_srcmon
mutant every generated file missed the cache with the pass and only the two files with the
mutated logic missed without it. For tg_cdc and tg_cpr the later mutants came from the cache with
the pass as well, except M25, which changes a generate condition and with it every file of
tg_cpr. A build without the pass compiles 45% longer, so the pass is kept.

==================================================== ================= =================
Build at NS = 8                                      with the DFG pass without the pass
==================================================== ================= =================
tg_cdc unit testbench, cache off, both at once       152 s CPU         221 s CPU
tg_srcmon mutants M18, then M21                      38.8 s, 40.9 s    51.6 s, 18.7 s
tg_cdc mutants M08, M11, M24 after M01               23.5 to 24.6 s    21.0 to 23.2 s
tg_cpr mutants M16, M26, M28, M31 after M13          25.1 to 35.1 s    22.5 to 32.5 s
==================================================== ================= =================

The first row is ``make build-unit-cdc NS=8 JOBS=1`` in two copies of the tree with
``CCACHE_DISABLE=1``, once with ``EXTRA_VFLAGS=-fno-dfg``. The others come from runs of
``python3 dv/mutants/run.py`` with and without ``-fno-dfg`` in the mutant builds, at different
loads of the machine.

Double-precision model
~~~~~~~~~~~~~~~~~~~~~~

In a top-level row that runs the model, the model used to take most of the time. The timing loop
of ``dv/py/refchain.py`` runs once per vector, but the loop error of a vector moves the position
only 27 vectors later. The model therefore lays out the positions of up to 27 vectors ahead,
interpolates them and forms their clock tones and amplitude contrast in one pass, and then runs
the detector, the equalizer and the loop vector by vector. A half-symbol step changes a position
inside such a block, and the model then forms the block again from the vector whose position
differs. The fine frequency loop forms the errors of one loop delay of vectors (26 at NS = 8) at a
time in the same way. Its complex products are written as four real products, because NumPy's
array loop for a complex product fuses a multiply and an add where the scalar product does not,
and the last bit would change. The DC removal runs the recursion of ``scipy.signal.lfilter`` by
itself, because importing ``scipy.signal`` took 2.5 s of CPU in every run.

Every intermediate array (the equalizer output, the timing trace, the Y restarts, the carrier
output and the fine frequency of each pass) and every value of ``model.json`` stayed the same to
the last bit against the former code on the cases below, run on the same stimulus folder.

===================================== ================= =================
Case at NS = 8                        former model      present model
===================================== ================= =================
``freq_qam16_0``, seed 1              54.9 s CPU        20.1 s CPU
``operating_pos``, seed 1             48.7 s CPU        14.5 s CPU
``step_adapt``, seed 1                47.9 s CPU        14.5 s CPU
``header_bubble``, seed 1             42.8 s CPU        12.5 s CPU
``edge_qpsk_pos_held``, seed 1        84.4 s CPU        25.0 s CPU
``qam16_state_45``, seed 1            94.6 s CPU        34.1 s CPU
sweep case 1, seed 101                81.0 s CPU        23.5 s CPU
acquisition seed 2                    142.1 s CPU       40.0 s CPU
===================================== ================= =================

The figures are the CPU time of one model run in the stimulus folder that
``make top-test NS=8 TEST=<case> SEED=1`` writes (for the last two, the stimulus of their row
of the acceptance table), and include the start-up of Python and its imports. In
``edge_qpsk_pos_held``, ``qam16_state_45`` and the acquisition run the fine term moves into the
loaded word, so the chain ran twice. No two rows of the regression that run the model
share a stimulus and settings (``edge_qpsk_pos_held`` and ``edge_qpsk_pos_run`` share the
stimulus but differ in ``FOE_KAPPA``, which the model follows), so every such row still runs its
own model.

Time of CI
~~~~~~~~~~

``.ci/run`` on a clean clone pinned to two cores (``taskset -c 0,1``) took 102 minutes on the
tree before the tg_mimo changes and the seven cold starts in fixed polarization states: lint
5.5, elaboration 0.3, the regression with coverage 84 (the testbench build 16 of them),
coverage 0.1, the proofs 0.5 and the mutants 11. The whole of ``.ci/run`` has not run on two
cores since. The figures below were measured on the present tree on the shared machine at a load
of 30 to 50, at NS = 8 with seed 1, and a CPU time taken at such a load runs somewhat above the
same work on an idle machine.

================================== ============ =========== ============ ==========================================================
Step                               former CPU   present CPU present wall measured by
================================== ============ =========== ============ ==========================================================
testbench build with coverage      not measured 891 s       2,541 s      ``make top-build NS=8 COVERAGE=1 JOBS=2``
top-level row ``top_freq_qam16_0`` 114.7 s      78.5 s      128.3 s      ``python3 dv/regress.py --only top_freq_qam16_0 --coverage``
acceptance row ``accept_ci_sweep`` 447 s        219.5 s     298.2 s      ``python3 dv/regress.py --only accept_ci_sweep --coverage``
bit-true model build               not measured 43.9 s      73.2 s       same run
mutants, 25 rows built             not measured 1,259 s     790 s        ``python3 dv/mutants/run.py --jobs 2``
================================== ============ =========== ============ ==========================================================

The former figures of the two rows are the present ones plus the model time that the former model
took on the same stimulus (36.2 s for ``freq_qam16_0``, 57.0 s for each of the four sweep cases
by sweep case 1, both from the first comparison run). The mutant run started from an empty cache,
as in CI, where the regression fills the cache only with coverage objects. It built 25 of the
30 rows, because the lines of M03, M04, M07, M15 and M19 have moved in the present RTL and those
rows report that their line is gone.

The estimate for two cores adds, to the 102 minutes measured before, the CPU time over two of
the seven new rows at the former cost (7 x 114.7 s, 6.7 minutes), and takes off the model time
saved over two. 41 top-level rows and 8 acceptance runs run the model. The rows save 42.1 s
each (the mean of the six top-level cases above) and the acceptance runs 57.5 s each, except the
two acquisition runs at 102.1 s, which makes 2,275 s of CPU or 19.0 minutes on two cores. The
mutants build as before, and their 1,259 s of CPU for 25 rows (10.5 minutes over two cores) agree
with the 11 minutes measured for 30. That gives about 109 minutes before and about 90 minutes now,
at the budget and without the cost of the longer tg_mimo test, which was not measured apart.
Lint, elaboration, coverage and the proofs were not run again.

Signal quality per stage
~~~~~~~~~~~~~~~~~~~~~~~~

SNR after the least-squares gain at the tg_mimo and tg_cpr outputs, from frame lock on, with
seed 1 at NS = 8. Each design stage is finished with the model's frequency and phase recovery.

================================ ===== ============= ============= ==============
Run                              Pol   tg_mimo       tg_cpr        model
================================ ===== ============= ============= ==============
qam16_clean, 28 dB, 0 Hz         X     20.8 dB       20.8 dB       25.3 dB
qam16_clean, 28 dB, 0 Hz         Y     25.3 dB       25.1 dB       25.4 dB
freq_qam16_0, 17 dB, 0 Hz        X     14.6 dB       14.5 dB       15.7 dB
freq_qam16_0, 17 dB, 0 Hz        Y     15.5 dB       15.4 dB       15.9 dB
================================ ===== ============= ============= ==============

tg_foe and tg_cpr each cost 0.1 dB or less against the model's estimators. The loss on X is
already at the tg_tr output (20.9 dB against 25.2 dB on Y at 28 dB). It comes from the DC line of
the known symbols, which the ingress DC removal takes out together with the part of the signal
in it (see the reference model). The model column was taken while the model still kept the lane
means. With the ingress DC removal in the model, ``qam16_clean`` gives 23.3 dB SNR, 16.2 dB Q and
-23.2 dB EVM in the model and 23.4, 16.4 and -23.4 dB in the design
(``make top-test NS=8 TEST=qam16_clean``). With the line moved to 200 MHz by a carrier offset, the
design reads 26.0, 19.0 and -25.9 dB against the model's 26.5, 19.5 and -26.5 dB.

Netlist simulation
------------------

The netlist check takes tg_top synthesized flat at NS = 8 and runs it in the simulator with the
kit's cell models, without their timing (``make gate-test``, outside CI). It has two runs. The
reset run starts every register at x and passes when every control output is known through
reset. The clean run starts every register from a random 0 or 1, keeps every net in four states
and drives the netlist with the top-level testbench of the RTL tests on the clean case. It passes
when the testbench passes, when no control output and no presented beat is unknown after the
first reset, and when the bit-true model gives every beat (``make gate-compare``).

The testbench is built as a DPI library. It runs inside an imported task, and each of its
``eval()`` calls steps the netlist through an exported task: the inputs change, the clock moves
half a step later, and the outputs are sampled half a step after that. We keep the testbench on
the simulator's own thread, because a library that starts a thread holds the simulator in a
slower form. With such a thread the clean case would take about 3.5 hours on this netlist, by the
rate of a run that was stopped, against 2 to 3 minutes without it.

On the RTL of commit d5d5216 the netlist has 2,100,817 cells.

============= ====================================================================== ==========================
Run           Result                                                                 Target
============= ====================================================================== ==========================
reset from x  every control output known through 266 cycles                          ``make gate-reset``
clean, seed 1 passes, first beat at cycle 11,922, 27,612 beats, 0 of 165,672 symbols  ``make gate-clean SEED=1``
              differ from the bit-true model
clean, seed 2 passes, first beat at cycle 11,899, 27,635 beats, 0 of 165,810 symbols  ``make gate-clean SEED=2``
              differ
clean, seed 3 passes, first beat at cycle 12,023, 27,513 beats, 0 of 165,078 symbols  ``make gate-clean SEED=3``
              differ
============= ====================================================================== ==========================

In a trial by hand, an inverter that drives ``m_axis_tdata[5]`` was replaced by a buffer in a copy
of the netlist. The clean run then failed (160 wrong bits over the placed beats, none allowed),
and one symbol of every beat differed from the model. Only the clean case has been run on the
netlist, and the cell timing is not simulated, so the check says nothing about paths.

Limitations
-----------

* At NS = 8 and without a frequency offset, the DC removal costs X about 3 dB at 28 dB SNR, in the
  model as in the design, so the clean channels measure the chain with that loss. At NS = 128
  the mean of the known symbols is 0.017 of the amplitude against 0.21 at NS = 8.
* The model's timing loop has no tap centering, so a long run with many timing slips in one
  direction can walk its equalizer off the taps.
* The model takes the pre-rotator's settled word from the first sample, so neither the settling
  of the coarse estimate nor the word transfer shows in its lock times.
* In 16QAM the model's timing loop takes the clock ratio from the channel, which the design must
  find itself, so the model is no reference for timing in 16QAM.
* The model adapts its equalizer with one fixed step. It stands for the design's adapting steps
  and also for the clamped run of ``step_adapt``, whose step is another.
* Every top-level test in the regression runs one seed. The clean channel was also run with
  seeds 2 to 7 and passed.

Formal proofs
-------------

Three properties are proven with SymbiYosys at small sizes, each in its own folder under
``dv/formal/``, and ``make formal`` runs them all. A proof that ends undecided or runs past ten
minutes fails like one that finds a counterexample. Each folder holds a formal wrapper that drives
the module under proof from free inputs and states the environment's rules as assumptions, and
the properties as immediate assertions. The same properties are written as concurrent assertions
in the unit's bound checker, so every simulation checks them as well.

============ ============================== ================= ======================= ======== ======
Proof        Module and size                Engine            Depth                   Result   Time
============ ============================== ================= ======================= ======== ======
bank swap    tg_cdc_coef at NS = 8          smtbmc, yices     k-induction, depth 8    proven   1 s
progress     tg_seq                         smtbmc, bitwuzla  k-induction, depth 4    proven   32 s
conservation tg_tr_repack at NS = 8         smtbmc, bitwuzla  k-induction, depth 4    proven   30 s
============ ============================== ================= ======================= ======== ======

Times are wall-clock on the shared build machine, about a minute for the three. Because every proof closes by induction, each
result holds for all time and not only for the depth given.

Bank swap
~~~~~~~~~

We prove the swap on the coefficient store alone. Its wrapper models the block sequencer of
tg_cdc, in which a block reads for four consecutive cycles and the next block starts no earlier
than after the fourth. Gaps between blocks, coefficient addresses, data, swap requests and both
resets are free. The one rule taken from the register block is that no coefficient write arrives
while a swap is pending. Both polarizations multiply by the same store output, so a bank that is
proven for the store holds for both of them on the same block.

============================ ===============================================================
Property                     Statement
============================ ===============================================================
a_one_bank_per_block         cycles 1 to 3 of a block read the bank that cycle 0 took
a_boundary_takes_swap        a block takes the active bank, or the other one if a swap is pending
a_bank_moves_at_boundary     the active bank changes only at a boundary with a swap pending
a_pending_clears_at_boundary a pending swap clears only at a boundary
a_request_sets_pending       a request is pending from the next cycle
a_write_misses_active        a write goes to the bank that is not active
a_write_misses_block         a write never goes to the bank of a block in flight
a_active_entry_stable        an arbitrary entry of the active bank keeps its value while the
                             bank stays active
============================ ===============================================================

A block cut by the register reset is not followed, because the datapath drops it. The last
property is proven only, because the parity tests flip stored bits of the active bank on purpose.

Sequencer progress
~~~~~~~~~~~~~~~~~~

The lock inputs are free, the configuration is free and held after reset, and the proof covers
every timeout value and every fallback limit L from 0 to 15. The earlier properties still hold:
the state code is legal, no state other than IDLE and TRACK outlasts its timeout (at most
64 max(T, 1) cycles for a timeout field T), and no fallback counter passes its limit (L + 1 for
the source row). We add a progress bound. The number of states entered between two visits to
TRACK, COLD or IDLE is at most 45 L + 17 (a_progress_hops), so TRACK or COLD is reached within
(45 L + 18) times the longest state timeout, with IDLE left for COLD in the next enabled cycle.

The bound comes from a measure that every state change lowers (a_progress_measure). Each state
has a rank along the acquisition order, from 1 for SETTLE and LOS_HOLD up to 8 for HUNT and
REHUNT. Every move that is not a fallback goes to a higher rank, and every fallback spends one
use of its row. With 9 per remaining use plus 9 minus the rank, a fallback lowers the measure by
at least one even though it lowers the rank, and the measure starts from 45 L + 18.

Re-packer conservation
~~~~~~~~~~~~~~~~~~~~~~

The proof runs on tg_tr_repack at NS = 8 (four pairs per vector, a depth of 18 pairs). Each
written pair carries its write sequence number modulo 256 in place of data, and the slots beyond
the write count are free. The re-packer moves pairs without looking at them, so a pair lost,
repeated or moved out of order shows up on these words just as it would on samples. Writes bring
3 to 5 pairs, none arrives during a clear, and the rate stays within the supported range. We
state that range as a bound on the surplus: in any window of cycles, the pairs written exceed
4 per cycle by at most 2. At +200 ppm with one idle cycle in 1,024 the surplus is at most
0.82 pairs plus one pair of NCO rounding.

================= ====================================================================
Property          Statement
================= ====================================================================
a_in_order        an emitted vector holds the next four sequence numbers
a_held_in_order   the pairs held in the cycle before are the next sequence numbers to be
                  taken, oldest first
a_stage           the registered operation of each entry matches the read, write position,
                  count and pairs of the cycle before
a_count           the fill equals the pairs written less the pairs taken
a_emitted         every read is emitted in the next cycle
a_fill_bound      the fill stays at or below 9, which is 2 NSYM + ceil(0.2046 NSYM)
a_fill_rate       the fill stays at or below 2 NSYM - 1 plus the current surplus
a_read_rule       a read happens exactly when the fill is at least NSYM
a_no_overflow     no pair is dropped
================= ====================================================================

Bound checkers
~~~~~~~~~~~~~~

The checkers of tg_cdc, tg_seq and tg_tr carry these properties for simulation. The tg_cdc
checker already held the bank rules, and a_write_misses_block is added. The tg_seq checker adds
a_progress_proven, the bound of 45 L + 17 states. The tg_tr checker adds a_fill_bound at
2 NSYM + ceil(0.2046 NSYM), which is 142 at NS = 128 and is switched off with the rest of the
overflow checks by ``+tr_overflow_expected``, and a_read_rule. It also holds the Farrow
layout in range: a_pos_range keeps the NCO position in [-1/16, 2 + 1/8) samples and a_slot_offset
keeps the first and last slot within [-1, 3) samples of the start of their tap window. Order through the re-packer is
checked in simulation by the unit testbench, which compares every pair against the model. The
measure of the sequencer proof reads internal counters and stays in the proof.

The unit testbenches of tg_cdc, tg_frm, tg_demap, tg_csr, tg_seq and tg_tr also build and run
under the team's simulator with the same options and with every bound checker, by
``make alt-sim-test`` (see tools/).

Coverage
--------

The regression measures its own coverage. ``make test`` builds every model it runs with
Verilator's line, branch and user counters (``COVERAGE=1``, in build folders whose names end in
``_cov``), and each run writes its counts to ``build/coverage/runs/<test>.dat`` when the
testbench calls ``final()``. The acceptance runs of the CI subset write ``coverage.dat`` in their
own folders, and the regression moves them next to the others. ``make coverage`` runs no
simulation. It merges the counts with ``verilator_coverage``, keeps the points of ``rtl/``, adds
up the counts of one source point over its instances and parameter sets (so a unit counts once
whether it ran in its own testbench, in its model check or inside tg_top, at NS = 8 or 16), asks
``verilator_coverage`` for the figures of each unit and writes the annotated sources to
``build/coverage/annotate/<unit>``. ``make test COVERAGE=0`` runs the regression without
counters, after which ``make coverage`` fails for want of data.

``make coverage`` fails when:

* the line or the branch figure of the whole RTL is below 90%,
* a cover property of a bound checker (dv/sva) was never hit,
* a run of the regression left no counts (a crash or a time-out),
* an RTL file has no coverage point in any run,
* an exclusion matches no point, or has no reason.

Verilator places a line point on every statement block and case item, and a branch point on
each arm of an ``if`` and of a conditional operator. The figures count points, not text lines.
Code in a generate branch that neither NS = 8 nor NS = 16 elaborates has no point at all, so it
counts neither for nor against the figure. The branches that only NS = 128 builds are run by
``make unit-cdc NS=128`` and ``make full-top`` outside CI, and no coverage is taken there.

Exclusions are listed in ``dv/coverage/exclusions.list``, one range of source lines or one whole
file per row, with its reason. An RTL file in which no run placed a point needs a row of its own.
The list holds five rows:

* the default arm of tg_demap's log2 table, which lists all 256 values of its 8-bit index,
* test_cos and test_sin of tg_cpr_bps_lane, constant functions that only set localparams at
  elaboration,
* tg_cdc_add and tg_cdc_fft, which hold only continuous assignments and instances, and in which
  Verilator placed no point (their results are checked through the tg_cdc tests),
* tg_ram_sp, the single-port RAM wrapper, which no unit instantiates.

Cost
~~~~

The counters were timed on the shared build machine at a load of 25 to 40 on 8 cores, so the
wall times are loose. CPU time is the steadier figure.

======================================= ====================== ======================
Step at NS = 8                          without coverage       with coverage
======================================= ====================== ======================
``make top-build``                      11:44 wall, 345 s CPU  8:56 wall, 467 s CPU
``make unit-csr`` run                   19.3 s CPU             29.4 s CPU
``make unit-cdc`` run                   0.16 s CPU             0.26 s CPU
``make top-test TEST=registers``        1.4 s CPU              2.3 s CPU
``make top-test TEST=clean``            9.9 s CPU              17.7 s CPU
``make top-test TEST=cd_bank_swap``     20.3 s CPU             32.2 s CPU
======================================= ====================== ======================

The top-level rows include the channel generator, which costs the same in both. The run with
coverage takes 1.5 to 1.8 times the CPU time of the run without it, all at NS = 8 with seed 1.

The set-up code of a coverage model registers every counter of every instance. In tg_top at
NS = 8 this came to two functions in 8.5 and 6.5 MB of C++, and the compiler had not finished
either after 20 minutes at -Os, nor after another 28 at -O0. Coverage builds therefore split
functions at 1,000 statements (``--output-split-cfuncs``) and compile the set-up code at -O0,
which gave the build time above. The first row's build without coverage compiles everything
at -Os and ran at a higher load, so the two build times only show that the counters no longer
dominate the build.

Results
~~~~~~~

The figures below come from ``make coverage`` after a whole ``make test`` at NS = 8 (113 rows of
the regression list, every unit testbench, model check, top-level test, bit-true comparison and
acceptance subset run), on the RTL that the README's results describe. The runs that fail and are
listed as known issues are included.

============ ====================== ======================
Unit         Line points            Branch points
============ ====================== ======================
tg_cdc       97.6% (82 of 84)       98.0% (100 of 102)
rtl/common   99.6% (1051 of 1055)   100.0% (20 of 20)
tg_cpr       100.0% (51 of 51)      92.9% (39 of 42)
tg_csr       100.0% (101 of 101)    100.0% (74 of 74)
tg_demap     99.4% (338 of 340)     93.9% (92 of 98)
tg_foe       99.1% (319 of 322)     97.9% (92 of 94)
tg_frm       95.5% (64 of 67)       98.9% (93 of 94)
rtl/include  100.0% (2 of 2)        no branch point
tg_ingress   93.9% (108 of 115)     96.3% (129 of 134)
tg_mimo      100.0% (136 of 136)    100.0% (136 of 136)
tg_seq       100.0% (40 of 40)      100.0% (62 of 62)
tg_srcmon    100.0% (34 of 34)      91.7% (44 of 48)
rtl/top      100.0% (1 of 1)        no branch point
tg_tr        100.0% (69 of 69)      99.3% (141 of 142)
whole RTL    99.1% (2396 of 2417)   97.7% (1022 of 1046)
============ ====================== ======================

Every one of the 21 cover properties of the bound checkers was hit. The points left are mostly
saturation arms that the tests never drive (the dB conversion and the monitor window clamp of
tg_demap, the GSOP coefficient limits of tg_ingress) and entries of the reciprocal square root
seed table of tg_ingress that the tested input levels never address.

Acceptance
----------

The acceptance runs measure the figures of the requirements at the product size, NS = 128. A run
is one channel case and one seed, and it has four steps, each of which runs in every run:

==================== ==========================================================================
Step                 Work
==================== ==========================================================================
generator            ``channel.py`` writes the stimulus, the payload and the CD coefficients
model                ``refchain.py``, the double-precision model, on the same stimulus
design               the testbench plays the stimulus through tg_top and writes every beat
bittrue              the command in ``ACCEPT_CHAIN_MODEL`` compares the design's symbols with
                     the bit-true model and writes ``bittrue.txt`` (``symbols``,
                     ``mismatches``, ``first_cycle``)
==================== ==========================================================================

Each step appends its exit status, wall time and peak memory to ``steps.txt`` in the run folder.
``dv/accept/judge.py`` then leaves exactly one result file, ``build/accept/ns<NS>/<run>.result``,
with the figure, the target, the figure's own verdict, the verdict of the other checks (every
step exited with 0, the bit-true model matched, the invariants held) and the simulation rate. A
summary step reads the result file of every run that the target expects. A target passes when
its figure is met over its runs and the other checks passed in every run. A result file that is
missing or cannot be read counts as a failed run, and a figure that cannot be measured (no model
result, no errors to take a Q-factor from, no TRACK) fails as well.

The ``bittrue`` step runs the whole-block comparison described under the bit-true model, and a
run whose beats differ from the model in any symbol fails its other checks.

The runs are listed in ``dv/tests/cases/accept_runs.tsv``, one line per run with its target,
case, seed, set (``ci`` or ``full``) and the channel options that the run adds to its case.
``dv/accept/draw.py`` writes the table with a fixed draw seed, so the offsets, clock offsets and
sweep points below are the same on every machine. The cases are written by ``make_cases.py`` like
the others.

Targets
~~~~~~~

====================== ========= ====================================== ======================================
Make target            Runs      Channel                                Target
====================== ========= ====================================== ======================================
``accept-q``           10        DP-16QAM at 17 dB and DP-QPSK at       Q-factor from the BER of the delivered
                                 12 dB SNR, 500 kHz per laser, random   bits within 0.5 dB of the model's, at
                                 polarization, 10,000 ps/nm, offsets    every offset, over at least the
                                 of -5, -2.5, 0, 2.5 and 5 GHz, 70,000  unflagged blocks given below
                                 cycles
``accept-acquire``     16        DP-QPSK at 12 dB, 500 kHz, random      TRACK (frame lock) at most 60,000
                                 polarization, 10,000 ps/nm, offset     cycles after ``CTRL.ENABLE``, on every
                                 drawn in ±5 GHz and clock in           seed
                                 ±200 ppm
``accept-sweep``       40        DP-QPSK at 20 dB, 1 GHz offset, 1 MHz  source loss in at most 1 case, and
                                 per laser, no CD, one point of the     every case either separated or lost
                                 singularity sweep
``accept-slips``       10        clean channel, 20 quarter turns per    at least 95% of the 200 steps
                                 run                                    corrected within 128 symbols
``accept-los``         1         clean channel, loss of signal for      warm restart (LOS_HOLD and no cold
                                 5,333 cycles from cycle 20,000         start) to TRACK within 10,000 cycles
                                                                        of the signal's return
====================== ========= ====================================== ======================================

``make accept`` runs all five. Every run also checks the invariants below, and a run that breaks
one fails whatever its figure.

Every acceptance run programs ``DEMAP_CFG.LLR_SCALE`` to 128, the scale of the link tests, before
the start-up sequence, and the model erases the LLRs that the same scale rounds to zero. The
reset scale of 32 would not do, because its zero zone reaches 64 LSB, 0.28 of the 16QAM level
``a``, to either side of a threshold, and the 16QAM figure would then mostly count erasures
(9,632 of the model's 9,770 errors in ``q_qam16_p2500`` at NS = 8). At 128 the zone is 16 LSB.
A run whose result or model shows another scale fails its checks.

The Q-factor of the design is taken from its bit error ratio, Q = 20 log10(sqrt(2) erfcinv(2 BER)),
over the unflagged beats of the complete superframes that end after TRACK and after the first
quarter of the record. A zero LLR counts as an error. The model's Q-factor is computed the same
way from its own BER after the first quarter, with its zero LLRs counted as errors and its slip
blocks skipped. The margin applies in both directions, so a model that fails to follow the
channel fails the run instead of passing it.

Because flagged blocks are left out of the figure, a design could reach it by flagging the hard
parts of the record, so the figure also needs enough unflagged blocks behind it. The blocks that
could have been delivered are those of the superframes from the first to the last one matched
after the start of the measurement, together with every whole superframe period (64 valid
cycles) after the last one and before the first one. Two periods before the first one are not
counted, because the superframe in progress at TRACK cannot leave and the latency of the chain
delays the next. If the model flags a share ``p`` of its blocks and ``n`` blocks could have been
delivered, the design must deliver at least ``n - (np + 3 sqrt(2np) + 3)`` of them unflagged.
This is the count of flagged blocks that the model predicts, plus three standard deviations and
three blocks, as the link tests allow for error counts. A pilot decided wrongly in noise flags
two blocks (tg_frm specification, Quadrant correction and slips), so the flagged count is twice a
Poisson count and its variance is twice its mean. In ``q_qpsk_p0`` at NS = 8, for example, the
model flags 92 of its 44,100 blocks, and 21,609 blocks could follow TRACK, so at least 21,532
must arrive unflagged.

Acquisition is timed from the write that sets ``CTRL.ENABLE`` to the first ``STATUS`` sample that
shows TRACK, which the interface specification makes the point of frame lock, and the run stops
2,048 cycles later. Every run also fails if a beat leaves before TRACK. The random polarization is
a random unitary matrix on each side of the fiber, so it also sets the carrier phase. The sampling
phase and the frame position are drawn by the generator from the seed.

A sweep run stops 4,096 cycles after TRACK. The judge looks at the complete superframes that end
in the last 2,048 cycles (32 superframe periods) and compares each polarization on its own with
the payload of every transmitted superframe, where a polarization is right when at most 10% of
its unflagged bits are wrong. Every case ends in one of four outcomes:

================== ==============================================================================
Outcome            Rule
================== ==============================================================================
``separated``      TRACK, at least 16 of those superframes, and both polarizations right in every
                   one of them
``lost``           TRACK, and one polarization right and the other wrong in at least one of them
                   (source loss)
``no-track``       no TRACK in the stimulus (acquisition failure)
``no-payload``     TRACK but neither of the first two, for example no complete superframe at the
                   end of the run
================== ==============================================================================

Only ``lost`` is a source loss, and the target counts it. A case without a verdict on its sources
(``no-track``, ``no-payload`` or no result file) cannot show that its sources stayed apart, so the
target fails on it as well, and the summary reports those cases apart from the losses.

The reference document (Signal processing for high-speed coherent optical networks, section 5.6)
sweeps the rotation against the receiver's polarization beam splitter from 35 to 55 degrees in
steps of 1 degree, PDL of 2 and 3 dB and DGD from 10 to 80 ps in steps of 10 ps, with a 1 GHz
offset and 1 MHz linewidth and no CD, which gives 336 points. ``draw.py`` draws 40 of them without
replacement (draw seed 40), and each case gets its own seed (101 to 140). The document gives no SNR
for this sweep, so the cases use the 20 dB of the clean channel. The rotation is a real rotation
ahead of the DGD and PDL, whose axes are those of the receiver.

The 20 quarter turns of a phase-step run start at cycle 20,000 and follow every 512 cycles, on X
and Y in turn, one or three quarters, each in a data block drawn once by ``make_cases.py`` and in
the middle lane of that block. A step counts as corrected when every data symbol of its
polarization from 128 to 511 symbols after the step arrives right on an unflagged beat. A step
that falls before TRACK has no delivered symbols and counts as not corrected, and so does a step
missing from the generator's event list. A run must hold exactly 20 steps, and the target needs
20 steps per run.

At NS = 128 the loss-of-signal run keeps every register but the LLR scale at its reset value. It
reports the cycles from the return of the signal (the first cycle of valid codes) to TRACK, and
fails on a cold start in between or when the sequencer never entered LOS_HOLD, because only that
state holds the taps for a warm restart. It also fails when the link was not in TRACK as the signal
was lost, taken from the testbench's list of sequencer states, because a link that first locks
after the loss would time a cold acquisition and not a warm restart.

Invariants
~~~~~~~~~~

================================ ===================================================================
Invariant                        Check at the ports
================================ ===================================================================
symbols conserved through the    every superframe has 63 beats or is closed by a tlast and tuser
re-packer and the pilot strip    beat (scoreboard and judge), every complete superframe matches a
                                 transmitted superframe, and consecutive superframes without a cut
                                 or a pause match consecutive transmitted ones
unwrapped phase step at most     no unflagged beat carries a polarization whose data symbols decide,
π/4 except at a corrected slip   three quarters of them or more, as the sent symbols turned by one,
                                 two or three quarters, and from 16 data symbols per block on, none
                                 with more than 25% of its bits wrong
no unflagged output while        no beat without tuser in a cycle for which ``STATUS`` shows a
unlocked                         lock down (the rule of the recovery tests), and the bound checker's
                                 a_flag_lock_down and a_flag_out_enable
================================ ===================================================================

The unwrapped phase of tg_cpr is not visible at the ports, and neither is a step that the
unwrap takes and tg_frm corrects within the same block. What the ports show is the result of a
step that is not corrected: a block whose symbols sit one quadrant off, about half of whose bits
are wrong. Noise at the acceptance SNRs leaves a few errors in 1,000, so at NS = 128 the 25%
threshold separates the two. At NS = 8 a block holds only three data symbols per polarization,
and two 16QAM symbols decided wrongly in noise already put 4 of its 12 bits wrong. The bit share
counted 19 blocks in ``q_qam16_p0`` at 17 dB, none of them a turned copy, so the judge counts
turned copies at every size, as the testbench scoreboard does, and the bit share only from 16
data symbols per block on. A superframe that does not continue the matched sequence is looked
for among every transmitted superframe only when it has at least 64 unflagged bits, because
among some 1,600 superframes a dozen bits match one of them by chance, as a superframe with one
unflagged beat did in ``acquire_04``. A sweep case is allowed unmatched superframes, because a source loss leaves
them and its outcome is already the figure that the target counts over all 40.

Smaller sizes and CI
~~~~~~~~~~~~~~~~~~~~

The same runs work at any NS. Event lengths and bounds keep their length in symbols, so at NS = 8
(4 symbols per polarization per cycle against 64) every bound in cycles is 16 times larger: the
acquisition bound is 960,000 cycles and the warm restart bound 160,000 cycles, and the 5,333-cycle
loss of signal lasts 85,328 cycles. The NS = 8 acquisition and sweep stimulus is 100,000 cycles
long, enough for the lock times seen so far but not for the scaled bound, so a lock later than
that fails there. At NS = 8 the CD of the accuracy and acquisition runs is 200 ps/nm, because the
16-sample overlap of tg_cdc covers about 700 ps/nm, and the accuracy runs are 60,000 cycles long.
The loss of signal
exceeds the LOS_HOLD reset value of 65,536 cycles at NS = 8, so that run raises the timeout just
beyond the loss. Besides the LLR scale, this is the only register that an acceptance run changes. NS = 8 figures show
the behaviour of the control loops and never stand for product figures.

``make accept-ci`` runs the CI subset at NS = 8: acquisition seeds 1 and 2, sweep cases 1 to 4,
the first run of 20 phase steps and the loss of signal. The full size does not fit CI. The
subset is not in the regression list, because it uses the same NS = 8 testbench build as the
top-level tests, and a second group started beside them would build it at the same time. It is
run after ``make test`` (``make test accept-ci`` without ``-j``).

Simulation budget
~~~~~~~~~~~~~~~~~

The full set at NS = 128 (``make accept``) is 77 runs and at most 4,674,000 cycles. Acquisition
and sweep runs stop 2,048 and 4,096 cycles after TRACK, so their stimulus length is an upper
bound. The testbench column takes the full-size rate of 114 cycles per second (``make
full-rate``, NS = 128). The Python columns scale the NS = 128 step times below by cycles: the
generator took 1.7 to 4.7 ms per cycle and the model 1.5 ms per cycle.

============ ====== ============== =========== ============ ============== ==========
Target       Runs   Cycles per run Cycles      Testbench    Generator      Model
============ ====== ============== =========== ============ ============== ==========
q            10     70,000         700,000     1.7 h        0.3 to 0.9 h   0.3 h
acquire      16     at most 66,000 1,056,000   2.6 h        0.5 to 1.4 h   0.4 h
sweep        40     at most 64,000 2,560,000   6.2 h        1.2 to 3.4 h   1.1 h
slips        10     32,000         320,000     0.8 h        0.2 to 0.4 h   0.1 h
los          1      at most 38,000 38,000      0.1 h        under 0.1 h    under 0.1 h
total        77                    4,674,000   11.4 h       2.2 to 6.2 h   2.0 h
============ ====== ============== =========== ============ ============== ==========

That is about 16 to 20 core-hours in all, or 8 to 10 hours with two runs side by side, and every
Python step of a 70,000-cycle run needs up to 4 GB, so memory limits the runs side by side as
much as cores do. ``make accept-prepare`` runs the Python steps of a set ahead of the testbench
build. The full set therefore runs before a release and never in CI, as the plan's review
expected once the rate fell below its estimate of 300 to 1,000 cycles per second.

Each run's ``steps.txt`` records its steps. The figures below were measured on the shared build
machine under load.

=================================== ============== =========== ============ ==================
Step                                NS             Cycles      Wall time    Peak memory
=================================== ============== =========== ============ ==================
generator                           8              32,000      5 to 7 s     0.25 GB
generator                           8              60,000 to   19 to 40 s   0.3 to 0.4 GB
                                                   100,000
generator                           8              268,000     46 to 69 s   1.0 GB
model                               8              32,000      28 to 32 s   0.17 GB
model                               8              60,000 to   36 to 118 s  0.27 to 0.44 GB
                                                   100,000
model                               8              268,000     279 s        1.0 GB
testbench                           8              32,000 to   11 to 109 s  10 to 20 MB
                                                   128,000     (1,200 to
                                                               3,700
                                                               cycles/s)
generator (``q_qpsk_p0``)           128            70,000      332 s        3.9 GB
model (``q_qpsk_p0``)               128            70,000      stopped      3.8 GB after
                                                               after 131 s  131 s
generator (``q_qpsk_p0``, again)    128            70,000      120 s        3.8 GB
model (``q_qpsk_p0``, again)        128            70,000      105 s        3.8 GB
testbench (``q_qpsk_p0``)           128            69,492      634 s (110   not recorded
                                                               cycles/s)
generator (``accept_q_qpsk``)       128            6,000       12.5 s       0.4 GB
model (``accept_q_qpsk``)           128            6,000       11 s         0.4 GB
generator (``slips_01``)            128            32,000      61 s         1.8 GB
model (``slips_01``)                128            32,000      51 s         1.8 GB
testbench (``slips_01``)            128            31,498      243 s (130   77 MB
                                                               cycles/s)
=================================== ============== =========== ============ ==================

Running
~~~~~~~

``make accept`` builds the NS = 128 testbench if needed and runs every run, and
``make accept-q``, ``accept-acquire``, ``accept-sweep``, ``accept-slips`` and ``accept-los`` run
one target. Each run is a make target of its own (``build/accept/ns128/acquire_03.result``, say),
so ``make -j8 accept`` runs eight at a time and ``make -j2 accept`` two, and a set that was
stopped resumes with the runs that have no result file yet. A run's stimulus and model are
prepared by their own rule and marked with ``prepared`` in the run folder, so a run whose result
file was removed repeats only its testbench and bit-true steps. ``make accept-prepare`` prepares
the selected runs without a testbench. ``make accept-clean`` removes every result. The summary of
a target is also written to ``build/accept/ns<NS>/summary_<target>.txt``. A run folder keeps the
generator's files, ``prepare.log``, ``run.log``, ``steps.txt``, ``accept.txt`` (the testbench's
cycles and flags) and ``beats.bin`` (every beat with its cycle, tuser and tlast). ``ACCEPT_BIN``
points the runs at another testbench binary built from this tree. ``ACCEPT_ARGS`` adds
testbench arguments to every run, such as ``ACCEPT_ARGS=+trace=256``, which leaves the loop trace
in ``trace.txt`` of each run folder. At NS = 128 every Python step
needs up to 4 GB, so the number of runs side by side is set by memory as much as by cores.

Results
~~~~~~~

Six NS = 128 runs were made on earlier RTL. There ``slips_01`` first never reached TRACK and
``q_qpsk_p0`` gave no Q-factor. Later, on the RTL with tg_mimo's CMA acquisition and before its
lane-phase lock metric and the four-pilot rule of tg_frm, ``los_01`` (TRACK 2,625 cycles after the
signal returns) and ``slips_01`` (20 of 20 steps corrected) passed with the bit-true model giving
the same beats, and ``q_qam16_m2500`` left block 43 of Y unflagged a quadrant off at cycle 16,210.

On the RTL of commit b9f836d the accuracy runs at +-2.5 GHz gave the following (``make NS=128
build/accept/ns128/<run>.result``, with stimulus and model made ahead of the build by that
commit's generator and model). Every run reaches TRACK in its first cold attempt with no timeout,
no unflagged block is a quadrant off, and the design's beats match the bit-true model in every
symbol.

============= ========== ============== ============== ============= ============== ====================
Run           TRACK      Unflagged BER  Model BER      Figure        Unflagged      Bit-true differences
              after                                                  blocks
              ENABLE
============= ========== ============== ============== ============= ============== ====================
q_qam16_m2500 9,995      2.12e-3        2.06e-3        -0.02 dB      49,809 of      0 of 7,109,172
              cycles     (Q 9.13 dB)    (Q 9.15 dB)                  51,156
                                                                     (49,736
                                                                     needed)
q_qam16_p2500 10,117     2.11e-3        2.06e-3        -0.03 dB      49,748 of      0 of 7,093,170
              cycles     (Q 9.13 dB)    (Q 9.15 dB)                  51,156
                                                                     (49,762
                                                                     needed)
q_qpsk_m2500  9,867      1.31e-4        1.23e-4        -0.04 dB      51,059 of      0 of 7,124,292
              cycles     (Q 11.25 dB)   (Q 11.29 dB)                 51,156
                                                                     (51,050
                                                                     needed)
q_qpsk_p2500  10,507     1.25e-4        1.23e-4        -0.01 dB      51,088 of      0 of 7,045,038
              cycles     (Q 11.28 dB)   (Q 11.29 dB)                 51,156
                                                                     (51,068
                                                                     needed)
============= ========== ============== ============== ============= ============== ====================

``q_qam16_m2500`` passes. ``q_qam16_p2500`` meets the figure but misses the unflagged count by 14
blocks, where it passed on the RTL of commit ba3b524. The design now flags 1,537 of its beats
against 1,442 before, and 1,518 against 1,433 in ``q_qam16_m2500``, while the model's own suspect
blocks moved only from 499 to 504 and from 502 to 511. Of the changes since, tg_frm's rule that
trusts a data block only when no quadrant changes up to the third pilot after it is the one that
flags more blocks for each wrong pilot. The run is listed in the known issues
(``accept_q_ns128``). Both DP-QPSK runs now pass. tg_cpr's doubt test at three quarters of the
lock ratio leaves 111 and 78 flagged beats, where the lock ratio itself flagged 706 and 648 on
the RTL of commit ba3b524. The testbench ran at 135 to 169 cycles per second at a load of about
8.

On the RTL of commit ba3b524 ``q_qam16_m2500`` and ``q_qam16_p2500`` pass (``make NS=128
build/accept/ns128/<run>.result``). Both reach TRACK in their first cold attempt with no timeout,
the Q-factor is 0.03 dB below the double-precision model's, every unflagged beat carries its sent
block and the design's beats match the bit-true model in every symbol.

============= ========== ============== ============== ============= ============== ====================
Run           TRACK      Unflagged BER  Model BER      Figure        Unflagged      Bit-true differences
              after                                                  blocks
              ENABLE
============= ========== ============== ============== ============= ============== ====================
q_qam16_m2500 10,053     2.13e-3        2.07e-3        -0.03 dB      49,888 of      0 of 7,100,856
              cycles     (Q 9.12 dB)    (Q 9.15 dB)                  51,156
                                                                     (49,766
                                                                     needed)
q_qam16_p2500 10,245     2.11e-3        2.05e-3        -0.03 dB      49,841 of      0 of 7,077,294
              cycles     (Q 9.13 dB)    (Q 9.16 dB)                  51,156
                                                                     (49,779
                                                                     needed)
============= ========== ============== ============== ============= ============== ====================

The design flags 2.5% and 2.6% of its beats and leaves no unflagged block a quadrant off and none
with more than a quarter of a polarization's bits wrong. The model locks its equalizer near
cycles 1,121 and 610, flags 502 and 499 of its blocks and reads ``MON_SNR`` 16.80 dB and
``MON_Q`` 9.57 dB on both. The generator took 61 s and 3.9 GB and the model 90 s and 3.4 GB per
run. The testbench ran at 141 and 136 cycles per second beside other jobs, and the bit-true step
took 35 to 45 s. The accuracy bench does not read the monitors, so the stimulus of
``q_qam16_m2500`` was also run with the link test (``+test=link_operating`` in a folder linked to
the run's inputs). It passes with ``MON_SNR`` 16.78 dB, ``MON_Q`` 9.54 dB and 11 slips in 884
superframes.

The DP-QPSK accuracy runs at 12 dB and +-2.5 GHz meet the figure on the same RTL but fail the
unflagged-block count. Both reach TRACK in their first cold attempt with no timeout, the
Q-factor is 0.03 and 0.05 dB below the model's, no unflagged block is a quadrant off, and the
design's beats match the bit-true model in every symbol.

============= ========== ============== ============== ============= ============== ====================
Run           TRACK      Unflagged BER  Model BER      Figure        Unflagged      Bit-true differences
              after                                                  blocks
              ENABLE
============= ========== ============== ============== ============= ============== ====================
q_qpsk_m2500  10,181     1.26e-4        1.20e-4        -0.03 dB      50,536 of      0 of 7,085,232
              cycles     (Q 11.27 dB)   (Q 11.30 dB)                 51,156
                                                                     (51,063
                                                                     needed)
q_qpsk_p2500  10,117     1.31e-4        1.21e-4        -0.05 dB      50,576 of      0 of 7,092,666
              cycles     (Q 11.25 dB)   (Q 11.29 dB)                 51,156
                                                                     (51,055
                                                                     needed)
============= ========== ============== ============== ============= ============== ====================

On that RTL the design flags 706 and 648 beats, in runs of five, where the model flags 22 and 24
blocks for its 11 and 12 wrong pilots. The bit-true model, run again with the suspect vectors of each stage
listed, places most of them at tg_cpr: after TRACK 384 and 355 of its output vectors are suspect,
in runs of three, so 128 and 118 single windows failed the QPSK lock test (``|S| / I`` below 0.5,
see the tg_cpr specification, section Lock). With tg_frm's OR over three vectors each of them
flags five beats, about 640 and 590 in all, and the few wrong pilots flag the rest. The
double-precision model has no such test, so the needed count, which comes from the model's own
flags, cannot be met by a design that flags its doubtful windows. The QPSK doubt test of the
later RTL above removes most of these flags. The testbench ran at 42 and 44 cycles per second at
a load of 30 to 56 on 8 cores.

The other 6 accuracy runs and the other 67 acceptance runs have not been made on either RTL, so
``make accept-q`` and ``make accept`` have no verdict.

On earlier RTL, before this tree's unit changes, both runs reached TRACK (13,129 and 34,013
cycles after ENABLE, the second in its third cold attempt) with BER 3.89e-3 and 3.83e-3,
``MON_SNR`` 16.26 dB and 54 to 90 slips, and were judged against the model before its timing loop
was mended, which locked in neither record.

Two link cases at NS = 128 test whether a static rotation costs Q-factor in DP-16QAM. They differ
only in the angle of a real rotation, 0.03 and 0.22 rad (``qam16_rot_003`` and
``qam16_rot_022``, 17 dB, +2.22 GHz, 500 kHz per laser, 10,000 ps/nm, seed 1), so their sampling
phase, noise and payload are the same. Both pass on the RTL of commit ba3b524 (``make top-test
NS=128 SEED=1 TEST=<case>``, its channel and model steps run on the run folder while the
testbench was built, then the testbench step).

============== ========== ============== ============== ======= ======== ======= ======== =========
Case           First beat Unflagged BER  Model BER      Flagged MON_SNR  MON_Q   CNT_SLIP Quadrant
                          (Q)            (Q)            beats                             off
============== ========== ============== ============== ======= ======== ======= ======== =========
qam16_rot_003  12,005     2.11e-3        2.04e-3        2.7%    16.79 dB 9.55 dB 9        0
                          (9.13 dB)      (9.16 dB)
qam16_rot_022  12,069     2.12e-3        2.04e-3        2.8%    16.78 dB 9.54 dB 16       0
                          (9.13 dB)      (9.16 dB)
============== ========== ============== ============== ======= ======== ======= ======== =========

The model reads ``MON_SNR`` 16.81 dB and ``MON_Q`` 9.58 dB on both channels and locks its
equalizer near cycles 592 and 628. The testbench allows 94,635 and 94,513 errors in the unflagged
bits and counts 59,032 and 59,065, and it places every unflagged beat against its sent block. The
slip counts cover 884 superframes each. The larger rotation now costs 0.01 dB on ``MON_Q``, where
the RTL before this tree's unit changes read 0.21 dB less at 0.22 rad and slipped 39 times
against 13. The testbench ran at 115 and 119 cycles per second beside other jobs.

On the RTL of commit b9f836d ``qam16_rot_022`` passes again (the testbench step on a channel and
model made ahead of the build with that commit's generator and model). Its first beat comes at
cycle 12,261, the BER of the unflagged bits is 2.11e-3 (Q 9.13 dB, 58,571 errors of 93,996
allowed) against 2.04e-3 (Q 9.16 dB) from the model, ``MON_SNR`` reads 16.78 dB and ``MON_Q``
9.55 dB against the model's 16.81 and 9.58 dB, 17 slips are counted in 884 superframes, 3.0% of
the beats are flagged and no unflagged block is a quadrant off. The testbench ran at 135 cycles
per second. ``qam16_rot_003`` passes as well, with its first beat at cycle 12,197, BER 2.11e-3
(Q 9.13 dB, 58,777 errors of 94,119 allowed) against 2.03e-3 (Q 9.17 dB), ``MON_SNR`` 16.78 dB
and ``MON_Q`` 9.55 dB, 13 slips, 2.7% of the beats flagged and no unflagged block a quadrant off,
at 155 cycles per second. On this RTL the rotation of 0.22 rad costs nothing that the monitors
show (``MON_Q`` 9.55 dB at both angles).

``make accept-ci`` was run with the judging rules above (LLR scale 128, sweep outcomes apart,
the warm path through LOS_HOLD), four steps per run, with these results at NS = 8. They are not
product figures.

=========== ====================================================================== ====== ======
Run         Figure at NS = 8                                                       Figure Checks
=========== ====================================================================== ====== ======
acquire_01  TRACK 13,677 cycles after ``CTRL.ENABLE`` (bound 960,000)              PASS   FAIL
acquire_02  TRACK 35,763 cycles after ``CTRL.ENABLE``                              PASS   FAIL
sweep_01    separated: TRACK at cycle 21,979, and both polarizations right in the  PASS   FAIL
            32 superframes of the last 2,048 cycles
sweep_02    no TRACK in 100,000 cycles (acquisition failure, not counted)          FAIL   FAIL
sweep_03    no TRACK in 100,000 cycles (acquisition failure, not counted)          FAIL   FAIL
sweep_04    no TRACK in 100,000 cycles (acquisition failure, not counted)          FAIL   FAIL
slips_01    20 of 20 steps corrected within 128 symbols                            PASS   FAIL
los_01      TRACK 8,598 cycles after the signal returns (bound 160,000), through   PASS   FAIL
            LOS_HOLD and with no cold start
=========== ====================================================================== ====== ======

Every run fails its other checks on the missing bit-true comparison and on nothing else. The
sweep target therefore reads no source loss in 4 cases, with 3 acquisition failures that leave
it failed. In the three failed cases timing lock drops within 500 cycles of every entry to
EQUALIZE, and the sequencer goes from TIMING through EQUALIZE and HOLDOVER to COLD over and
over, as described below for the earlier runs. The eight runs simulated 526,062 cycles in 366 s
of testbench time (1,436 cycles per second on the loaded build machine).

The full set at NS = 8, run once before the steps were recorded apart, gave the figures below
with bounds scaled as above (``make NS=8 ACCEPT_SET=full ACCEPT_ONLY=<target> accept-summary``).

================== ================================================================ ======
Make target        Figure at NS = 8                                                 Result
================== ================================================================ ======
``accept-q``       DP-QPSK at 0 GHz: -1.38 dB (design 9.79 dB, model 11.17 dB),     FAIL
                   with one unflagged block a quadrant off. The other nine runs
                   give no Q-factor. The model loses the carrier on DP-16QAM and
                   beyond 2 GHz. Of those nine the design reaches TRACK only on
                   DP-16QAM at 0 GHz, where its BER is 3.7e-2 and 183 unflagged
                   blocks are a quadrant off.
``accept-acquire`` 4 of 16 seeds reach TRACK (21,295 to 69,035 cycles), each with    FAIL
                   every complete superframe unmatched. The other 12 reach no
                   TRACK in 100,000 cycles.
``accept-sweep``   source loss in 40 of 40 cases. 38 reach no TRACK in 100,000      FAIL
                   cycles (timing lock drops each time EQUALIZE starts), and two
                   reach TRACK with every complete superframe unmatched.
``accept-slips``   60 of 200 steps corrected within 128 symbols. Every step of the  FAIL
                   three runs that lock aligned is corrected, and the other seven
                   lock with X wrong.
``accept-los``     TRACK 19,888 cycles after the signal returns, but only after a   FAIL
                   cold start, and one beat leaves unflagged as the loss starts.
================== ================================================================ ======

The NS = 8 accuracy set was run again against the present double-precision model (``make -j3
NS=8 ACCEPT_SET=full ACCEPT_ONLY=q accept-summary JOBS=2``), on the branch that merges the tg_frm
design at "tg_frm specification: line wrap, the slip counter of the measured runs", the tg_foe
design at "tg_foe specification: spread of the fine term at s = 7 rounded as computed", the
tg_mimo design of the main line at "README: CI run time" and the ``CD_INJECT`` design at
"tg_demap: QPSK keep pattern as a constant". These are NS = 8 figures with the LLR scale at 128,
not product figures. The target fails. Four DP-QPSK runs meet it, and ``q_qpsk_m5000`` reaches no
TRACK in 60,000 cycles, as ``freq_qpsk_m5000`` reaches no frame lock. Of the DP-16QAM runs,
``q_qam16_p0`` and ``q_qam16_p5000`` are within 0.5 dB of the model and the other three are 0.52
and 0.53 dB below it and short of the unflagged blocks they need. Every 16QAM run leaves 1 to 19
unflagged blocks a quadrant off, and in every 16QAM run the bit-true model differs from the
design in 51 to 94 symbols (see the known issues). The QPSK runs match the bit-true model in
every symbol. The ten runs simulated 594,976 cycles in 1,457 s of testbench time.

============= ========= ========= ======== ================ ====== ========== ===========
Run           Design Q  Model Q   Figure   Unflagged blocks Needed A quadrant Bit-true
                                                                   off        differences
============= ========= ========= ======== ================ ====== ========== ===========
q_qpsk_m5000  ..        11.29 dB  ..       ..               ..     ..         ..
q_qpsk_m2500  11.16 dB  11.33 dB  -0.17 dB 43,708 of 43,722 43,692 0          0
q_qpsk_p0     10.78 dB  10.77 dB  +0.02 dB 43,668 of 43,722 43,649 0          0
q_qpsk_p2500  11.41 dB  11.38 dB  +0.04 dB 43,716 of 43,722 43,692 0          0
q_qpsk_p5000  11.72 dB  11.31 dB  +0.41 dB 10,080 of 10,080 10,066 0          0
q_qam16_m5000 8.39 dB   8.92 dB   -0.53 dB 41,464 of 41,958 41,466 1          51
q_qam16_m2500 8.51 dB   9.04 dB   -0.52 dB 42,009 of 42,462 42,031 4          83
q_qam16_p0    7.90 dB   8.39 dB   -0.49 dB 42,330 of 43,218 42,236 19         94
q_qam16_p2500 8.46 dB   8.98 dB   -0.52 dB 42,980 of 43,470 42,990 7          70
q_qam16_p5000 8.76 dB   8.95 dB   -0.19 dB 43,312 of 43,722 43,261 1          84
============= ========= ========= ======== ================ ====== ========== ===========

``q_qpsk_p5000`` reached TRACK only at cycle 49,137, so it counts fewer blocks. Against the
earlier model (below) the DP-QPSK figures were within 0.22 dB as well, and the DP-16QAM figures
ranged from -0.22 to -0.73 dB. The present figures come from a model that runs the design's
algorithms and settings, so the 16QAM gap of about 0.5 dB is the design's fixed-point loss, or
one of the differences listed with the model, rather than a difference of algorithm.

Before that, with the earlier model and RTL, the accuracy set was run at NS = 8 with the LLR scale of 128 and the unflagged share above
(``make -j2 NS=8 ACCEPT_SET=full ACCEPT_ONLY=q accept-summary``). Every run reached TRACK and
gave a Q-factor. The five DP-QPSK runs meet the target. Of the DP-16QAM runs, two meet it,
``q_qam16_m5000`` is within the margin but 4 blocks short of the unflagged blocks it needs, and
``q_qam16_m2500`` and ``q_qam16_p5000`` are more than 0.5 dB below the model. Every 16QAM run
and ``q_qpsk_m2500`` also leave unflagged blocks a quadrant off, which the slips of the 16QAM
link tests also show, and every run fails its other checks on the missing bit-true comparison.
The ten runs simulated 594,976 cycles in 418 s of testbench time.

============= ========= ========= ======== ================ ====== ==========================
Run           Design Q  Model Q   Figure   Unflagged blocks Needed Unflagged blocks a
                                                                   quadrant off
============= ========= ========= ======== ================ ====== ==========================
q_qpsk_m5000  11.14 dB  11.02 dB  +0.13 dB 43,692 of 43,722 43,662 0
q_qpsk_m2500  10.97 dB  11.00 dB  -0.03 dB 43,673 of 43,722 43,668 1
q_qpsk_p0     10.72 dB  10.69 dB  +0.03 dB 21,559 of 21,609 21,532 0
q_qpsk_p2500  11.19 dB  11.07 dB  +0.12 dB 43,704 of 43,722 43,686 0
q_qpsk_p5000  11.29 dB  11.07 dB  +0.22 dB 43,708 of 43,722 43,689 0
q_qam16_m5000 8.92 dB   9.31 dB   -0.39 dB 43,303 of 43,722 43,307 1
q_qam16_m2500 8.64 dB   9.31 dB   -0.67 dB 43,280 of 43,722 43,297 3
q_qam16_p0    8.28 dB   8.50 dB   -0.22 dB 42,892 of 43,722 42,283 11
q_qam16_p2500 8.91 dB   9.31 dB   -0.40 dB 43,344 of 43,722 43,291 3
q_qam16_p5000 8.57 dB   9.30 dB   -0.73 dB 43,293 of 43,722 43,284 2
============= ========= ========= ======== ================ ====== ==========================

At the reset scale of 32 the same runs had read 6.1 to 6.8 dB for the design and 6.8 to 7.4 dB
for the model in 16QAM, because most of the counted errors were erasures. ``q_qpsk_p0`` reached
TRACK only at cycle 37,413, so fewer blocks could follow it.

The model is no reference for the loss-of-signal run. Over the 85,328 cycles of noise it loses
the frame, before these changes as after them, and the ``los`` target does not use its result.

The sweep runs fail on timing and not on the equalizer. A sweep point's rotation alone is
enough: sweep case 1's stimulus (seed 101) with the DGD, PDL, offset and linewidth removed one
at a time, 30,000 cycles at NS = 8, gave the following.

================================= ===============================================================
Channel at 20 dB                  Sequencer path
================================= ===============================================================
53 degrees, 2 dB, 60 ps, 1 GHz,   TIMING, EQUALIZE, HOLDOVER 6 cycles later, again and again,
1 MHz (sweep case 1)              then COLD
the same without the offset       as above
53 degrees, 1 GHz, 1 MHz          COLD, then timing lock drops in SOURCE again and again
53 degrees only                   EQUALIZE at 8,401, HOLDOVER at 8,411, again and again
60 ps at 45 degrees only          EQUALIZE and HOLDOVER in turn, then no timing lock in the
                                  16,384 cycles of TIMING
60 ps at 0 degrees only           TRACK at cycle 12,043
1 GHz and 1 MHz only              TRACK at cycle 11,853
================================= ===============================================================

The lock detector of tg_tr takes its contrast on ``|I| + |Q|``. Behind a real rotation ``a``
of the two QPSK polarizations, each component at a symbol instant is ``cos(a) s1 + sin(a) s2``,
whose mean magnitude falls towards that of the midpoints. On the test pulse (root-raised-cosine,
roll-off 0.1) the contrast is 21% of the symbol-instant level at 0 degrees, 3.4% at 35, 1% at
53 and -11.5% at 45 degrees, while a contrast on ``|I|^2 + |Q|^2`` stays at 5% at every angle.

The bit-true model of tg_tr behaves the same way, so the fault lies in the specified detector and
not in its RTL. ``make accept-front RUN=<run folder>`` runs the front of the model (tg_ingress,
the pre-rotator, tg_cdc and tg_tr) on a run folder with the register reset values and the
commands of one cold start, and reports how often ``tr_lock`` rose. ``OFFSET_HZ`` sets the
pre-rotator's word to a given offset, as a settled coarse correction would. The rotation-only
stimuli are the sweep case with the other impairments removed, for example
``python3 dv/py/channel.py --case dv/tests/cases/accept_sweep.json --ns 8 --seed 101 --cycles
12000 --rotation-deg 45 --pdl-db 0 --dgd-ps 0 --freq-offset-hz 0 --linewidth-hz 0 --out <folder>``.

====================================== ========= ===================================================
Stimulus at NS = 8                     Cycles    ``tr_lock`` in the model
====================================== ========= ===================================================
rotation 0 or 30 degrees only          12,000    rises once at cycle 534 and holds
rotation 40 or 45 degrees only         12,000    never rises
rotation 53 degrees only               30,000    rises 80 times, high in 22% of the cycles
60 ps at 0 degrees only                30,000    rises once and holds
sweep case 1 at 30,000 cycles          30,000    rises 22 times
sweep cases 1 to 4, 1 GHz removed      100,000   rises 81 to 226 times
acquisition seeds 1 and 2              100,000   rises 92 and 192 times
the same, offset removed               100,000   rises once each and holds
at NS = 128, rotation 0 degrees only   10,000    rises once and holds
at NS = 128, rotation 45 degrees only  10,000    never rises
at NS = 128, rotation 53 degrees only  10,000    rises once and falls 2 cycles later
====================================== ========= ===================================================

At NS = 128 a block of the lock detector holds 64 slots, and the rotation still removes the
contrast. The acquisition seeds also lose their clock tone to the carrier offset at the CD filter,
which the pre-rotator removes. With the offset taken out ahead of tg_cdc their timing holds, while the
sweep cases keep dropping it.

Before the coarse correction moved ahead of the CD equalizer, ``make accept-ci`` failed on
acquisition (0 of 2), the sweep and the warm restart, and passed the phase steps. The full
phase-step set was run again at NS = 8 with the rules above (``make -j2 NS=8 ACCEPT_SET=full
ACCEPT_ONLY=slips accept-summary``) and corrects 200 of 200 steps within 128 symbols, with every
run failing its other checks on the missing bit-true comparison alone. Sweep cases 5 to 8 were
run as well (``make -j2 NS=8 build/accept/ns8/sweep_05.result`` and so on). None of them reaches
TRACK in 100,000 cycles, each with timing lock falling soon after EQUALIZE starts, so over cases
1 to 8 the sweep reads no source loss in 8 cases with 7 acquisition failures. Acquisition seeds
3 to 8 were run the same way. Seven of the eight seeds reach TRACK within 12,241 to 35,763
cycles (bound 960,000), and seed 7 (1.37 GHz, -183.1 ppm) reaches no TRACK in 100,000 cycles,
because timing lock falls each time EQUALIZE starts, while the model locks its equalizer near
cycle 15,677. The other 32 sweep cases and seeds 9 to 16 have not been run again since. The
assertion failures at the first clock edges that the runs with a seed other than 1 showed then
(from the random initial state while ``rst_n`` was low) did not recur in the runs above.

The runs above were made with the L1 contrast alone. The lock detector now also takes a contrast
on the energy ``|X|^2 + |Y|^2``, which the rotation leaves alone (tg_tr specification, Lock
detector), and the same front of the model then gives the following.

====================================== ========= ===================================================
Stimulus at NS = 8                     Cycles    ``tr_lock`` in the model
====================================== ========= ===================================================
rotation 45 or 53 degrees only         30,000    rises once at cycle 534 and holds
sweep cases 1 to 3                     100,000   rises once or twice and holds
sweep case 4                           100,000   rises 40 times, high in 64% of the cycles
sweep case 4, 1 GHz removed            100,000   rises 7 times, high in 97% of the cycles
====================================== ========= ===================================================

``make accept-ci`` on the sweep subset (``make NS=8 ACCEPT_SET=ci ACCEPT_ONLY=sweep
accept-summary``) then brings all four cases to TRACK, between cycles 12,535 and 16,939, and
only case 4 (54 degrees, 3 dB of PDL, 70 ps of DGD) ends in source loss after a later cold
start. Timing lock still drops a few times in its EQUALIZE states.

Since tg_ingress drops the GSOP results taken during a loss of signal and tg_tr's proportional
path comes back when the sequencer's freewheel ends, the warm restart of ``make accept-ci`` reaches
TRACK 2,674 cycles after the signal returns (NS = 8).


The whole acquisition and sweep sets were run again at NS = 8 on the RTL of commit 9747749, two
runs at a time (``make -j2 NS=8 ACCEPT_SET=full ACCEPT_ONLY=acquire accept-summary``, and the same
with ``ACCEPT_ONLY=sweep``). The testbench and the bit-true model were built from that commit and
given to the runs by ``ACCEPT_BIN`` and ``ACCEPT_BITTRUE``. The bit-true step of every run was
repeated afterwards on the same design output. In the first pass cases 27 to 40 had picked up a
model already changed for the new timing detector, and a new summary line of the testbench had
hidden the sequencer path from the comparison. These are NS = 8 figures with the bounds scaled in symbols, and they do
not stand for the product.

================== ====================================================================== ======
Make target        Figure at NS = 8                                                       Result
================== ====================================================================== ======
``accept-acquire`` 15 of 16 seeds reach TRACK, 11,677 to 17,845 cycles after              FAIL
                   ``CTRL.ENABLE`` (bound 960,000). Seed 7 reaches no TRACK in 100,000
                   cycles. Seed 4 reaches TRACK but delivers 13 unflagged superframes
                   that match no transmitted one
``accept-sweep``   no source loss in 40 cases. 37 cases are separated, cases 14 and 28    FAIL
                   reach no TRACK and case 22 ends with neither outcome, so the target
                   fails on the three cases that show nothing about their sources
================== ====================================================================== ======

Every other check passed, the bit-true comparison included, and the design and the bit-true
model took the same sequencer path in every run. The runs that fail were traced with
``+trace=<N>`` in a copy of their run folder, and each fails at one stage:

============ ====================================== ================================================
Run          Channel                                Stage that fails
============ ====================================== ================================================
acquire_07   12 dB, +1.37 GHz, -183.1 ppm           EQUALIZE. Timing lock holds with the loop near
                                                    the channel's clock, but the tg_mimo metric stays
                                                    at 4,900 to 9,500 against its threshold of 3,072
                                                    and each of three EQUALIZE states times out after
                                                    32,768 cycles. The coarse estimate differs at
                                                    each attempt, and the third one is within 0.05 GHz
acquire_04   12 dB, -0.243 GHz, -64.6 ppm           FINE and PHASE. TRACK at cycle 12,293 with the
                                                    whole offset in the fine term (coarse word 0, as
                                                    specified below 2^18). Over the next 960 cycles
                                                    645 beats are flagged, 468 events are lost and 14
                                                    superframes leave with 19 to 35% of their
                                                    unflagged bits wrong, blocks a quadrant off that
                                                    are not flagged. The frame is then lost and found
                                                    again 192 cycles later
sweep_14     45 degrees, 2 dB, 20 ps                EQUALIZE, as acquire_07 (metric 5,500 to 6,500)
sweep_22     40 degrees, 3 dB, 70 ps                TIMING. TRACK at cycle 15,091, but timing lock
                                                    falls in TRACK 136 cycles later and again at
                                                    18,599, and HOLDOVER, EQUALIZE and SOURCE fill
                                                    the last 2,048 cycles
sweep_28     46 degrees, 2 dB, 80 ps                EQUALIZE, two timeouts, and the third attempt
                                                    reaches SOURCE only 22,800 cycles into EQUALIZE
============ ====================================== ================================================

The double-precision model recovers every one of these runs (Q 10.7 to 13.5 dB), and the bit-true
model fails them the same way as the design, so the faults lie in the specified behaviour of the
units named and not in their RTL.

The runs that failed were repeated on the determinant detector (tg_tr of commit 6763d3f and
tg_ingress of 64ab5a7, merged at baa8520) with the same stimulus, the testbench and bit-true model
of that merge given by ``ACCEPT_BIN`` and ``ACCEPT_BITTRUE`` and ``BUILD=build/tr``. The bit-true
step was repeated once the model followed the design.

============ ============================================================================ ======
Run          Figure at NS = 8                                                             Result
============ ============================================================================ ======
acquire_04   TRACK 12,325 cycles after ``CTRL.ENABLE``, 31 complete superframes,          PASS
             none suspect and none a quadrant off, every delivered symbol as in
             the model
acquire_07   no TRACK: three EQUALIZE timeouts and a HOLDOVER timeout                     FAIL
sweep_14     no TRACK: EQUALIZE times out twice and is still running at the end           FAIL
sweep_22     separated, every delivered symbol as in the model                            PASS
sweep_28     no TRACK: two EQUALIZE timeouts, SOURCE only at cycle 99,443                 FAIL
============ ============================================================================ ======

Over the whole sets that makes 15 of 16 acquisition seeds in TRACK with no other fault and 38 of
40 sweep cases separated with no source loss, if the runs that passed before pass again (they were
not repeated). The three failures left are all tg_mimo's equalizer not locking within EQUALIZE,
with timing locked.

The acquisition, sweep and accuracy sets were run again at NS = 8 on the RTL of commit ae04e85,
three runs at a time and each with a loop trace (``make -j3 NS=8 ACCEPT_SET=full
ACCEPT_ONLY=<target> ACCEPT_ARGS=+trace=256 accept-summary``, with the earlier failures first).
The judge counted rotated blocks by the turned-copy rule and searched every transmitted
superframe only from 64 unflagged bits on (see Invariants). All 16 acquisition seeds and all 10
accuracy runs were made, and 25 of the 40 sweep cases. The other sweep cases were not made in
the time the shared machine gave the set. The acquisition target fails, with its figure met in 15
of 16 runs and the other checks passed in 14 of 16. The accuracy target fails, with its figure met
in 6 of 10 runs and the other checks passed in 4 of 10. The sweep target fails on cases 14, 22 and
28 whatever the cases not made give. These are NS = 8 figures with the bounds scaled in symbols,
and they do not stand for the product. The TRACK column counts cycles from ``CTRL.ENABLE``,
against a bound of 960,000.

==== ============ =========== =========== ============== ====== ===================================
Seed Offset (GHz) Clock (ppm) ``|M11|^2`` TRACK (cycles) Result Cause
==== ============ =========== =========== ============== ====== ===================================
1    +2.30        +77.4       0.63        17,845         pass
2    +4.42        -176.1      0.45        17,827         pass
3    +1.91        +169.0      0.09        12,561         pass
4    -0.24        -64.6       0.78        12,133         fail   X aligned one symbol late (framing)
5    +1.02        +92.3       0.28        12,383         pass
6    -3.88        -156.5      0.40        13,117         pass
7    +1.37        -183.1      0.47        none           fail   EQUALIZE timeouts (equalizer)
8    -4.52        -72.3       0.76        12,179         pass
9    -2.89        +110.5      0.28        12,573         pass
10   +2.97        -131.3      0.70        12,877         pass
11   -3.60        -52.0       0.90        12,009         pass
12   +0.30        +16.9       0.03        11,677         pass
13   -1.20        -27.3       0.74        11,881         pass
14   -1.39        -90.2       0.96        11,893         pass
15   +1.21        -92.3       0.41        12,913         pass
16   -0.81        +5.0        0.16        11,883         pass
==== ============ =========== =========== ============== ====== ===================================

==== ============== ======== ======== ============== ========== ====== ==================================
Case Rotation (deg) PDL (dB) DGD (ps) TRACK (cycles) Outcome    Result Cause
==== ============== ======== ======== ============== ========== ====== ==================================
1    53             2        60       11,697         separated  pass
2    49             2        80       17,219         separated  pass
3    36             2        20       11,867         separated  pass
4    54             3        70       13,833         separated  pass
5    44             3        60       30,323         separated  pass
6    50             3        10       12,417         separated  pass
7    50             2        50       12,583         separated  pass
8    38             2        70       28,399         separated  pass
9    43             2        10       22,481         separated  pass
10   51             2        20       12,729         separated  pass
11   37             2        50       12,275         separated  pass
12   49             2        60       12,143         separated  pass
13   36             2        10       11,885         separated  pass
14   45             2        20       none           no-track   fail   EQUALIZE timeouts (equalizer)
15   46             3        10       41,257         separated  pass
16   38             3        50       12,413         separated  pass
17   47             3        20       24,091         separated  pass
18   44             3        40       47,831         separated  pass
19   39             3        20       14,717         separated  pass
20   41             3        30       11,981         separated  pass
21   46             3        40       45,285         separated  pass
22   40             3        70       14,931         no-payload fail   timing lock lost in TRACK (timing)
23   39             2        50       12,149         separated  pass
24   48             3        30       11,819         separated  pass
28   46             2        80       none           no-track   fail   EQUALIZE timeouts (equalizer)
==== ============== ======== ======== ============== ========== ====== ==================================

Every accuracy run reached the same figures as the earlier run on the same stimulus above, to the
unflagged block and the bit-true difference, so the units that set them have not changed since.
``q_qpsk_p5000`` reached TRACK only after two EQUALIZE timeouts and counts a quarter of the blocks.

============= ======== ======== ======== ============== ================ ====== ==================== ======
Run           Design Q Model Q  Figure   TRACK (cycles) Unflagged blocks Needed Bit-true differences Result
============= ======== ======== ======== ============== ================ ====== ==================== ======
q_qam16_m5000 8.39 dB  8.92 dB  -0.53 dB 16,565         41,464 of 41,958 41,466 51                   fail
q_qam16_m2500 8.51 dB  9.04 dB  -0.52 dB 16,049         42,009 of 42,462 42,031 83                   fail
q_qam16_p0    7.90 dB  8.39 dB  -0.49 dB 15,281         42,330 of 43,218 42,236 94                   fail
q_qam16_p2500 8.46 dB  8.98 dB  -0.52 dB 15,023         42,980 of 43,470 42,990 70                   fail
q_qam16_p5000 8.76 dB  8.95 dB  -0.19 dB 14,191         43,312 of 43,722 43,261 84                   fail
q_qpsk_m5000  ..       11.29 dB ..       none           ..               ..     ..                   fail
q_qpsk_m2500  11.16 dB 11.33 dB -0.17 dB 11,883         43,708 of 43,722 43,692 0                    pass
q_qpsk_p0     10.78 dB 10.77 dB +0.02 dB 11,885         43,668 of 43,722 43,649 0                    pass
q_qpsk_p2500  11.41 dB 11.38 dB +0.04 dB 12,013         43,716 of 43,722 43,692 0                    pass
q_qpsk_p5000  11.72 dB 11.31 dB +0.41 dB 48,977         10,080 of 10,080 10,066 0                    pass
============= ======== ======== ======== ============== ================ ====== ==================== ======

The failures have five causes, each read from the sequencer path, the register reads, the loop trace
and the delivered beats.

Equalizer
   ``acquire_07``, ``sweep_14`` and ``sweep_28`` keep timing lock through three EQUALIZE states of
   32,768 cycles each, and the tg_mimo metric settles between about 5,500 and 7,700 in them, above
   the lock threshold of 3,072 (the third state of ``sweep_28`` reaches SOURCE at cycle 97,517, too
   late for the record). Every timeout goes through COLD, so each attempt starts again from the
   reset taps. The double-precision model, which runs the design's algorithms without the timeouts,
   settles its equalizer near cycle 42,000 in ``acquire_07`` and near cycle 68,000 in ``sweep_28``,
   and not at all in ``sweep_14`` (BER 0.53). An EQUALIZE state of 32,768 cycles (131,072 symbols
   per polarization at NS = 8) is therefore too short for these states on the design's algorithms.
   Each of them splits both sources about evenly between the outputs of the reset taps (``|M11|^2``
   of 0.47 in ``acquire_07``, 45 and 46 degrees in the sweep cases).

Framing
   ``acquire_04`` reaches TRACK, and in the 13 complete superframes that follow Y is right in every
   symbol while X is one data symbol late, in a quadrant that changes from block to block. Most
   blocks are flagged as slips, but 1 to 21 beats of each superframe leave unflagged with X wrong.
   tg_frm then loses the frame (REHUNT at cycle 13,253) and locks right at cycle 13,451. This is the
   NS = 8 ambiguity of the X header that the tg_frm specification describes under Lock, and the
   bit-true model delivers the same beats.

Timing
   ``sweep_22`` reaches TRACK, but timing lock falls 136 cycles later and again at cycle 18,599, so
   HOLDOVER, EQUALIZE and SOURCE fill the last 2,048 cycles and 15 of the 16 superframes that a
   separated case needs arrive. The L1 lock contrast of tg_tr reads about -60 to 140 in TRACK,
   against 300 to 480 on the acquisition seeds. The double-precision model decodes the case with no
   error.

Coarse frequency
   ``q_qpsk_m5000`` reaches no TRACK, as ``freq_qpsk_m5000`` reaches no frame lock (design review
   R23): timing lock rises before the pre-rotator word loads and falls into HOLDOVER, and the
   attempts end in five HOLDOVER and EQUALIZE timeouts. The model gives Q 11.29 dB.

16QAM accuracy
   ``q_qam16_m5000``, ``q_qam16_m2500`` and ``q_qam16_p2500`` read 0.52 to 0.53 dB below the model
   and are 2, 22 and 10 blocks short of the unflagged blocks they need. Every 16QAM run also differs
   from the bit-true model in 51 to 94 symbols. In each run the first difference is a single LLR of
   a level bit (b1 or b3) one step apart, 5 against 6, with the other three LLRs of the symbol equal
   (``q_qam16_m5000``: 0xa769 in the model, 0xa759 in the design). The QPSK runs match the bit-true
   model in every symbol.

   We traced the pattern on ``freq_qam16_0`` with the balanced training seeds (``make bittrue-top
   NS=8 SEED=1 TEST=freq_qam16_0``, 118 of 270,468 symbols differ). The output of tg_cpr is turned
   by whole quarter turns against the model's from its first vector, a half turn on X and a quarter
   turn on Y, while tg_mimo and tg_foe agree. tg_cpr starts its unwrap on the sixth input vector
   after its restart, as its specification says, and that vector and its window lie among the first
   ten vectors from tg_foe after the cold start, which carry no real data yet (leftover pipeline
   contents in the design, zeros in the model, and not compared). Given the design's own tg_foe
   vectors, the tg_cpr model reproduces the design's tg_cpr output bit for bit (3,729 vectors).
   tg_frm takes the quarter turns out exactly, but the derotation rounds half up, so a value at a
   tie (x.5) comes out one LSB apart after the turn (189 components). Each of the 16 single-LLR
   differences is such a tie at ``|y| = 633.5``, which is the step of b1 and b3 from 5 to 6 at an
   LLR scale of 128, and the other ties cross no LLR step. The other 102 symbols are nine
   beats whose suspect flag differs (eight of them in pairs whose second beat is turned by a
   quarter), each following a known symbol with a component of exactly 0, whose sign decision is
   not symmetric under a quarter turn either. tg_demap and its model agree, also with components
   spread across the ring threshold (``make mcheck-demap NS=8``). Neither unit departs from its
   specification. The chain leaves those first vectors undefined, and the quadrant of the whole run
   follows from them.

   The tg_cpr specification now lets the first 16 input vectors after reset or a restart go by
   before any estimate reaches them (Unwrap), and the bit-true model follows it. With that tg_cpr
   and the tg_mimo of the geared level start, ``make bittrue-top NS=8 SEED=1`` gives the design's
   beats in every symbol on ``freq_qam16_0`` (273,870 symbols), ``clean`` (164,550),
   ``escalation`` (236,472) and ``qpsk_state_45`` (226,998), and tg_mimo, tg_foe and tg_cpr agree
   in every vector compared. The other tests above were not run again on that tree. Of these
   runs only ``clean`` and ``escalation`` were repeated after the settled flag of tg_mimo came in
   (``python3 dv/regress.py --only bittrue``), and both pass.

The failed runs and the accuracy set were repeated on the tree that merges tg_mimo of commit 2070736
("tg_mimo: CMA steps its gradient lane, and the first lock after a taps reset must come within 8,192
adapting vectors") into ae04e85. That tree was built on its own (``BUILD=bld``) and given the same
stimulus and model, and it is not merged into this line. Its bit-true model does not follow that
tg_mimo, so every run that delivers beats fails its bit-true check, and the tables below give the
figures as the judge reads them apart from that check.

==== ============ =========== =========== ============== ====== =======================
Seed Offset (GHz) Clock (ppm) ``|M11|^2`` TRACK (cycles) Result Cause
==== ============ =========== =========== ============== ====== =======================
4    -0.24        -64.6       0.78        12,517         fail   bit-true only
7    +1.37        -183.1      0.47        none           fail   lock window (equalizer)
==== ============ =========== =========== ============== ====== =======================

==== ============== ======== ======== ============== ========== ====== ==================================
Case Rotation (deg) PDL (dB) DGD (ps) TRACK (cycles) Outcome    Result Cause
==== ============== ======== ======== ============== ========== ====== ==================================
14   45             2        20       none           no-track   fail   EQUALIZE timeouts (equalizer)
22   40             3        70       13,523         no-payload fail   timing lock lost in TRACK (timing)
28   46             2        80       none           no-track   fail   lock window (equalizer)
==== ============== ======== ======== ============== ========== ====== ==================================

============= ======== ======== ======== ============== ================ ====== ==================== ======
Run           Design Q Model Q  Figure   TRACK (cycles) Unflagged blocks Needed Bit-true differences Result
============= ======== ======== ======== ============== ================ ====== ==================== ======
q_qam16_m5000 8.99 dB  8.92 dB  +0.07 dB 14,383         43,325 of 43,722 43,211 264,188              fail
q_qam16_m2500 8.99 dB  9.04 dB  -0.05 dB 14,707         43,333 of 43,722 43,279 262,194              fail
q_qam16_p0    8.47 dB  8.39 dB  +0.08 dB 13,805         42,935 of 43,722 42,729 267,652              fail
q_qam16_p2500 9.04 dB  8.98 dB  +0.06 dB 13,551         43,352 of 43,722 43,240 269,073              fail
q_qam16_p5000 9.07 dB  8.95 dB  +0.12 dB 13,871         43,342 of 43,722 43,261 267,123              fail
q_qpsk_m5000  ..       11.29 dB ..       none           ..               ..     ..                   fail
q_qpsk_m2500  11.18 dB 11.33 dB -0.15 dB 12,011         43,708 of 43,722 43,692 214,286              fail
q_qpsk_p0     10.78 dB 10.77 dB +0.02 dB 11,949         43,654 of 43,722 43,649 215,811              fail
q_qpsk_p2500  11.38 dB 11.38 dB +0.01 dB 12,077         43,710 of 43,722 43,692 213,607              fail
q_qpsk_p5000  11.65 dB 11.31 dB +0.33 dB 48,977         10,080 of 10,080 10,066 591                  fail
============= ======== ======== ======== ============== ================ ====== ==================== ======

With that tg_mimo every DP-16QAM run meets the figure (-0.05 to +0.12 dB, each over the unflagged
blocks it needs), the DP-QPSK runs keep theirs (-0.15 to +0.33 dB), and ``q_qpsk_m5000`` still
reaches no TRACK. In ``acquire_07`` the equalizer now converges inside the first EQUALIZE state (metric below
3,072 at cycle 21,759, 13,244 cycles into the state, and near 1,800 after it), and in ``sweep_28``
inside each state (below 3,072 28,880 and 25,972 cycles into the first two, near 600 after).
``mimo_lock`` never rises in either, as the rule that the first lock after a taps reset must come
within 8,192 adapting vectors gives, and every EQUALIZE state still times out. ``sweep_14`` stays
near 5,500 as before. ``acquire_04`` reached TRACK at a different cycle with every superframe
matched. tg_frm is the same in both trees, so the framing ambiguity remains and only did not occur
in that run. ``sweep_22`` loses timing lock at the same cycle as before.

The acquisition, sweep and accuracy sets were run again at NS = 8 on a tree that holds the
determinant timing detector of tg_tr with the tg_seq changes that go with it, the best-count
header hunt of tg_frm, the bit-true models of both, and the tg_mimo changes above (CMA steps its
gradient lane, and the first lock after a taps reset must come within 8,192 adapting vectors).
The testbench and the bit-true model were built from that tree. Every run is the rule that
``make -j3 NS=8 ACCEPT_SET=full ACCEPT_ONLY=<target> ACCEPT_ARGS=+trace=256 accept-summary``
makes for it, three at a time, with the failures of the earlier runs first, then the sweep cases
never run before, then the rest. The summaries come from the same judge, in which a run that was
not made counts as failed. On the loaded shared machine the model step took 1.3 to 26 minutes a
run, and 55 of the 66 runs of the three sets were made in the time given: all 16 acquisition
seeds, all 10 accuracy runs and 29 of the 40 sweep cases (1 to 11, 14, 22 and 25 to 40). Sweep
cases 12, 13, 15 to 21, 23 and 24 were not made, and the phase-step and loss-of-signal sets were
not run on this tree. These are NS = 8 figures with the bounds scaled in symbols, and they do not
stand for the product.

The TRACK column counts cycles from ``CTRL.ENABLE``, against a bound of 960,000. The unflagged bits
wrong are those of the complete superframes that end after TRACK, and they are noise errors at
the channel's SNR (the model reads a BER of about 1.2e-4 on the acquisition seeds).

================== ====================================================================== ======
Make target        Figure at NS = 8                                                       Result
================== ====================================================================== ======
``accept-acquire`` 15 of 16 seeds reach TRACK, 11,809 to 15,521 cycles after              FAIL
                   ``CTRL.ENABLE``, and pass every other check. Seed 7 reaches no TRACK
                   in 100,000 cycles
``accept-sweep``   no source loss in the 29 cases made. 26 are separated, cases 9, 14     FAIL
                   and 28 reach no TRACK, and case 35 is separated but fails its
                   bit-true check. The 11 cases not made count as failed
``accept-q``       figure met in 10 of 10 runs (DP-QPSK -0.11 to +0.02 dB, DP-16QAM       FAIL
                   -0.20 to +0.07 dB, each over the unflagged blocks it needs). The
                   other checks pass in 4 of 10, and the bit-true comparison fails in
                   the five DP-16QAM runs and in ``q_qpsk_p0``
================== ====================================================================== ======

==== ============ =========== ============== ==================== ==================== ====== =============================
Seed Offset (GHz) Clock (ppm) TRACK (cycles) Unflagged bits wrong Bit-true differences Result Cause
==== ============ =========== ============== ==================== ==================== ====== =============================
1    +2.30        +77.4       13,809         1 of 23,400          0                    pass
2    +4.42        -176.1      15,521         5 of 23,436          0                    pass
3    +1.91        +169.0      12,885         3 of 23,412          0                    pass
4    -0.24        -64.6       12,585         2 of 23,436          0                    pass
5    +1.02        +92.3       13,155         1 of 23,388          0                    pass
6    -3.88        -156.5      14,087         4 of 23,436          0                    pass
7    +1.37        -183.1      none           ..                   no symbol            fail   EQUALIZE timeouts (equalizer)
8    -4.52        -72.3       12,757         3 of 23,436          0                    pass
9    -2.89        +110.5      13,095         4 of 23,436          0                    pass
10   +2.97        -131.3      13,911         5 of 23,412          0                    pass
11   -3.60        -52.0       12,659         2 of 23,412          0                    pass
12   +0.30        +16.9       11,809         2 of 23,436          0                    pass
13   -1.20        -27.3       12,461         2 of 23,436          0                    pass
14   -1.39        -90.2       11,961         5 of 23,436          0                    pass
15   +1.21        -92.3       13,563         5 of 23,412          0                    pass
16   -0.81        +5.0        12,461         2 of 23,388          0                    pass
==== ============ =========== ============== ==================== ==================== ====== =============================

==== ============== ======== ======== ============== ========= ==================== ==================== ====== =============================
Case Rotation (deg) PDL (dB) DGD (ps) TRACK (cycles) Outcome   Unflagged bits wrong Bit-true differences Result Cause
==== ============== ======== ======== ============== ========= ==================== ==================== ====== =============================
1    53             2        60       12,277         separated 0 of 47,628          0                    pass
2    49             2        80       16,583         separated 0 of 47,628          0                    pass
3    36             2        20       13,597         separated 0 of 47,628          0                    pass
4    54             3        70       14,221         separated 0 of 47,628          0                    pass
5    44             3        60       49,797         separated 0 of 47,628          0                    pass
6    50             3        10       12,741         separated 0 of 47,628          0                    pass
7    50             2        50       15,017         separated 0 of 47,628          0                    pass
8    38             2        70       12,901         separated 0 of 47,628          0                    pass
9    43             2        10       none           no-track  ..                   no symbol            fail   EQUALIZE timeouts (equalizer)
10   51             2        20       13,049         separated 0 of 47,628          0                    pass
11   37             2        50       12,727         separated 0 of 47,628          0                    pass
14   45             2        20       none           no-track  ..                   no symbol            fail   EQUALIZE timeouts (equalizer)
22   40             3        70       15,257         separated 0 of 47,628          0                    pass
25   41             3        10       13,407         separated 0 of 47,628          0                    pass
26   48             2        50       13,341         separated 0 of 47,628          0                    pass
27   54             2        40       13,757         separated 0 of 47,628          0                    pass
28   46             2        80       none           no-track  ..                   no symbol            fail   EQUALIZE timeouts (equalizer)
29   55             3        40       12,629         separated 0 of 47,628          0                    pass
30   40             2        10       14,861         separated 0 of 47,628          0                    pass
31   42             2        10       17,815         separated 0 of 47,628          0                    pass
32   54             2        50       13,147         separated 0 of 47,628          0                    pass
33   47             3        40       18,149         separated 0 of 47,628          0                    pass
34   39             2        60       12,491         separated 0 of 47,628          0                    pass
35   41             2        50       13,417         separated 0 of 47,628          18,274               fail   bit-true (tg_mimo)
36   47             2        30       13,247         separated 0 of 47,628          0                    pass
37   50             2        10       13,335         separated 0 of 47,628          0                    pass
38   40             3        30       12,407         separated 0 of 47,628          0                    pass
39   37             3        60       12,913         separated 0 of 47,628          0                    pass
40   41             2        40       13,301         separated 0 of 47,628          0                    pass
==== ============== ======== ======== ============== ========= ==================== ==================== ====== =============================

============= ======== ======== ======== ============== ================ ====== ==================== ====== ===========================
Run           Design Q Model Q  Figure   TRACK (cycles) Unflagged blocks Needed Bit-true differences Result Cause
============= ======== ======== ======== ============== ================ ====== ==================== ====== ===========================
q_qam16_m5000 8.94 dB  8.96 dB  -0.01 dB 13,425         43,285 of 43,722 43,194 51                   fail   LLR step first (R27)
q_qam16_m2500 8.84 dB  9.04 dB  -0.20 dB 14,775         43,284 of 43,722 43,264 66                   fail   LLR step first (R27)
q_qam16_p0    8.49 dB  8.43 dB  +0.07 dB 14,193         42,942 of 43,722 42,728 183                  fail   LLR step first (R27)
q_qam16_p2500 8.99 dB  9.03 dB  -0.04 dB 13,297         43,297 of 43,722 43,187 49                   fail   LLR step first (R27)
q_qam16_p5000 8.93 dB  9.03 dB  -0.10 dB 13,361         43,312 of 43,722 43,197 45                   fail   tuser first (framing flags)
q_qpsk_m5000  11.23 dB 11.32 dB -0.09 dB 12,081         43,697 of 43,722 43,674 0                    pass
q_qpsk_m2500  11.14 dB 11.26 dB -0.11 dB 12,401         43,706 of 43,722 43,699 0                    pass
q_qpsk_p0     10.77 dB 10.78 dB -0.01 dB 11,889         43,660 of 43,722 43,636 12                   fail   tuser first (framing flags)
q_qpsk_p2500  11.32 dB 11.33 dB -0.02 dB 12,145         43,712 of 43,722 43,699 0                    pass
q_qpsk_p5000  11.39 dB 11.38 dB +0.02 dB 12,145         43,712 of 43,722 43,692 0                    pass
============= ======== ======== ======== ============== ================ ====== ==================== ====== ===========================

The failures have three causes, each read from the sequencer path, the loop trace, the delivered
beats and the bit-true comparison.

Equalizer
   ``acquire_07``, ``sweep_09``, ``sweep_14`` and ``sweep_28`` hold timing lock through three
   EQUALIZE states of 32,768 cycles each, apart from one HOLDOVER of 656 cycles early in the first
   state of ``acquire_07``. Every state ends in its timeout and a cold start that resets the taps,
   and the bit-true model takes the same sequencer path to within 8 cycles. In the loop trace the
   tg_mimo metric first falls below the lock threshold of 3,072 about 29,700 cycles into the first
   state of ``acquire_07`` (and never in its later states), and 28,400, 22,800 and 14,100 cycles
   into the three states of ``sweep_28``, where it settles near 500. Each of these is far past the
   window of 8,192 adapting vectors, so ``mimo_lock`` cannot rise. In ``sweep_14`` the metric never
   falls below 5,150, the level of about 10% crosstalk. The double-precision model reports its
   equalizer lock near cycle 31,400 in ``acquire_07`` and 13,900 in ``sweep_28``, and it does not
   settle in ``sweep_14`` (BER 0.25). This is design review R24, and timing plays no part in it.
   ``sweep_09`` fails the same way although its metric falls below 3,072 about 12,000 to 14,600
   cycles into each state and settles near 440, while the double-precision model locks its
   equalizer near cycle 10,000 with no error. The case was separated before the tg_mimo changes, so
   the window now costs it the acquisition. ``sweep_05`` shows the same window from the other side:
   its metric falls below 3,072 about 9,500 cycles into the first EQUALIZE state, just too late, so
   that state times out and TRACK comes only on the second attempt, 49,797 cycles after
   ``CTRL.ENABLE``.

Half-symbol step against the model
   ``sweep_35`` is separated with no wrong unflagged bit, but on the RTL of that run the design and
   the bit-true model parted as EQUALIZE ended, with the tg_mimo output differing first at cycle
   9,013. tg_mimo was not the cause: its ports, recorded in the design run and replayed through
   its model, give the same outputs on every vector. The first difference is tg_tr's output at
   cycle 9,007, where the half-symbol step of the NCO fell one vector later in the design. The
   model took the block magnitude ``M`` of the half-symbol test after the vector that adds a
   completed block to it, and the design, like the tg_tr specification, before it. The two only
   disagree on vectors where ``M`` changes, which broke one run of tests in the design and started
   the next one vector early in the model. With the model mended the whole NS = 8 sweep set
   passes, ``sweep_35`` with no differing symbol (``make -j3 NS=8 ACCEPT_SET=full
   ACCEPT_ONLY=sweep accept-summary``), and the channel of ``sweep_35`` is the regression row
   ``bittrue_half_step`` (``make bittrue-top NS=8 SEED=135 TEST=half_step_equalize``).

Flags and LLRs against the model
   ``q_qpsk_p0`` and ``q_qam16_p5000`` meet their figure, but their first difference is a beat
   that the model flags and the design delivers unflagged with the same LLRs. In ``q_qpsk_p0``
   these are two beats near cycle 57,956 and they are the only difference, and the design's
   symbols in them are right. The LLRs agree, so the flag path of tg_frm and its model are the
   first place to look. In the other four 16QAM runs the first difference is one LLR of a level
   bit one step apart, 5 in the design against 6 in the model (``q_qam16_m5000``: 0xe959 against
   0xe969), as design review R27 describes.

Against the runs above, ``acquire_04`` (framing) and ``sweep_22`` (timing lock lost in TRACK) now
pass with every check, ``q_qpsk_m5000`` reaches TRACK 12,081 cycles after ``CTRL.ENABLE`` and
meets its figure with no bit-true difference, and every DP-16QAM run meets the figure.

The acquisition and sweep sets were run again at NS = 8 on the tree of "README: the two-core CI
run and the regression coverage of the present tree", which holds the timing mends of tg_tr and
the four-pilot rule of tg_frm (``make -j3 JOBS=3 NS=8 ACCEPT_SET=full ACCEPT_ONLY=acquire
accept-summary``, then ``ACCEPT_ONLY=sweep``, three runs at a time on the shared machine). The
testbench and the bit-true model were built from that tree. These are NS = 8 figures with the
bounds scaled in symbols, and they do not stand for the product.

Every seed reaches TRACK in its first cold attempt and passes every check, with the bit-true
model giving the same beats, so the acquisition target passes. The range of TRACK cycles is
the one the previous run of the set gave, with seed 7 again the latest. The TRACK columns count cycles
from ``CTRL.ENABLE``, against a bound of 960,000. The TIMING column is the time from
the entry to TIMING to the entry to EQUALIZE in the event log, which includes the 192 cycles for
which tg_seq holds the lock before it moves on. The unflagged bits wrong are noise errors of the
complete superframes after TRACK, within the placement bound of each run.

==== ============ =========== =============== ============== ==================== ==================== ======
Seed Offset (GHz) Clock (ppm) TIMING (cycles) TRACK (cycles) Unflagged bits wrong Bit-true differences Result
==== ============ =========== =============== ============== ==================== ==================== ======
1    +2.30        +77.4       945             15,543         7 of 23,376          0                    pass
2    +4.42        -176.1      1,802           18,597         7 of 23,256          0                    pass
3    +1.91        +169.0      1,041           12,949         3 of 23,436          0                    pass
4    -0.24        -64.6       560             13,359         5 of 23,436          0                    pass
5    +1.02        +92.3       643             14,177         4 of 23,376          0                    pass
6    -3.88        -156.5      1,623           16,971         7 of 23,436          0                    pass
7    +1.37        -183.1      1,338           23,625         1 of 23,436          0                    pass
8    -4.52        -72.3       1,022           14,293         6 of 23,436          0                    pass
9    -2.89        +110.5      1,017           14,501         4 of 23,436          0                    pass
10   +2.97        -131.3      1,252           15,253         3 of 23,316          0                    pass
11   -3.60        -52.0       1,138           12,467         2 of 23,388          0                    pass
12   +0.30        +16.9       547             11,745         2 of 23,436          0                    pass
13   -1.20        -27.3       725             13,741         8 of 23,376          0                    pass
14   -1.39        -90.2       773             11,961         8 of 23,436          0                    pass
15   +1.21        -92.3       665             16,121         8 of 23,256          0                    pass
16   -0.81        +5.0        729             12,717         2 of 23,376          0                    pass
==== ============ =========== =============== ============== ==================== ==================== ======

Every sweep case reaches TRACK in its first cold attempt with no Y restart, so no case has a
source loss and all 40 are separated. TIMING lasts 479 to 1,919 cycles across the 56 runs of both
sets, and no run enters HOLDOVER. On that tree ``sweep_35`` failed its bit-true comparison alone
(17,948 of 23,970 symbols differ, first at cycle 15,630), from the half-symbol test of tg_tr's
bit-true model described above. After that mend the set was run again and all 40 cases pass
every check. The two sets simulated 273,782 and 829,860 cycles in 84 s and 135 s of testbench time.

==== ============== ======== ======== ============== ========= ==================== ==================== ======
Case Rotation (deg) PDL (dB) DGD (ps) TRACK (cycles) Outcome   Unflagged bits wrong Bit-true differences Result
==== ============== ======== ======== ============== ========= ==================== ==================== ======
1    53             2        60       13,621         separated 0 of 47,628          0                    pass
2    49             2        80       17,669         separated 0 of 47,628          0                    pass
3    36             2        20       15,203         separated 0 of 47,628          0                    pass
4    54             3        70       16,077         separated 0 of 47,628          0                    pass
5    44             3        60       18,601         separated 0 of 47,628          0                    pass
6    50             3        10       14,859         separated 0 of 47,628          0                    pass
7    50             2        50       16,815         separated 0 of 47,628          0                    pass
8    38             2        70       14,821         separated 0 of 47,628          0                    pass
9    43             2        10       17,873         separated 0 of 47,628          0                    pass
10   51             2        20       15,225         separated 0 of 47,628          0                    pass
11   37             2        50       14,453         separated 0 of 47,628          0                    pass
12   49             2        60       15,991         separated 0 of 47,628          0                    pass
13   36             2        10       14,455         separated 0 of 47,628          0                    pass
14   45             2        20       24,757         separated 0 of 47,628          0                    pass
15   46             3        10       19,033         separated 0 of 47,628          0                    pass
16   38             3        50       14,599         separated 0 of 47,628          0                    pass
17   47             3        20       18,517         separated 0 of 47,628          0                    pass
18   44             3        40       26,117         separated 0 of 47,628          0                    pass
19   39             3        20       16,061         separated 0 of 47,628          0                    pass
20   41             3        30       15,765         separated 0 of 47,628          0                    pass
21   46             3        40       17,805         separated 0 of 47,628          0                    pass
22   40             3        70       17,437         separated 0 of 47,628          0                    pass
23   39             2        50       15,299         separated 0 of 47,628          0                    pass
24   48             3        30       16,179         separated 0 of 47,628          0                    pass
25   41             3        10       16,157         separated 0 of 47,628          0                    pass
26   48             2        50       15,651         separated 0 of 47,628          0                    pass
27   54             2        40       15,357         separated 0 of 47,628          0                    pass
28   46             2        80       18,425         separated 0 of 47,628          0                    pass
29   55             3        40       14,101         separated 0 of 47,628          0                    pass
30   40             2        10       16,013         separated 0 of 47,628          0                    pass
31   42             2        10       16,977         separated 0 of 47,628          0                    pass
32   54             2        50       14,489         separated 0 of 47,628          0                    pass
33   47             3        40       17,445         separated 0 of 47,628          0                    pass
34   39             2        60       14,537         separated 0 of 47,628          0                    pass
35   41             2        50       15,405         separated 0 of 47,628          17,948               fail
36   47             2        30       16,765         separated 0 of 47,628          0                    pass
37   50             2        10       15,509         separated 0 of 47,628          0                    pass
38   40             3        30       14,517         separated 0 of 47,628          0                    pass
39   37             3        60       14,321         separated 0 of 47,628          0                    pass
40   41             2        40       15,483         separated 0 of 47,628          0                    pass
==== ============== ======== ======== ============== ========= ==================== ==================== ======

The accuracy set was run again at NS = 8 on the tree with tg_mimo's CMA acquisition, its
lane-phase lock metric and the four-pilot rule of tg_frm, against the double-precision model with
tg_tr's clamps, holdover and rotation term in its timing loop (``make -j3 NS=8 ACCEPT_SET=full
ACCEPT_ONLY=q accept-summary``). Every run meets the figure and the bit-true model gives the same
beats in all ten, with no symbol and no register reading apart. Three runs fail because the
design flags more blocks than the model's share allows.

============= ======== ======== ======== ============== ================ ====== ==================== ======
Run           Design Q Model Q  Figure   TRACK (cycles) Unflagged blocks Needed Bit-true differences Result
============= ======== ======== ======== ============== ================ ====== ==================== ======
q_qam16_m5000 8.92 dB  9.04 dB  -0.11 dB 14,391         42,579 of 43,722 42,592 0                    fail
q_qam16_m2500 8.90 dB  9.06 dB  -0.16 dB 14,129         42,608 of 43,722 42,676 0                    fail
q_qam16_p0    8.54 dB  8.54 dB  +0.00 dB 14,001         41,733 of 43,722 41,327 0                    pass
q_qam16_p2500 8.99 dB  9.08 dB  -0.10 dB 14,327         42,705 of 43,722 42,442 0                    pass
q_qam16_p5000 8.97 dB  9.04 dB  -0.07 dB 14,263         42,674 of 43,722 42,492 0                    pass
q_qpsk_m5000  11.22 dB 11.32 dB -0.11 dB 12,081         43,658 of 43,722 43,625 0                    pass
q_qpsk_m2500  11.15 dB 11.24 dB -0.09 dB 12,337         43,679 of 43,722 43,686 0                    fail
q_qpsk_p0     10.82 dB 10.77 dB +0.05 dB 11,825         43,539 of 43,722 43,525 0                    pass
q_qpsk_p2500  11.32 dB 11.31 dB +0.00 dB 12,145         43,698 of 43,722 43,687 0                    pass
q_qpsk_p5000  11.37 dB 11.38 dB -0.01 dB 12,081         43,698 of 43,722 43,659 0                    pass
============= ======== ======== ======== ============== ================ ====== ==================== ======

In ``q_qam16_m2500`` the design flags 1,127 of its 44,403 beats, mostly in runs of five beats
spread evenly over the record, where the model flags 2.1% of its blocks. A run of five is one
wrong pilot (blocks k-3 to k+1 in the tg_frm specification), and the model's flag rule is the
same as the specification's. The design shows 230 such runs where the model decides 184 pilots
wrong, and 233 against 199 in ``q_qam16_m5000``, while ``q_qam16_p2500``, ``q_qam16_p5000`` and
``q_qam16_p0`` show 210, 212 and 411 against 228, 214 and 430. The two failing 16QAM runs are
also the two furthest below the model, and at 17 dB a loss of 0.16 dB raises the error rate of
the inner pilots by about 20%. The needed count allows three standard deviations of the
model's own count, so in 16QAM it is tighter than the Q-factor margin of 0.5 dB. The flags
agree with the bit-true model beat for beat. The clamps, holdover and rotation term change the model's results at NS = 8 by little. On
these ten folders its Q-factor moves by 0.04 dB at most and its flagged blocks by 49 of 44,100 at
most against the model without them. ``q_qpsk_m2500`` would pass against the model without them
(21 flagged blocks there against 16, 43,678 needed), and the other two fail against either model.

The three failing runs were made again on the tree with tg_cpr's phase-doubt test at three
quarters of the lock ratio in QPSK, tg_frm's rule of five agreeing pilots and its near hit in the
header check (``make -j2 NS=8 build/accept/ns8/<run>.result``). The bit-true model gives the same
beats in all three, and the other seven runs were not made again.

============= ======== ======== ======== ============== ================ ====== ==================== ======
Run           Design Q Model Q  Figure   TRACK (cycles) Unflagged blocks Needed Bit-true differences Result
============= ======== ======== ======== ============== ================ ====== ==================== ======
q_qam16_m5000 8.93 dB  9.04 dB  -0.10 dB 14,551         42,460 of 43,722 42,586 0                    fail
q_qam16_m2500 8.92 dB  9.06 dB  -0.13 dB 14,289         42,385 of 43,722 42,673 0                    fail
q_qpsk_m2500  11.15 dB 11.24 dB -0.09 dB 12,497         43,675 of 43,722 43,686 0                    fail
============= ======== ======== ======== ============== ================ ====== ==================== ======

The QPSK run gains 419 unflagged blocks from the doubt test and misses the needed count by 11. The
16QAM runs lose 5 and 7 blocks to the rule of five pilots, which the model applies too.
