tg_mimo
=======

tg_mimo is the adaptive 2x2 equalizer. It takes tg_tr's T/2-spaced samples of both polarizations
and runs four complex FIR filters of 15 taps (hxx, hxy, hyx, hyy) in a butterfly, producing
``NSYM = NS/2`` symbols per polarization per valid vector. The taps adapt blindly with the
constant modulus algorithm (CMA) for QPSK or the radially directed equalizer (RDE) for 16QAM,
from gradients averaged over blocks of four vectors. Until its first lock after a restart of the
taps it acquires with CMA and a geared fixed step in both formats (in 16QAM the geared step stays
on every tap until the gear has run down after that lock), and it restarts from another center
start when the lock does not come in time. During acquisition the unit can also keep
the taps centered, add tg_srcmon's MUCMA decorrelation term to the Y filters, and reload the Y
filters from the converged X filters after a source loss.

The algorithms follow *Processamento de sinais para redes ópticas coerentes digitais de alta
velocidade* (Signal processing for high-speed coherent optical networks), sections 5.1 (CMA),
5.2 (RDE), 5.3 (gain adaptation and MUCMA) and 5.4 (source loss and the restart rule of equation
(43)).

Notation
--------

All arithmetic is on two's complement integers and every intermediate result is exact unless a
rounding or clip is written. ``rnd_s(x)`` is ``floor((x + 2^(s-1)) / 2^s)`` for ``s >= 1``
(round half up) and ``x`` for ``s = 0``. ``clip_w(x)`` clamps ``x`` to the symmetric range
``[-(2^(w-1)-1), 2^(w-1)-1]``, and ``sat_w(x)`` to ``[-2^(w-1), 2^(w-1)-1]``. ``conj`` negates
the imaginary part. A complex sample is 12-bit I in the low half and Q in the high half of a
24-bit lane.

Filter index ``f`` is 0 for hxx, 1 for hxy, 2 for hyx and 3 for hyy. Filter ``f`` feeds output
polarization ``f >> 1`` (X for hxx and hxy) from input polarization ``f & 1`` (X for hxx and hyx).

Ports
-----

===================== ===== =============================================================
Port                  Dir   Meaning
===================== ===== =============================================================
``in_valid``          in    input vector valid, the unit advances only on it
``in_suspect``        in    input vector suspect
``in_x_data``         in    NS T/2 samples of X (lane 2m symbol m, lane 2m+1 midpoint)
``in_y_data``         in    NS T/2 samples of Y
``cfg_mode``          in    0 = CMA (QPSK), 1 = RDE (16QAM)
``cfg_mu_shift``      in    step exponent ``sh``, see the tap update
``cfg_cma_r2``        in    CMA radius squared in units of 16 LSB^2 (QPSK: 32768)
``cfg_rde_r2``        in    three RDE ring radii squared, units of 16 LSB^2, ring 1 in [15:0]
``cfg_step_min/max``  in    per-tap step bounds as log2 exponents, on when min < max
``cfg_center_thresh`` in    centering threshold, unsigned Q4.4 in T/2 taps
``cfg_mucma_gamma``   in    MUCMA weight, gamma = value / 128
``cfg_lock_thresh``   in    lock threshold on the smoothed error metric ``M``
``seq_taps_reset``    in    level, taps to the center spike and adaptation restarted
``seq_hold``          in    level, tap updates discarded, filtering continues
``seq_center_en``     in    level, tap centering allowed
``seq_y_restart``     in    level, Y filters reloaded from the X filters
``seq_mucma_en``      in    level, MUCMA term added to the Y gradient
``mucma_corr``        in    tg_srcmon's c(d), lag d at 32-bit field d+3, {Q[15:0], I[15:0]}
``out_valid``         out   output vector valid
``out_suspect``       out   output vector suspect
``out_x_data``        out   NSYM symbols of X
``out_y_data``        out   NSYM symbols of Y
``mimo_lock``         out   convergence lock
``mimo_centroid``     out   tap energy centroid minus 7, signed Q4.4 in T/2 taps
``tap_saturated``     out   one-cycle pulse when a tap accumulator saturates
===================== ===== =============================================================

Vector timing
-------------

The unit advances only on valid input vectors. Its input window registers sit on a clock gated
by ``in_valid``, the rest of the datapath on a clock gated by ``in_valid`` delayed by one cycle,
and the tap and control registers on a clock whose enable is that delayed valid, reset or any
active command. The ``seq_*`` and ``cfg_*`` inputs are registered together with ``in_valid``, so a
command or setting present in the cycle of a valid input applies to that vector.

``mucma_corr`` is different. It is not registered with ``in_valid`` but read on the datapath
clock edge itself, so the value used for vector ``i`` is the one present in the cycle after that
vector's ``in_valid``. We do this because it is a register of tg_srcmon that moves on the same
edges. Registered with ``in_valid``, it would pick up tg_srcmon's result for vector ``i - 1``
after a bubble but the one for ``i - 2`` without a bubble. A testbench that drives
``mucma_corr`` directly must change it only in the cycle after a valid input, as tg_srcmon does.
If it is driven together with ``in_valid`` like a ``cfg_*`` input instead, vector ``i`` reads the
value meant for ``i + 1`` when that vector follows without a bubble.

Every pipeline stage below moves by exactly one step per valid vector, so the output sequence and
every loop delay are counted in vectors and do not depend on where bubbles fall. ``out_valid`` is
a register on the free-running clock and follows every valid input two cycles later.

The description below numbers valid input vectors ``i = 0, 1, 2, ...`` from the last restart. A
restart is a reset, a cycle with ``seq_taps_reset`` high, a retry (see the acquisition below) or
a centering shift. The first three are restarts of the taps. Vector 0 is the first valid vector
after the restart (a vector that arrives while ``seq_taps_reset`` is high, or the vector of a
retry, is not counted). For every vector the unit first computes with the taps as they stand
and then updates its registers.

Tap and data formats
--------------------

================ ====== ============================================================
Quantity         Width  Format
================ ====== ============================================================
tap accumulator  24 s   per real component, 1.0 = 2^22
tap ``h``        14 s   ``acc >>> 10`` (floor), 1.0 = 4096, range ``[-2, 2)``
input sample     12 s   per component, nominal RMS 512
output symbol    12 s   per component, clipped to +-2047, QPSK points at +-512
================ ====== ============================================================

After a reset or while ``seq_taps_reset`` is high, hxx[7] and hyy[7] hold ``4044 + j0`` (the
accumulator holds ``4044 * 1024``) and every other tap is zero. The spike is
``4096 * sqrt(1 - 0.1/4)`` rounded down. A raised-cosine signal with roll-off 0.1 and an RMS of
512 per component has symbol samples of about +-518.5, and 4044/4096 of that is +-512.

A retry loads one of two other center starts instead (see the acquisition below). Every start
has zeros outside tap 7, its accumulators hold the values below times 1024, and its Y filters are
the restart rule's mirror of its X filters.

===== =========== =========== =========== =========== ==========================================
Start hxx[7]      hxy[7]      hyx[7]      hyy[7]      Jones matrix
===== =========== =========== =========== =========== ==========================================
0     4044        0           0           4044        the spike
1     3736        1548        -1548       3736        turned by 22.5 degrees (a linear rotation)
2     3736        j1548       j1548       3736        turned by 22.5 degrees about the 45 degree
                                                      axis (a retarder)
===== =========== =========== =========== =========== ==========================================

3736 and 1548 are ``4044 cos(pi/8)`` and ``4044 sin(pi/8)`` rounded to the nearest integer.

FIR filters
-----------

The input window of output block ``u`` has 13 + NS samples per polarization: ``s = -7..-1`` are
the last seven samples of input vector ``u - 1``, ``s = 0..NS-1`` are input vector ``u`` and
``s = NS..NS+5`` are the first six samples of input vector ``u + 1``. Output symbol ``n`` of
polarization X is::

   A = sum over k = 0..14 of  hxx[k] * x[2n+7-k]  +  hxy[k] * y[2n+7-k]
   out_x[n] = clip_12(rnd_12(Re A)) + j clip_12(rnd_12(Im A))

with complex products ``(hr + j hi)(xr + j xi) = (hr xr - hi xi) + j(hr xi + hi xr)``. Y uses
hyx and hyy likewise. The sum is exact in 32 bits. Block ``u`` is computed with the taps that
stand before input vector ``u + 1`` is processed, and it is presented with the ``out_valid``
that follows input vector ``u + 5``. Without bubbles that is seven cycles after input vector
``u`` arrives.

The FIR pipeline has five stages: registered products (the taps and the window registers are the
multiplier inputs), three adder stages that each add groups of up to four terms, and the rounding
and clipping into the output register. The multipliers read copies of the taps and of the window
that sit in the filter slices, one copy of the taps per two output symbols and one copy of its 15
window samples per output symbol. A copy loads the next value of the register it follows, on the
same clock, so it always holds the same contents and no result moves. Each gradient lane keeps
its own registers of the error terms in the same way, two per filter. ``out_suspect`` of block
``u`` is the OR of the suspect flags of input vectors ``u - 1``, ``u`` and ``u + 1`` and of
``mimo_lock`` being low when the block enters the output register.

Adaptation
----------

Gradients are taken on the symbol lanes ``n = 4j + r`` for ``j = 0 .. NSYM/4 - 1``, one lane per
block at NS = 8. For output block ``u``, ``r = u mod 4`` (lanes 0, 4, 8 and so on for block 0,
lanes 1, 5, 9 for block 1), in CMA and in RDE mode alike and with or without MUCMA. For each such
lane and each output polarization ``p`` with symbol ``y = out_p[n]``:

1. Error. ``Q = yr^2 + yi^2``. In CMA mode ``R = cfg_cma_r2``. In RDE mode, with ring radii
   ``R1, R2, R3`` from ``cfg_rde_r2``, ``t1 = (R1 + R2) >> 1`` and ``t2 = (R2 + R3) >> 1``,
   ``R`` is ``R1`` if ``Q >> 4 < t1``, ``R2`` if ``Q >> 4 < t2`` and ``R3`` otherwise, except
   while the unit acquires (see the lock metric below), where
   ``R = Ra = R2 + (R2 >> 2) + (R2 >> 4)`` (17 bits). Then
   ``e = clip_12(rnd_10(16 R - Q))``. The lock metric always takes the ring error ``em``, formed
   in the same way with the ring ``R`` and never with ``Ra``.
2. Error times output. ``z = clip_12(rnd_9(e yr)) + j clip_12(rnd_9(e yi))``.
3. MUCMA, Y only. See below. Without it ``z' = z``.
4. Gradient. For every filter ``f`` with ``p = f >> 1`` and input ``v`` of polarization
   ``f & 1`` and every tap ``k``, ``G_f[k] = z' * conj(v[2n+7-k])``, exactly, where the window
   is the same one that produced block ``u``.

``cfg_mode``, ``cfg_cma_r2`` and ``cfg_rde_r2`` are read for block ``u`` at input vector ``u + 8``
(see the pipeline table below), and so is whether the unit acquires, as it stands at that vector.

The lane steps with the block because the pilots of a superframe sit on one lane of every block
(lane 0 to 3 at NS = 8, depending on where the frame starts). With a fixed lane at NS = 8 the
gradient would see either data only or pilots only. On pilots only, RDE in 16QAM adapts to the
QPSK pilots on the inner ring, where the noise term of ``E{(R1 - |y|^2) |y|^2} = 0`` is large
and the gain settles about 12% low at 17 dB SNR (0.88 in normalized units on the top-level
channel, against 0.96 with data lanes). The taps still equalize the channel, but the fixed
decision levels of tg_demap then cost its monitors about 1 dB of SNR and 1 to 2 dB of Q-factor.
Stepping the lane gives every position the same weight in each update.

CMA steps the lane too. The QPSK pilots are QPSK points, but they are known symbols, and X's
training sequence is not white (it carries the DC line of the framing). With CMA on lane 0 and the
pilots on lane 0, the X filters converged to fit the pilots. In ``mode_change`` (24 dB, pilots on
lane 0, ``make top-test NS=8 TEST=mode_change SEED=1 ARGS=+dump``) the CMA error of X in the QPSK
segment was 0.16 on lane 0 and 0.32 to 0.35 on the data lanes, against 0.04 on every lane of Y
(normalized units, from the recorded tg_mimo output). QPSK took no error from it, but after the
change to 16QAM, RDE had to pull X back on the data lanes for about 5,000 cycles, its error metric
rose from about 410 to 1,524 and came down to about 800 only slowly, and two unflagged zero LLRs
left in that time. With the lane stepped, the data lanes of X read 0.19 to 0.20 in the same run,
the metric peaked near 1,100 and the test passed. The rest of X's excess is the DC line that the
ingress DC removal takes out of X's known symbols at 0 Hz.

MUCMA steps the lane as well. It once kept lane 0, so that its lags stayed inside the block, but
at NS = 8 the gradient and the lock metric of EQUALIZE then saw only lane 0, and when the pilots
fell on that lane, only the pilots. In ``qam16_state_40`` (``make top-test NS=8 TEST=qam16_state_40
SEED=1 ARGS=+dump``) the first cold attempt had the pilots on lane 0. Its error metric read about
1,800 there against 7,000 to 21,000 on the data lanes of the same output, ``mimo_lock`` rose 345
vectors into EQUALIZE with the taps still at the spike (41% of the other source in each output),
and the metric passed the release level within 40 vectors of SOURCE, where the lane steps again.
The link went cold and reached no frame lock in 60,000 cycles. With the lane stepped the same run
reaches frame lock in its first attempt. Lags that fall past the end of the block read zero, so at
NS = 8 lag ``d > 0`` enters the MUCMA term on ``4 - d`` of every four blocks. The term is then the
gradient of a sum of ``|c(d)|^2`` with positive weights, which is still smallest at zero
correlation.

The unit acquires with CMA in both formats (see the acquisition below). In 16QAM the radius
``Ra`` is 21/16 of the middle ring, near the ratio ``E{|s|^4} / E{|s|^2} = 1.32`` of 16QAM, so
CMA holds the gain near nominal.

The gradients of the lanes are summed exactly per block, and ``P`` consecutive blocks form one
update, with ``P = 4`` for ``NSYM >= 16`` and ``P = 64 / NSYM`` below (16 at NS = 8, 8 at
NS = 16), so that every update holds at least 16 gradient symbols per polarization. Update ``j``
(``j >= 1``) sums blocks ``P j .. P j + P - 1`` into ``S_f[k]`` (32 bits, never overflows), and
at input vector ``P j + P + 17`` every tap accumulator takes::

   acc = sat_24(acc + rnd_w(S))      per real component, w the step exponent below

so output blocks from ``P j + P + 17`` on use it (``4j + 21`` for ``P = 4``). The loop delay is
therefore 17 vectors from the last block of an update to the first block that sees it. Blocks 0
to ``P - 1`` after a restart are not used. The exponent ``w`` is formed at the vector of the
rounding (``P j + P + 16``) from ``sh = cfg_mu_shift`` as presented with that vector and the
acquisition gear ``g`` as it stands at that vector (see below)::

   F = 8
   w = sh - g          if sh - g >= F
   w = F               if sh - g <  F < sh
   w = sh              if sh <= F

The update is discarded when ``seq_hold`` is high at vector ``P j + P + 17``, and the Y half of
it when the Y filters are reloaded at that vector (``seq_y_restart`` or the start of MUCMA).

The gear ``g`` (4 bits) and a fall counter ``t`` (11 bits) are set to ``G = 4 + log2(NSYM/4)``
(4 at NS = 8, 8 at NS = 128) and 0 by a reset, in every cycle with ``seq_taps_reset`` high, with
or without a valid vector, and by a retry. A centering shift leaves them alone. At every other
valid vector, with ``mimo_lock`` as it stands at that vector (the result of the lock decisions of
the vectors before it)::

   if mimo_lock is low:          g = G, t = 0
   else if g != 0:               t = (t + 1) mod 2048, and g = g - 1 when t was 2047

where the rounding of that vector uses ``g`` from before this step. With the register defaults
the fixed step is therefore ``2^-8`` while the equalizer acquires, at every NS, and it falls by one
octave with the first update rounded 2,048 vectors after ``mimo_lock`` rises and then every 2,048
vectors until it is back at ``2^-sh``, after four octaves at NS = 8 and eight at NS = 128. A release
of the lock sets the gear back to ``G`` at the next vector. A step that is already ``2^-8`` or
larger, such as those of the unit testbench, takes no gear. Per-tap steps (below) take the geared
exponent until the gear has first reached 0 after the lock and ignore the gear after that.

The acquisition exponent is the same at every NS, rather than scaled with NS like ``sh``, because
the gradient noise of an update falls as its symbol count grows. At ``w = 8`` every NS has the same
step per gradient symbol, and so about the same excess error after convergence, while the loop
gain of an update stays at or below that of the level floor below (``K = lambda/128`` at
NS = 128). The lock comes at about 2% of the other source in each output at 17 dB (see the lock
metric below), and the equalizer must remove that share before the link reaches TRACK. With the
exponent scaled like ``sh`` (12 at NS = 128) that took as many vectors as at NS = 8, several
thousand, and TRACK at NS = 128 came before it was done.

In normalized units (an amplitude of 1 per component = 512 LSB, a tap of 1.0 = 4096) the update
is ``h += 2^-(5+w) * sum of e y v*`` over the P * NSYM/4 symbols of the update, with ``e``
taken against ``R2 = 2`` for QPSK. A saturating accumulator raises ``tap_saturated`` for one
cycle, the cycle after the ``out_valid`` of the vector at which the update is added.

Because ``S`` sums only NSYM/4 lanes per block, a given ``cfg_mu_shift`` adapts the taps 16
times more slowly per vector at NS = 8 than at NS = 128. The register defaults of
``cfg_mu_shift``, ``cfg_step_min`` and ``cfg_step_max`` therefore add ``log2(NSYM/4)`` to the
exponents chosen at NS = 8 (12, 2 and 12), which keeps the per-vector steps of NS = 8 at every
NS (16, 6 and 16 at NS = 128). With the NS = 8 exponents at NS = 128, on the clean channel of
``make full-top``, the taps spread over four positions, the error metric ``M`` swung between
about 4,500 and its 65,535 limit every 600 cycles, and ``mimo_lock`` never held for long.

With the steps held at the default exponent of 12 and no gear, the top-level equalizer at NS = 8
needed about 34,000 cycles to lock (``step_adapt`` with ``MIMO_STEP`` at 12, 12, 12: lock at
cycle 34,024, frame lock at 37,807, 218 errors against 40 allowed). Weighting the block sums by
``16 / (NSYM/4)`` brought the lock down to 7,700 cycles, but ``freq_qpsk_0``, which runs the
default per-tap step range, then missed its BER and its monitors by about 0.6 dB, so a larger
step is needed only while the equalizer acquires. A gear of 3 that fell to 0 at the lock
brought the lock of the clamped run to cycle 12,568, but the step of ``2^-12`` then left the
slow directions of the taps (the noise outside the signal band) unconverged for tens of
thousands of cycles, and the run had 329 errors against 257 allowed, with its monitors 0.7 dB
below the model. On the tg_mimo input recorded from that run, a double-precision replay of the
update gives after lock (SNR after a least-squares gain, cycles 15,000 to 17,500 and 25,000 to
30,000) 9.4 and 10.5 dB with that gear, 11.2 and 11.7 dB with a fall of one octave per 4,096
vectors, and 11.7 and 11.8 dB with a gear of 4 falling one octave per 2,048 vectors.

Per-tap steps
~~~~~~~~~~~~~

When ``cfg_step_min < cfg_step_max``, every real accumulator component ``i`` has its own step
instead of ``sh``, adapted with the gain adaptation of section 5.3. The step is held as a level
``L`` in eighths of an octave (8 bits), so the step is about ``2^(-L/8)`` in the units of ``sh``.
The rule of the reference document multiplies the step by ``max(1/2, 1 + alpha g[k] gbar[k-1])``.
We use the sign of that product only, and a fixed factor of ``2^(1/8)`` for agreement and
``2^(-1/4)`` for disagreement. Both stay inside the clamp at 1/2, and the step can never turn
negative.

The levels stay between ``Llo = max(8 cfg_step_min, Lfloor)`` and ``Lhi = max(8 cfg_step_max,
Llo)``. The floor ``Lfloor`` is ``8 (4 + log2(NSYM/4))`` where ``P = 4`` (48 at NS = 32, 64 at
NS = 128) and 0 at NS = 8 and 16. It keeps the update loop stable (see below).

A restart clears the smoothed gradient ``gbar`` (32 bits) and marks the levels as unset. The
levels have a settled flag of their own. It is cleared by a reset, by ``seq_taps_reset`` and by
a retry, like the acquired flag, and it is set at a valid vector at which ``mimo_lock`` is high
and either ``cfg_mode`` is CMA or the gear no longer changes the step, which is when ``g`` is 0
or ``sh <= F`` (``mimo_lock`` and ``g`` as they stand at that vector, ``sh`` and ``cfg_mode`` as
presented with it). While the settled flag is clear at the vector of the step update, every
component takes ``L = 8 w`` with the geared exponent ``w`` of the fixed step at that vector, and
neither the levels nor ``gbar`` change, so the levels stay unset. The first update with
``seq_hold`` low after the settled flag is set, or after a restart when it already is, starts
every level at ``L = clamp(8 w, Llo, Lhi)`` with the geared exponent ``w``
and the settings of that vector. A held update before it takes that start level with the
settings of its own vector and leaves the levels unset. In RDE mode the gear is normally still 0
then, so the levels start at ``8 cfg_mu_shift`` (``L = 96`` at NS = 8 with the register
defaults), and the per-tap steps take over from the fixed step where it ends. In CMA mode they
start with the first lock, normally with the gear still at ``G``, so at the acquisition step
(``L = 64`` at every NS with the register defaults). At input vector ``P j + P + 16`` of update ``j``, unless ``seq_hold`` is high or the
settled flag is clear, each component with block sum ``S`` is updated as::

   if gbar != 0 and (S < 0) == (gbar < 0):  L = max(Llo, L - 1)
   if gbar != 0 and (S < 0) != (gbar < 0):  L = min(Lhi, L + 2)
   gbar = gbar + ((S - gbar) >>> 2)

where ``L`` and ``gbar`` on the right are the values before the update. The tap update uses the
level from before this step update::

   M     = round(256 * 2^(-(L mod 8)/8)) = 256, 235, 215, 197, 181, 166, 152, 140
   delta = rnd_s(S * M)       s = (L >> 3) + 8
   acc   = sat_24(acc + delta)

``S * M`` is formed from the products of ``M`` with the four bytes of ``S`` and rounded over two
vectors and shifted at the third, so update
``j`` reaches the accumulators at input vector ``P j + P + 19`` and output blocks from
``P j + P + 19`` on, two vectors later than with the fixed step. Hold and Y restart act on that
vector as for the fixed step. With ``L = 8 sh`` and no gear the result equals the fixed-step
update.

Stability of the update loop
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Near convergence the tap update is a linear loop with a delay. In normalized units a small tap
error ``d`` moves by ``-mu H d`` per gradient symbol, with ``mu = 2^-(5 + L/8)`` and ``H`` the
curvature of the CMA or RDE cost. The stiffest direction of ``H`` is the gain of the output's own
source. For a 15-tap equalizer on a raised-cosine signal of 22 dB we get ``lambda = 16`` for QPSK
with CMA and 21 for 16QAM with RDE, and at most about 8 in every other direction. One update
sums ``N = P NSYM/4`` symbols, so its loop gain is ``K = mu lambda N``.

Update ``m`` uses blocks ``P m .. P m + P - 1`` and reaches the taps at block ``P m + P + 19``.
With ``19 = q P + r``, the first ``r`` blocks of an update still see the taps from before
update ``m - q - 1`` and the rest those from before update ``m - q``, so the error ``a`` before
update ``m`` follows::

   a(m+1) = a(m) - K ((P - r)/P a(m-q) + r/P a(m-q-1))

This loop is stable for ``K < Kmax``. At ``Kmax`` it rings with the period given below.

====== =========== ======= ====== ============================ ==================
NS     ``P``       ``q``   ``r``  ``Kmax``                     period at ``Kmax``
====== =========== ======= ====== ============================ ==================
8      16          1       3      0.967                        107 vectors
16     8           2       3      0.560                        92 vectors
>= 32  4           4       3      0.300                        84 vectors
====== =========== ======= ====== ============================ ==================

At ``L = 8 cfg_step_min`` with the reset values, the gain direction of QPSK has ``K = 2.0`` at
NS = 8, 1.0 at NS = 16 and 0.5 from NS = 32, about twice ``Kmax`` at every NS. At NS = 8 and 16
the sign test keeps the loop stable all the same. A component that rings at the loop's period
sees ``S`` change sign against ``gbar``, which lags ``S`` by one update plus the phase of its
average. Because a level falls by one on agreement and rises by two on disagreement, it climbs
when more than a third of the updates disagree, which is when ``gbar`` lags by more than 60
degrees. At the period of ``Kmax`` the lag is 101 degrees for ``P = 16`` and 79 degrees for
``P = 8``, so the levels rise out of the ringing by themselves. For ``P = 4`` it is only 55
degrees, because the loop delay spans almost five updates. The test then mostly agrees with a
ringing component, and its level keeps falling while the ringing grows. That is why the floor
applies only for ``P = 4``.

There ``Lfloor`` gives ``K = lambda/128``, which is 0.42 ``Kmax`` for QPSK and 0.55 ``Kmax`` for
16QAM. Without the floor, one run of ``make link-model`` in twelve ended cold at NS = 128
(seed 11, rotation 25 degrees). In TRACK its block metric burst again and again, with an
autocorrelation peak at 92 vectors, near the period above, while some levels sat at 48. With the
floor every run held TRACK, and the time to TRACK did not change (see Verification).

The number of blocks per update matters through this sign test. A level only falls when the
block sum agrees with the smoothed gradient in more than two of three updates, so the mean
gradient of a component has to stand above the noise of one block sum. With ``P = 4`` at NS = 8
an update held four symbols per polarization, the test saw mostly noise, and the levels stayed
near ``8 cfg_step_max`` through the acquisition (a mean of 94 against 96 on the 16QAM channels). The equalizer then converged at about the
default fixed step, and on 16QAM at 17 dB it was still converging when the frame locked: its
output read 0.3 dB below the double-precision model (``freq_qam16_m2500``, ``freq_qam16_p2500``
and ``edge_qam16_pos_run``), and six 16QAM top-level tests missed their BER margin. We replayed
the tg_mimo input recorded from those runs through a bit-exact model of the unit and through
variants with one stage at a time in double precision. Measured from cycle 17,000 with the
model's later stages and a least-squares gain, the output SNR was:

====================================== ============ ============ ============ ============
Replay                                 m2500        p2500        edge pos     0 Hz
====================================== ============ ============ ============ ============
bit-exact, ``P = 4``                   15.56 dB     15.54 dB     15.46 dB     15.09 dB
RDE error and ring decision in double  15.58        15.52        15.46        15.09
``z = e y`` in double                  15.56        15.53        15.46        15.09
tap update without rounding, double    15.57        15.54        15.46        15.08
  accumulator
taps without the 14-bit floor          15.58        15.54        15.47        15.08
every symbol lane in the gradient,     15.82        15.83        15.79        15.49
  same step per vector
``P = 16`` (this specification)        15.79        15.82        15.81        15.42
double-precision model (refchain)      15.83        15.85        15.84        15.03
====================================== ============ ============ ============ ============

So the arithmetic costs nothing measurable, and the loss is in the decimated gradient, through the
per-tap steps. A smaller step after the lock made it worse (one octave smaller from cycle 12,000
lowered the 0 Hz replay by 0.9 dB), because the equalizer was still converging, and a fixed step
with every lane did not help either, so the noise of the gradient was not the limit in itself.
``P = 16`` gives the sign test 16 symbols per update without more multipliers, at the same mean
step per vector. On the 24 dB QPSK and 16QAM segments of ``mode_change`` it costs about 0.1 dB
against ``P = 4`` in the replay (20.45 against 20.55 dB), and ``P = 8`` 0.03 dB, but ``P = 8``
read 0.7 dB lower on the 0 Hz and edge channels in cycles 12,000 to 15,000, after the lock.

MUCMA term
~~~~~~~~~~

With ``seq_mucma_en`` high, the Y outputs' ``z`` is replaced by ``z' = clip_12(z - m)``, where::

   g_d = clip_14(rnd_9(gamma_code * c_d))    per component, c_d from mucma_corr, d = -3..3
   m   = clip_12(rnd_12(sum over d of conj(g_d) * x_out[n+d]))   per component

``x_out[n+d]`` is X output symbol ``n + d`` of the same block, of the previous block
(lane ``NSYM + n + d``) when ``n + d < 0``, and zero when ``n + d >= NSYM``. This is the gradient of ``gamma * sum |c(d)|^2`` with
respect to the Y filters, since ``c(d) = E{x[n] y*[n-d]}`` depends on the conjugate Y taps
through ``y*[n-d]``. With tg_srcmon's scaling (``c = 16384`` for identical QPSK outputs),
``gamma_code = 64`` is the reference document's gamma of 0.5. The term for block ``u`` uses
``cfg_mucma_gamma`` as presented with input vector ``u + 4``, ``mucma_corr`` as it stands in the
cycle after that vector's ``in_valid`` (see the vector timing above), and ``seq_mucma_en`` as
presented with vector ``u + 11``.

MUCMA starts from the restart rule of the reference document (section 5.4, equation (43)). The
first valid vector with ``seq_mucma_en`` high after a valid vector with it low, or after a reset,
reloads the Y filters from the X filters exactly as ``seq_y_restart`` does (see Y restart below),
whether or not ``seq_y_restart`` is also high. ``seq_mucma_en`` is taken as presented with each
valid vector, a vector with ``seq_taps_reset`` high counts as one with the level it presents, and
``seq_taps_reset`` takes precedence over the reload. Without the reload, a Y output that starts
on the X source is a fixed point of the MUCMA update: with ``y = a x`` and ``e = 2 - |y|^2``,
``z' = 2 a (1 - a^2 - gamma) x``, so at gamma 0.5 the Y output only settles at half the X power,
and the second source has to grow out of the noise. At NS = 8 that took 3,000 to 4,000 symbols,
while the correlation noise of 64-symbol windows spread the Y taps toward the ends of the filter.
The unit tests below then ended with a weak or mixed Y output on seeds 2 and 6 (Y error 0.999 in
``mucma_off`` and 0.313 in ``mucma``). The reload puts Y on the orthogonal
polarization of a unitary channel at once, and MUCMA then keeps it there. In the top level the
reload at the first EQUALIZE after a reset finds the taps at the center spike, where it changes
nothing, and in Y_RESTART it coincides with ``seq_y_restart``.

Gradient pipeline
~~~~~~~~~~~~~~~~~

Every stage is a register stage clocked by the valid vectors. For output block ``u``:

======== ====================================================================
Vector   Stage
======== ====================================================================
u + 5    block ``u`` in the output register
u + 6    ``yr^2``, ``yi^2`` registered, MUCMA lag samples ``x_out`` registered
u + 7    ``Q``, MUCMA products ``conj(g_d) x_out``
u + 8    ``e``, MUCMA partial sums
u + 9    products ``e yr``, ``e yi``, MUCMA sum, lock products ``e^2``
u + 10   ``z``, ``m`` rounded
u + 11   ``z'``
u + 12   gradient products ``z' conj(v)``
u + 13   lane sums, three adder stages to u + 15
u + 16   block accumulated into ``S``
======== ====================================================================

The window samples of the gradient lanes are carried along in eleven delay registers. They are
selected at vector ``u + 1``, with ``r`` from the count of valid vectors since the restart, and
``r`` follows in a delay line to select the symbols at ``u + 6``.

Tap centering and centroid
--------------------------

Every 16 vectors, at ``i mod 16 = 0``, the unit takes a snapshot of the taps and computes the
energy centroid from ``a = h >>> 2`` (12 bits)::

   E_k = sum over the four filters of ar^2 + ai^2
   N   = sum over k of (k - 7) E_k         D = sum over k of E_k
   q   = floor(16 |N| / D)   (0 when D = 0)
   centroid = -q if N < 0 else q

The division is a restoring division of seven steps, one per vector. ``mimo_centroid`` takes the
new value at ``i mod 16 = 12``. A positive value means the energy sits in taps above 7, so the
filters delay more than nominal and the symbol instants arrive early.

At ``i mod 16 = 13``, if ``seq_center_en`` is high and ``|centroid| > cfg_center_thresh``,
all taps of all four filters move by two positions: ``h[k] = h[k+2]`` for a positive centroid
and ``h[k] = h[k-2]`` for a negative one, with zeros shifted in. This moves the output by one
symbol, so centering is allowed only during acquisition. The shift is a restart, so partial
gradients are dropped and the centroid schedule starts again. With ``seq_center_en`` low the
taps never shift. A threshold of at least 20 (1.25 taps) avoids a shift back and forth, and 24
is the default.

Y restart
---------

On every valid vector with ``seq_y_restart`` high, the Y filters are loaded from the 14-bit X
taps with the rule of equation (43), ``hyy[k] = conj(hxx[14-k])`` and ``hyx[k] = -conj(hxy[14-k])``,
and the fraction bits of their accumulators are cleared. A negated -8192 becomes 8191. The load
reads the X taps as they stand before that vector's own update, and the X filters keep adapting.
The reload waits for a valid vector so that its result does not depend on bubbles, so tg_seq
must hold the command until at least one valid vector has arrived. When a centering shift falls
on the same vector, the reloaded Y filters are shifted together with the X filters. The start of
MUCMA (above) reloads the Y filters in the same way.

Lock metric
-----------

Each block gives ``P = sum of e^2`` over the gradient lanes of both polarizations and
``m = min(65535, P >> (log2(NSYM/2) + 4))`` in CMA mode, or
``m = min(65535, P >> (log2(NSYM/2) + 2))`` in RDE mode, with ``cfg_mode`` as presented with
vector ``u + 13``. The average runs over a fixed number of error samples rather than a fixed
number of vectors, so that it is equally quiet at every NS. With
``A = 9 - log2(NSYM/2)`` (4 at NS = 128, 8 at NS = 8), each lane phase ``r = u mod 4`` has its own
accumulator ``MA_r`` of ``14 + A`` bits. From restart vector 20 on, the metric of block ``u``
updates the accumulator of its phase at vector ``u + 13`` as
``MA_r = MA_r + m - (MA_r >> (A - 2))``, and ``M_r = MA_r >> (A - 2)``. Each phase is updated
every fourth block, so its time constant is ``2^A`` blocks, which is 128 error samples per phase
and 512 over the four at every NS. At every valid vector the unit registers the sum of the three
largest phases, ``S = M_0 + M_1 + M_2 + M_3 - min(M_r)``, from the ``M_r`` as they stand before
that vector, and the error metric is ``M = S / 3``. ``mimo_lock`` is set at a vector when
``S < 3 cfg_lock_thresh`` and cleared when ``S >= 3 (cfg_lock_thresh + (cfg_lock_thresh >> 2))``,
evaluated on ``S`` as it stood before that vector, which compares ``M`` with ``cfg_lock_thresh``
and its release level. Reset and ``seq_taps_reset`` set every ``MA_r`` and ``S`` to their maximum and
clear the lock. ``mimo_lock`` also sets the acquisition gear of the fixed
step (see the adaptation above).

The smallest phase is left out because of the pilots. At NS = 8 they fill one lane of every
block, and on the pilot lane the ring error stays small even on a mixed output, so an average over
all lanes reads low before the sources are separated and lets 16QAM lock too early. At NS = 16
and above the pilots are a smaller part of each phase, and the rule costs little there because a
converged output gives four phases of nearly equal error. The double-precision model uses the
same rule.

The first lock after a restart of the taps must come early. An acquisition count ``a`` (14 bits)
and an acquired flag are cleared by a reset, in every cycle with ``seq_taps_reset`` high and by
a retry. At every other valid vector, ``a`` counts up by one when ``seq_hold`` is low and
``a < 8192`` (both as presented with that vector), and the flag is set when ``mimo_lock`` stands
high at that vector. The lock can only be set at a vector where the flag is set or ``a < 8192``,
both as they stood before that vector. A centering shift leaves both alone, and the release is
not affected. The unit acquires while the flag is clear, and also while the settled flag of the
per-tap steps (see the adaptation above) is clear and ``mimo_lock`` is low, all three as they
stand at the vector. So a 16QAM lock that is released before the gear has run down takes the unit
back to the CMA error, with the window no longer applied.

A valid vector with ``seq_hold`` and ``seq_taps_reset`` low (as presented with it) at which
``a = 8192``, the flag is clear and ``mimo_lock`` is low (as they stood before it) is a retry.
The unit then restarts its taps from the next center start, in the order 0, 1, 2, 0 and so on,
and in every other respect the retry acts like a cycle with ``seq_taps_reset`` high. A reset
and ``seq_taps_reset`` choose start 0. So the equalizer has 8,192 adapting vectors from each
start to bring ``M`` below the threshold once, and after that it can lose and regain the lock
freely, as it must on the warm paths of tg_seq.

The window is there for channels that the 15 taps can only approximate. On a wrong ingress
conjugation the CD equalizer doubles the CD instead of removing it. At NS = 128 that leaves the
equalizer nothing to converge on, but the 200 ps/nm of the NS = 8 channels become 400 ps/nm, which
the taps can follow halfway. In ``freq_qpsk_p5000`` (``make top-test NS=8 TEST=freq_qpsk_p5000
SEED=1 ARGS=+trace=256``) the conjugated cold attempt took 14,848 vectors to bring ``M`` below
3,072, then ran in TRACK at a metric of about 2,120 (1,720 on the right conjugation of
``freq_qpsk_p2500``) with the SNR monitor 1.3 dB below the model, and the test missed its BER
margin. With the window that attempt retries from each start in turn and reaches its EQUALIZE
timeout, and the third attempt, on the
right conjugation, gives the first beat at cycle 49,204 and passes. Right channels locked within
about 800 to 2,400 adapting vectors in the top-level runs we traced, so the window leaves them a
factor of three or more.

For QPSK, ``m`` is about 4096 times the mean of ``(2 - |y|^2)^2`` in normalized units. On the
testbench channel at 20 dB SNR it starts near 5000 with the polarizations mixed and settles near
400, and the unit testbench uses a threshold of 1000. The RDE error of 16QAM is measured against
rings that lie closer together, and its factor of four brings the two formats at their operating
points to the same level. For ideal symbols with AWGN, ``m`` averages about the values below.

======================== ===================== =====================
Output                   QPSK at 12 dB (CMA)   16QAM at 17 dB (RDE)
======================== ===================== =====================
converged                2,200                 2,300
2% crosstalk             2,800                 3,700
10% crosstalk            5,100                 6,000
30% crosstalk            9,100                 9,000
======================== ===================== =====================

Crosstalk here is the fraction of the output power that comes from the other polarization.
Because the errors are near Gaussian, the standard deviation of ``M`` is about 6% of its mean.
The register default of 3072 (released at 3840) therefore sits well above the converged floor of
both formats, and the release level lies more than five deviations above it, so a converged
equalizer holds its lock without chatter. An output with 10% crosstalk or more stays above the
release level and never locks.

Starting from its maximum, ``M`` needs about ``2^A ln(65535 / 600)``, or 1,200 blocks at NS = 8,
to fall to the threshold on a converged equalizer. That is well inside the EQUALIZE timeout, and
the equalizer at NS = 8 takes a similar time to converge.

Acquisition
-----------

We acquire with CMA at the geared fixed step, from up to three starts, because a start from the
spike with the ring decisions and the per-tap steps stalled on unfavourable polarization states.
When the channel splits each source evenly over both polarizations (``|M11|^2 = 0.5``, a linear
state at 45 degrees or a circular state), each output of the spike holds both sources in equal
parts. That point is a saddle of the CMA cost, where by symmetry the gradient that separates the
sources vanishes. The sign test of the per-tap steps then sees only noise, the levels of the
cross filters stay at ``8 cfg_step_max`` and those filters hardly move. In RDE the ring decisions
meanwhile pull the gain toward the inner ring, where the ring error is small, so ``M`` fell below
the threshold and ``mimo_lock`` rose on a mixed output at about a third of the nominal power
(``qam16_operating_pos``, where FINE then timed out on every attempt). The double-precision
model, which ran the same rule, stalled on the same channels, and so did states that split the
sources less evenly, such as a linear state at 22.5 degrees.

While the unit acquires, every tap moves at the geared step, the cross filters included, and in
16QAM the CMA radius ``Ra`` holds the gain near nominal, so a mixed output keeps a large ring
error in ``M`` and does not lock. From the saddle itself only noise moves the taps, and that is
slow. Start 1 turns the linear states by 22.5 degrees and start 2 turns the states between the
45 degree linear and the circular ones likewise, so for every state one of the three starts lies
well off the saddle. A linear state at 45 degrees, for example, becomes ``|M11|^2 = 0.85`` or
0.15 from start 1. The retries cost at most two windows of 8,192 vectors inside the EQUALIZE
timeout of tg_seq, and the favourable states, which lock from the spike, are not affected.

In 16QAM the per-tap levels wait until the gear has fallen to 0 after the first lock, and not
just for the lock. CMA against ``Ra`` can bring ``M`` only just below the threshold, and with the
levels started at that lock (at the acquisition step) ``edge_qam16_pos_run`` held its lock but
missed its BER margin, with 5,345 errors against 4,817 allowed and its SNR monitor at 16.27 dB
against the model's 16.63 dB. With the geared step kept on every tap through the four octaves
of the gear, it gives 3,187 errors against 3,921 allowed and 16.61 dB against 16.83 dB. In QPSK
the levels start at the first lock. Kept through the gear there, the large step left ten zero
LLRs on the Y output of ``pol_cold_45`` in the first 1,300 cycles of TRACK.

A 16QAM lock that is released before the gear has run down sends the unit back to the CMA error.
RDE at the acquisition step from a disturbed start pulls the gain toward the inner ring, as it
does from a mixed start, and the released lock did not return in EQUALIZE.

The cold starts in fixed polarization states were run at NS = 8 with
``make top-test NS=8 TEST=<case> SEED=1``. The table gives the cycle of the first beat, the number
of cold attempts, the design's BER and its SNR monitor against the model's.

========================== =========== ======== ========== ===================
Case                       First beat  Attempts BER        SNR monitor (model)
========================== =========== ======== ========== ===================
``qam16_state_22``         17,175      1        3.38e-3    16.49 (16.39) dB
``qam16_state_40``         24,222      1        4.15e-3    16.35 (15.66) dB
``qam16_state_45``         24,671      1        4.44e-3    16.21 (16.25) dB
``qam16_state_67``         17,688      1        3.63e-3    16.43 (16.31) dB
``qam16_state_circular``   33,575      1        3.87e-3    16.36 (16.19) dB
``qam16_state_elliptic``   18,969      1        4.11e-3    16.34 (14.60) dB
``qam16_operating_pos``    22,488      1        5.87e-3    15.94 (15.78) dB
``qam16_operating_neg``    19,228      1        5.16e-3    16.11 (15.83) dB
``qam16_pol_state``        13,331      1        0 errors   24.40 (24.52) dB
``freq_qam16_0``           14,228      1        3.80e-3    16.42 (16.43) dB
``freq_qam16_m5000``       14,613      1        2.66e-3    16.72 (16.83) dB
``freq_qam16_p2500``       14,549      1        2.44e-3    16.78 (16.81) dB
========================== =========== ======== ========== ===================

Every case reaches frame lock in its first cold attempt and within its BER margin.
``qam16_operating_neg`` leaves one unflagged block a quadrant off in TRACK (cycle 24,521), after a
phase slip. Two states read well above the model. The model's equalizer adapts from the first
vector while its timing loop still pulls in, locks early and keeps part of the other source
(``python3 dv/py/mimo_trace.py`` on the run folder gives the share of each output's own source).
In the elliptic state it keeps about 3% in X (a share of 0.955 at the first lock and 0.978 at the
end of the record), and at 40 degrees about 1% (0.977 at the first lock and 0.992 at the end).

The first lock also needs a settled timing loop. On ``freq_qam16_m5000`` and
``freq_qam16_p2500`` a CMA lock taken while tg_tr's frequency word still pulled in after the
coarse word load was released within 300 cycles of SOURCE, so tg_seq holds the unit in TIMING
until the timing lock has stood for 192 cycles (tg_seq, States).

Implementation
--------------

================== ==============================================================
Figure             Value
================== ==============================================================
FIR multipliers    NSYM x 2 x 120 (14 x 12), 15,360 at NS = 128
Gradient products  4 filters x 15 taps x NSYM/4 lanes x 4 (12 x 12)
FIR latency        5 vectors plus 2 cycles
Update loop        17 vectors from the last gradient block to its first use (19 with
                   per-tap steps)
Update period      ``P`` = 16 vectors at NS = 8, 8 at NS = 16, 4 from NS = 32
MUCMA path         ``mucma_corr`` at vector ``u + 4`` acts on block ``u``'s gradient
================== ==============================================================

Every multiplier has a registered product, and all but the gradient path's squares have
registered inputs. The squares take the gradient path's copy of the output register through the
4:1 lane select. ``c_d`` and ``gamma_code`` are registered at vector ``u + 4``, their product
(16 x 8) at ``u + 5``, and ``g_d`` is rounded and clipped from it at ``u + 6``. The lag samples
``x_out`` are registered at ``u + 6`` as well, so they meet ``g_d`` in the MUCMA products at
``u + 7``.

The adder trees reduce each group of four terms (eight in tg_srcmon's first stage) with
carry-save adders and finish with one carry-propagate add per stage. Each stage is only as wide
as its exact sum, so the FIR trees add 28, 30 and 32 bits in their three stages. In the FIR trees
each of these adds is a carry-select add: the upper half is formed for both carries and picked by
the carry out of the lower half, because synthesis builds a plain add as one ripple chain. The
rounding offset of a FIR output is below ``2^12`` and only carries into bit 12, so the output
register takes the clip tests and the rounded value formed for both carries, with no add across
the 32-bit sum. The tap update rounds ``S`` at one vector and adds it at the next.

In the per-tap step path, the mantissa ``M`` of each component is registered beside its level,
from the values that the level and its flags take at the same edge. The acquisition and start
levels are whole octaves, so an acquiring or fresh component takes ``M = 256``. The first stage
multiplies ``M`` by the four bytes of ``S`` and packs the four products into two rows in which
they do not overlap. The second adds both rows and the rounding constant ``2^(s-1)`` with one
carry-select add, and the third is a bare arithmetic shift by ``s``. The step enable
``cfg_step_min < cfg_step_max`` that schedules the update is compared before it is registered
with the vector. The step source select of each group of eight accumulator components compares
its own copy of the two settings, registered with the vector, so it takes the same value at the
same edge without one compare driving all 120 components. The level bounds ``Llo`` and ``Lhi``
are formed from the registered settings. The restart counter that schedules the updates counts
to ``3P + 16`` and then wraps to ``2P + 17``, which keeps its phase modulo ``P`` and 4, so it is
7 bits wide at NS = 8.
The gear and its fall counter sit beside the lock register on the control clock, and the geared
exponent is registered beside ``cfg_mu_shift`` from the values that both take at the same edge,
so the shifters of the fixed-step update are driven by a register as before. Saturation is
flagged in 15 groups of eight accumulator components, each with its own toggle register, and a
register on the free-running clock takes the OR of the groups' edges to ``tap_saturated``. ``mimo_lock``, ``mimo_centroid`` and ``out_suspect`` come from registers on the
free-running clock as well. The copies of the lock and the centroid load the value that their
registers behind the control clock gate take at the same edge, and ``out_suspect`` loads on the
valid vectors (it is set by a reset), because the clock tree behind a gate alone used up most of
the output budget. The smoothed gradient of the per-tap steps is formed as
``(3 gbar + S) >>> 2``, one sum of three terms, which equals the update written above. Both
step paths clamp their rounded update to ``+-2^24`` before its register, so the accumulator adds
26 bits. An update of that size saturates every 24-bit accumulator in its own direction with or
without the clamp, so ``acc`` and ``tap_saturated`` are the same.

The block sums of the gradient path end in a carry-select add, and each MUCMA weight product
has its own copy of ``gamma_code``. In the centroid, the moment ``N`` and its negation are summed
side by side (the negation as the sum of the inverted group sums plus four), so the magnitude
needs no second carry chain. The divisor is registered at the weight of the next division step,
so no shifter sits between the step counter and the division, and each division step takes its
compare from the borrow of the subtract. The 41-bit adds of the step product and of the
division are split into three carry-select parts, and the tap accumulators add each update with a
carry-select add ahead of their saturation flags. None of this changes a result.

Verification
------------

The unit testbench (``make unit-mimo NS=8 SEED=1``) drives tg_mimo directly. Stimulus and
double-precision references come from its generator, which models raised-cosine QPSK and 16QAM
(roll-off 0.1) through a rotation, a quarter-symbol DGD and a second rotation, with AWGN. The
expected FIR outputs are computed in the testbench from the formula above. Where taps are forced,
the testbench writes the accumulators directly while ``seq_hold`` is high.

===================== ============================================================ ==========
Test                  Check                                                        Result
===================== ============================================================ ==========
``fir``               forced random taps and random inputs with bubbles, every     pass
                      output bit-exact and ``out_suspect`` as specified
``bubble``            one input with and without 45% bubbles, adaptation, MUCMA,   pass
                      centering, hold and Y restart active, identical outputs,
                      flags, lock and centroid
``cma``               QPSK channel at 20 dB SNR, mean CMA error over the last      pass
                      quarter within 30% of the reference, settling time within
                      30%, lock reached, no saturation
``cma_lock_release``  after ``cma``, ``cfg_lock_thresh = 0`` releases the lock     pass
                      and every later block is flagged
``step``              as ``cma`` with per-tap steps between exponents 3 and 8      pass
``rde``               16QAM channel at 25 dB SNR, an unlocked run in RDE mode      pass
                      equal to a CMA run at radius ``Ra``, then CMA with an
                      early lock and RDE from the midpoint, final RDE error
                      between 0.7 and 1.4 times the reference
``yrestart``          reload rule exact with held taps, and while X adapts         pass
``center``            centroid formula, no shift while disabled, exact two-tap     pass
                      shifts toward the center while enabled
``reset``             reset in mid-traffic, no output during reset, a vector in    pass
                      the first cycle after it taken, spike taps and exact outputs
``saturate``          accumulators forced near their limits with a large step      pass
                      clamp and pulse ``tap_saturated``
``lock_window``       the taps at starts 1, 2 and 0, exactly, after three windows  pass
                      of 8,192 adapting vectors without a lock, a lock soon
                      after a retry and after a taps reset, a free relock after
                      a release past the window, and held vectors not counted
``lock_lane``         taps held with MUCMA on: no lock when only symbol 0 of each  pass
                      vector lies on the CMA radius and the others are zero, a
                      lock when all four do
``gear``              fixed step at exponent 12: a run that never locks equals a   pass
                      locked run at exponent 8, and a run whose lock threshold
                      opens at vector 700 equals an unlocked run whose exponent
                      rises by one at vectors 2,749, 4,797 and 6,845
``mucma``             Y copied onto the X source and the gradient pipeline flushed pass
                      with held vectors, correlation above 0.9 without MUCMA,
                      below 0.3 with it over the second eighth and the last
                      quarter of the run, Y error below 0.3 at the end
``mucma_off``         as ``mucma`` with 256-symbol windows and MUCMA off for the   pass
                      last third
===================== ============================================================ ==========

With ``make unit-mimo NS=8``, every test passes on seeds 1 to 12. The MUCMA tests measure the
correlation over whole spans of the run (the largest coefficient over lags -3 to 3), because one
64-symbol window reads about 0.2 on independent sources and its largest lag went past 0.3 in
about one window in thirty. The early span is what tells the MUCMA start apart: on the RTL before the reload,
seeds 1, 2 and 6 read 0.72 to 0.96 over the second eighth (the Y output still on the X source)
and a Y error of 0.136 to 1.775 at the end, and with the reload 0.03 to 0.05. The held vectors
after the copy keep the updates of blocks from before the copy out of the copied filters, which
otherwise started the two filters apart, so that on seed 5 the run without MUCMA left the X
source on its own. The ``gear`` test writes no taps and checks the gear exactly, by
comparing whole runs, and it stops before the unlocked run reaches its retry at 8,192 vectors,
so the last fall of the gear (from 1 to 0) is not compared. The generator's references step the
gradient lane as the design does, in CMA and in RDE, and sum ``P`` blocks per update like the
design.

We tried gating each lag of ``mucma_corr`` in tg_srcmon by a significance test against the
window's estimation noise (``|c|^2 > 4 px py / N``) together with gamma 0.75. Run alone on seeds
1 to 16, ``mucma`` and ``mucma_off`` then passed 30 of 32 times against 19 of 32 without it, but
``make top-test NS=8 TEST=operating_neg SEED=1`` no longer reached frame lock, so the change is
not in the design.

The unit elaborates and passes lint at NS = 8, 16 and 128, and its tests run at NS = 8.

The level floor only acts from NS = 32, where no unit test runs. ``make mcheck-mimo NS=32
SEED=1`` compares the unit with its bit-true model there, and its per-tap configurations
(``cfg_step_min`` of 2 to 4) start and stop the levels at the floor of 48. It passes all 96
checks. ``make link-model`` checks the floor at NS = 128 with the whole-block bit-true model
alone. Each of its twelve runs is a cold start with
the register reset values and unit CD coefficients on a static clean DP-QPSK channel (22 dB, no
offset or linewidth, 40,000 cycles) with its own seed and a rotation between 0 and 0.5 rad. A run
passes when TRACK comes within 60,000 cycles of ENABLE and the link then holds it with
``mimo_lock`` high to the end.

===================== ============ ================= ============ ===============
Levels                Runs passed  ENABLE to TRACK   Mean ``M``   Lowest level
                                   (cycles)          in TRACK     in TRACK
===================== ============ ================= ============ ===============
down to 48            11 of 12     8,719 to 9,445    290 to 1,050 48
floor of 64           12 of 12     8,719 to 9,445    289 to 380   64
===================== ============ ================= ============ ===============

The mean of ``M`` is taken over TRACK in each run. The failing run (seed 11, 25 degrees) burst
from its first TRACK vector on, lost ``mimo_lock`` and went cold at cycle 22,128.
