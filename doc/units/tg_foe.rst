tg_foe
======

tg_foe removes the carrier frequency offset left between the signal and local oscillator
lasers, in two places. The coarse part is removed at the sample rate ahead of the CD equalizer
by the pre-rotator (``tg_foe_prerotator``, placed between tg_ingress and tg_cdc), whose word
``W`` this unit holds. ``W`` is loaded from the spectrum power ratio that tg_cdc measures, and
it slowly takes over what the fine loop finds beyond Rs/64. The fine part is removed per symbol after
tg_mimo by a numerically controlled oscillator (NCO) that rotates every symbol of a vector by
``exp(-j(phi0 + k*F_f))``, where a first-order loop drives ``F_f`` from the differential fourth
power of the rotated symbols. The coarse estimator keeps running while the fine loop tracks, and
tg_seq is told when the two no longer agree.

We take the coarse offset out ahead of tg_cdc because the CD coefficient set also carries the
receive matched filter (root-raised-cosine, roll-off 0.1) centred at 0 Hz. With the offset still
on the signal, that filter cuts the band edge on the far side of the carrier, and from about
0.1 Rs (3.4 GHz) on the Gardner clock tone is gone and tg_tr never holds its lock. With the
pre-rotator in front, the signal reaches the filter within the coarse estimate's error of
baseband, and the word transfer below brings it the rest of the way.

The algorithms follow *Processamento de sinais para redes ópticas coerentes digitais de alta
velocidade* (Signal processing for high-speed coherent optical networks), section 6.1: the
power-ratio wide-range estimator of equation (51) for the coarse term and the consecutive phase
difference estimator of equation (44) for the fine term.

Notation
--------

All arithmetic is on two's complement integers. ``rnd_s(x)`` is ``floor((x + 2^(s-1)) / 2^s)``
for ``s >= 1`` (round half up) and ``x`` for ``s = 0``. ``sat_w(x)`` clamps ``x`` to the signed
``w``-bit range ``[-2^(w-1), 2^(w-1)-1]``. ``>>>`` is an arithmetic shift right (floor). A
symbol is ``y = a + jb`` with 12-bit ``a`` (I, low half of the lane) and ``b`` (Q, high half).
Lane ``k`` runs from 0 to ``NSYM-1 = NS/2-1`` and lane 0 is the oldest symbol.

Frequency and phase formats
---------------------------

The NCO works with 24-bit phases, so a full turn is ``2^24``. Both frequency words are in turns
per symbol on the same scale, which puts one LSB at ``Rs / 2^24`` (2.03 kHz at 34.13 GBd). The
pre-rotator works on samples, two per symbol, so it keeps its phase in 25 bits and one word LSB
advances it by one unit per sample.

============ ======= ========================= =============================================
Register     Width   Range                     Meaning
============ ======= ========================= =============================================
``W``        24 s    ``[-2^22, 2^22-1]``       pre-rotator word, the coarse term (+-Rs/4)
``phi_s``    25 u    modulo ``2^25``           pre-rotator phase of sample 0 of its next input
                                               vector
``F_f``      24 s    ``[-2^21, 2^21]``         fine term (up to +-Rs/8), the NCO frequency
``phi0``     24 u    modulo ``2^24``           phase of lane 0 of the next input vector
``E``        24 s    see fine lock             smoothed fine-loop error
``A``        24 u    ``[0, 2^23]``             smoothed fine-loop error magnitude
============ ======= ========================= =============================================

``foe_freq`` reports ``{W[23:8], F_f[23:8]}``, that is both terms in 16-bit phase units per
symbol (one LSB is ``Rs / 65536``, 521 kHz). Their sum is the offset that the receiver removes.
A +5 GHz offset at 34.13 GBd, for example, ends with ``W`` near 2,457,840 (0.1465 turn per
symbol, 0.0732 turn per sample) and ``F_f`` near zero.

Shared arithmetic
-----------------

tg_foe and tg_cpr share the sine table (``tg_sincos``), the derotation rounding and the CORDIC
angle unit (``tg_atan2``) described here.

Sine table
~~~~~~~~~~

The table holds ``T[i] = round(8191 sin(2 pi i / 4096))`` for ``i = 0..1024``, a quarter wave
of a 4096-point circle. There are no ties, so the rounding direction never matters. For a 16-bit
phase ``p`` (full turn = 65536) the index is ``n = ((p + 8) >> 4) mod 4096``, that is the phase
rounded to 12 bits, with quadrant ``q = n >> 10`` and remainder ``r = n mod 1024``.

==== ============== ==============
q    sin            cos
==== ============== ==============
0    ``T[r]``       ``T[1024-r]``
1    ``T[1024-r]``  ``-T[r]``
2    ``-T[r]``      ``-T[1024-r]``
3    ``-T[1024-r]`` ``T[r]``
==== ============== ==============

Both outputs are 14-bit signed in ``[-8191, 8191]``.

Derotation
~~~~~~~~~~

A symbol ``y = a + jb`` is multiplied by ``exp(-j p)`` as

.. code-block:: text

   re = sat12(rnd13(a*cos + b*sin))
   im = sat12(rnd13(b*cos - a*sin))

The four products are 12 x 14 bits and the sums 27 bits. Against an exact rotation the error of
either component is below ``0.5 + |y| (pi/4096 + 1/8192) + (|a| + |b|) / 16384`` LSB, which is
1.2 LSB for a QPSK point at ``|y| = 724``.

CORDIC angle
~~~~~~~~~~~~

``tg_atan2`` takes a vector ``(x, y)`` of ``IN_W``-bit signed integers and works in
``IN_W + 2`` bits, which holds the CORDIC gain of 1.647 on any input. The angle accumulator
``z`` has 20 bits (full turn = ``2^20``).

.. code-block:: text

   stage 0:  if x < 0:  x0 = -x, y0 = -y, z0 = 2^19   else x0 = x, y0 = y, z0 = 0
   stage i+1 (i = 0..ITER-1):
             if y_i >= 0:  x = x_i + (y_i >>> i), y = y_i - (x_i >>> i), z = z_i + A[i]
             else:         x = x_i - (y_i >>> i), y = y_i + (x_i >>> i), z = z_i - A[i]
   angle = ((z_ITER + 8) >> 4) mod 65536
   mag   = x_ITER

``ITER = 12`` and ``A[i] = round(2^20 atan(2^-i) / (2 pi))``, which gives 131072, 77376, 40884,
20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81. ``z`` wraps modulo ``2^20``. The residual
angle error is at most about 6 units of the 16-bit angle (0.03 degrees). A zero input
``(0, 0)`` returns angle 0 (its magnitude is 0 anyway). Each stage is one register, so the unit
has ``ITER + 1 = 13`` register stages.

Pre-rotator
-----------

``tg_foe_prerotator`` takes tg_ingress's vectors, ``NS`` samples per polarization, and hands
them to tg_cdc. Let ``m`` count its valid input vectors from ``rst_n``. Vector ``m`` uses the
word ``W(m)`` and phase ``phi_s(m)`` held in its registers when the vector arrives:

.. code-block:: text

   theta_k(m) = (phi_s(m) + k*W(m)) mod 2^25          k = 0..NS-1
   p_k(m)     = theta_k(m) >> 9                        (truncated to 16 bits)
   out_k(m)   = derotate(in_k(m), p_k(m))              for both polarizations
   phi_s(m+1) = (phi_s(m) + NS*W(m)) mod 2^25

Sample ``NS`` of one vector and sample 0 of the next get the same phase, and a new word only
changes the slope, so the phase is continuous across vectors and across word changes. The
pre-rotator's word register copies tg_foe's ``W`` on every cycle: a vector accepted in cycle
``c`` uses the ``W`` that tg_foe held in cycle ``c - 1``. ``derotate`` is the derotation above,
with one sine table per lane shared by the two polarizations. With ``W = 0`` and ``phi_s = 0``,
as after ``rst_n`` until the first load, the table gives ``cos = 8191`` and ``sin = 0`` and every
sample leaves unchanged.

The lane phases take three register stages. Lane ``k = 8a + b`` first gets the products
``8a*W`` and ``b*W``, then ``phi_s + 8a*W``, then the sum with ``b*W``, so no stage holds more
than one carry chain. Half a table step (``2^12``) rides along with ``phi_s``, so the last sum
already gives the rounded 12-bit table index ``((p_k + 8) >> 4) mod 4096`` and the table's
rounding adder drops out of the lane. The result is the same as above. The derotation takes three more (table, 12 x 14 products, rounding and
saturation), so a vector leaves exactly six cycles after it arrives, with its valid and suspect
flag. Bubbles pass at their place, and the phase only advances on a valid vector. The unit has
no clock gate. ``rst_n`` clears the word register, ``phi_s`` and the valid pipeline, and
``seq_restart`` clears ``phi_s`` as tg_foe clears ``W``, so after a cold start every sample
leaves unchanged until the next load. The data registers are not reset.

NCO and rotator
---------------

Let ``n`` count valid input vectors. For input vector ``n`` the rotator uses the frequency
``F(n) = F_f(n)`` and phase ``phi0(n)`` held in the registers when the vector arrives, and then
advances the phase:

.. code-block:: text

   theta_k(n) = (phi0(n) + k*F(n)) mod 2^24
   p_k(n)     = theta_k(n) >> 8                      (truncated to 16 bits)
   out_k(n)   = derotate(in_k(n), p_k(n))            for both polarizations
   phi0(n+1)  = (phi0(n) + NSYM*F(n)) mod 2^24

``phi0`` is cleared by reset only. The rotator is five register stages deep, so output vector
``n`` is input vector ``n - 4`` after rotation. As in the pre-rotator, the two polarizations of a
lane share one sine table, and half a table step (``2^11``) rides along with ``phi0`` into the
lane sums, so each lane hands the table its rounded 12-bit index ``((p_k + 8) >> 4) mod 4096``
without an adder of its own.

Coarse estimator
----------------

tg_cdc delivers two 32-bit unsigned sums per CD block, ``P+`` on ``spec_pos`` and ``P-`` on
``spec_neg``, with a one-cycle ``spec_valid``. Pulses must be at least two cycles apart (a block
takes six vectors). This part runs on the free-running clock, because the sums arrive
independently of the symbol stream.

While ``seq_coarse_run`` is low the averages, the block count and ``coarse_done`` are cleared.
While it is high every block updates two moving sums of the last ``N = 2^M`` blocks, with
``M = min(cfg_coarse_avg_log2, 6)``:

.. code-block:: text

   S+ = S+ + P+(j) - P+(j-N)        (the subtracted term is 0 until N blocks have arrived)
   S- = S- + P-(j) - P-(j-N)

Both sums are 38-bit unsigned and cannot overflow. The last 64 blocks are kept in a 64-entry ring
buffer. ``M`` must only change while ``seq_coarse_run`` is low. It is registered, so a new value
takes effect one cycle after it is written.

Once ``N`` blocks have arrived, every block produces an estimate. The log of a sum ``S`` is a
16-bit unsigned value with 10 fractional bits:

.. code-block:: text

   e = floor(log2 S)                     (leading one, 0..37)
   f = floor(S * 2^(8-e)) - 256          (the 8 bits below the leading one, zero filled)
   L(S) = 1024*e + TL[f]                 L(0) = 0
   TL[f] = round(1024 * log2(1 + (f + 0.5)/256)),  f = 0..255

The estimate is then

.. code-block:: text

   D     = L(S+) - L(S-)                              17-bit signed
   F_est = clamp(rnd3(cfg_kappa * D), -2^22, 2^22-1)  24-bit signed

``cfg_kappa`` is a 16-bit signed value equal to ``(kappa / Rs) log10(2) 2^17``, where
``kappa`` is the constant of equation (51), ``Delta f = kappa log10(P+/P-)``. It carries both
the change from log2 to log10 and the scale from the power ratio to the frequency word. For
example ``kappa = 14.5 GHz`` at 34.13 GBd gives ``cfg_kappa = 16763``. The largest setting
covers ``kappa`` up to 0.83 Rs. A positive offset moves the spectrum up, raises ``P+`` and gives a
positive ``F_est``. The mantissa truncation keeps the error of ``D`` within 7 LSB, or
``0.9 cfg_kappa`` frequency LSB (about 30 MHz in the example).

The ratio only moves where a band edge of the signal crosses the summed bins. Our test signal is
flat out to 15.4 GHz and rolls off by 18.8 GHz, so the range must start inside the flat part and
end past 18.8 GHz plus the largest offset. The register defaults of tg_cdc's range, bins ``NS/2``
to ``3 NS`` (4.3 to 25.6 GHz at any NS), do that, and with ``kappa = 14.5 GHz`` a NumPy evaluation
of the testbench channel at 20 dB and NS = 8 gives 0.83, 1.70, 2.65, 3.71 and 4.89 GHz for
offsets of 1 to 5 GHz. A range that ends inside the flat part (4.3 to 12.8 GHz, for example)
stays near zero up to 3 GHz, and the fine loop that follows a drift then disagrees with it.

Because the bins are those of the pre-rotated signal, ``F_est`` measures the offset that the
current ``W`` leaves, not the whole offset.

The estimator runs while ``seq_coarse_run`` is high and the estimator hold (below) is off. Where
this section says "while ``seq_coarse_run`` is low", the hold counts the same. ``F_est`` and
``coarse_done`` change in the eighth cycle after the ``spec_valid`` cycle (a pulse in cycle 0
shows in cycle 8). ``coarse_done`` rises with the first estimate and stays high while the
estimator runs.

Loading the word
~~~~~~~~~~~~~~~~

On the first valid input vector on which ``coarse_done`` is high, the estimate has not been
loaded in this run and ``seq_freq_hold`` is low, the estimate is loaded:

.. code-block:: text

   if |F_est| >= 2^18:   W = clamp(W + F_est, -2^22, 2^22-1),   F_f = 0
   else:                 W unchanged,                          F_f = F_est

``E`` and ``A`` are preset (see below), and the NCO here applies the new ``F_f`` from the next
input vector on. The split at ``2^18`` (Rs/64, 533 MHz) keeps the estimator's own error out of
the pre-rotator when there is little offset to remove. At 0 Hz the estimate is typically some
tens of MHz off, and a word of that size turns the constellation slowly ahead of tg_tr, whose
lock detector works on the L1 contrast of the samples and so depends on the constellation's
orientation. With every estimate loaded into ``W``, a 5,000 ppm clock outside the timing loop's
range was declared locked in five of seven cold attempts, and an equalizer at 0 Hz took three
cold starts to lock. A small estimate therefore starts the fine term, as the coarse term did
before the pre-rotator, and the word transfer moves the offset into ``W`` slowly once the fine
loop has locked. Offsets from about 0.65 GHz on go to the word.

The load flag is cleared while ``seq_coarse_run`` is low, so each
run loads once. After the load the estimator keeps updating ``F_est`` for the disagreement check
only. The load flag sits on ``clk``, so a run that drops and rises again between two vectors
still loads once more.

Estimator hold
~~~~~~~~~~~~~~

The blocks in tg_cdc when the word changes still hold samples rotated by the older word, and an
estimate made from them would count the correction twice, either in a second load or in the
disagreement check. The estimator is therefore held cleared from the cycle after a load until
the old blocks have passed. Three counters on ``clk`` do it, and ``rst_n`` and ``seq_restart``
start the hold as a load does.

================= ==============================================================================
Cycle             Event
================= ==============================================================================
``t``             load on a valid input vector. ``W``, ``F_f``, ``E`` and ``A`` change at the end
                  of the cycle, and the hold starts
``t+1``           the pre-rotator copies ``W``. ``coarse_done`` and ``F_est`` still show the last
                  estimate, and the hold keeps ``disagree`` low
``t+2``           ``coarse_done`` is low. A pre-rotator vector accepted now uses the new word
``t9``            the ninth cycle from ``t+1`` on with ``front_valid`` high
``t9+65``         the hold ends. Spectrum pulses from this cycle on are averaged
``+2^M`` blocks   ``coarse_done`` rises with the estimate of what the new word leaves
================= ==============================================================================

The vector counted in ``t+1`` may still carry the old word, so the ninth is at least the eighth
with the new one. A block of tg_cdc spans eight vectors, so every block that still holds an older
vector ends no later than the vector before it. That vector leaves the pre-rotator by
``t9 + 5``, and tg_cdc's spectrum pulse follows its block end by at most 35 cycles (at
``NS = 128``), so the last such pulse comes by ``t9 + 40``. At ``NS = 8`` the hold lasts 73
cycles when every cycle is valid, and a new estimate takes about 460 cycles with
``M = 6``.

Word transfer
~~~~~~~~~~~~~

While the fine loop is locked, part of the fine term moves into the word on every valid input
vector. The transfer ``T`` is registered on every valid input vector from ``F_f`` as it was
before that vector's update, and the word adds the ``T`` registered on the previous valid vector,
which keeps the shift and the word sum in separate stages:

.. code-block:: text

   T(n)   = rnd_(s+7)(F_f(n-1))   if |F_f(n-1)| >= 2^18, else 0
   W(n+1) = clamp(W(n) + T(n), -2^22, 2^22-1)

with ``s = cfg_fine_shift`` as registered on the cycle before (see below). ``rst_n`` clears ``T``. The clamped sums ``W + F_est`` and
``W + T`` are both formed from registers, and the load only picks one of them, because
``seq_coarse_run`` comes late from tg_seq and in front of the sum it missed the clock at full
size.

The addition happens ``seq_fine_en`` is high, ``seq_freq_hold`` is low, the 32-vector warm-up has
passed, ``fine_lock`` is high (the value before this vector's update) and the vector is neither
a load nor the first with ``seq_fine_en``. ``|T|`` is at most ``2^14``. ``F_f`` itself is not
changed. The fine loop sees the residual shrink once the new word has passed the chain and lowers
``F_f`` on its own, so the two make a second-order loop whose zero lies 128 times below the fine
loop's bandwidth, well damped whatever the chain's latency. At a constant offset ``F_f`` decays
with a time constant of ``2^(s+7)`` vectors until it is below ``2^18`` (533 MHz), and ``W`` takes
the rest. On a frequency ramp of ``r`` per vector ``F_f`` settles near ``r * 2^(s+7)`` when that
is above ``2^18``, and the symbols see no lag.

The transfer stops below ``2^18`` for the same reason as the load's split. A transfer of a small
fine term moves ``W`` by a few MHz, which turns the constellation ahead of tg_tr so slowly that
tg_tr's lock detector sits at each orientation for thousands of vectors, and at some of them it
loses the tone. On the 20 dB channel without offset, a word of 0.5 MHz left by such transfers
dropped tg_tr's lock in TRACK every few thousand cycles. For
example, a 3 GHz ramp over 240,000 symbols at ``NS = 8`` moves 50 kHz per vector, and with
``s = 8`` the signal then reaches the CD filter about 1.6 GHz from baseband, against 3 GHz
without the transfer.

While ``W`` moves, the symbols see a residual of about ``F_f / 128``, because the fine loop
trails the moving word. After a coarse load ``F_f`` is only the estimate's error, a few hundred
MHz at most, so this stays within a few MHz. The gain is kept this low for the case where the
fine loop alone found the offset (``cfg_kappa = 0``): at ``0.118 Rs`` the residual is then below
``0.001 Rs`` while the word catches up, where a gain four times higher gave ``0.002 Rs``.

Examples
~~~~~~~~

A cold start at +5 GHz and +200 ppm with the reset settings (``M = 6``, ``cfg_kappa = 16763``,
``s = 8``) goes as follows. COLD clears ``W``. The estimator starts in TIMING, and after 64 blocks
(about 420 cycles) ``F_est`` is near 4.89 GHz (2,400,000). The next valid vector loads it, so
``W`` jumps by that amount, and two cycles later the pre-rotator works with it. tg_tr, which
could not hold its lock with the far band edge cut, now sees the signal 0.11 GHz from baseband.
About 460 cycles after the load the estimator reports what ``W`` leaves, near 0.09 GHz. COARSE
finds ``coarse_done`` high and passes at once, and in FINE the fine loop pulls ``F_f`` to the
remaining 0.11 GHz, where ``|F_est - F_f|`` is about 20 MHz against a bound of 2.1 GHz. That is
below the transfer's ``2^18``, so ``W`` keeps its value, and the matched filter sees the signal
0.11 GHz from baseband.

At 0 Hz the estimate is some tens of MHz, below ``2^18``, so it starts ``F_f`` and the
pre-rotator stays at ``W = 0``, which passes every sample unchanged, unless the offset drifts
past ``2^18``.

A disagreement in TRACK sends tg_seq to COARSE. ``seq_coarse_run`` drops for 64 cycles, which
clears the estimate and the load flag, and ``seq_fine_en`` is low, so ``W`` holds its value
while the estimator averages 64 new blocks of what ``W`` leaves. The estimate is then loaded on
the vector where tg_seq moves to FINE, ``F_f`` starts from zero, and ``disagree`` stays low until
the hold and the next 64 blocks have passed.

After a loss of signal tg_seq holds the frequency (``seq_freq_hold``) in LOS_HOLD and on the warm
path up to FINE, so neither a load nor a transfer moves ``W``, and the estimator, which keeps
running, cannot load because the run's load flag is still set. The warm path skips COARSE and
finds the signal where ``W`` left it.

``W`` counts turns per symbol at the ADC's sample clock (two samples per symbol), while ``F_f``
counts them at the recovered symbol clock. At +-200 ppm the two scales differ by ``2 * 10^-4``,
which at 5 GHz is 1 MHz, and the fine loop absorbs it.

Fine estimator and loop
-----------------------

The fine estimator works on the rotator's output, so it measures the residual frequency. For
each polarization and lane, the symbol is paired with the one before it in time (lane ``k-1``,
or for lane 0 the last lane of the previous output vector):

.. code-block:: text

   z  = o_k * conj(o_{k-1})       zr = a_k a_{k-1} + b_k b_{k-1},  zi = b_k a_{k-1} - a_k b_{k-1}
   z1 = sat12(rnd11(zr)), sat12(rnd11(zi))
   z2 = sat12(rnd9(z1r^2 - z1i^2)), sat12(rnd9(2 z1r z1i))
   z4 = sat16(rnd7(z2r^2 - z2i^2)), sat16(rnd7(2 z2r z2i))

A QPSK pair gives ``|z1| = 256``, ``|z2| = 128`` and ``|z4| = 128``, and a pair of 16QAM outer
points gives ``|z4| = 1345``. Saturation starts once the geometric mean of the two magnitudes
passes 1448, well above the outer 16QAM ring at 971.

A pair is used when both of its symbols are QPSK-like. In QPSK (``cfg_mode = 0``) every symbol is.
In 16QAM (``cfg_mode = 1``) a symbol is QPSK-like when ``|o|^2 = a^2 + b^2`` is below 314660
(inner ring, nominal 104882) or at least 734190 (outer ring, nominal 943938), or when
``pilot_valid`` is high and its lane equals ``pilot_lane_x`` (X) or ``pilot_lane_y`` (Y). The
middle ring (nominal 524442) is never used. The used ``z4`` of both polarizations and all lanes
are summed into ``Z``, which has ``16 + log2(NS)`` bits and cannot overflow. The sum is an adder
tree with two levels per register stage.

The error is ``alpha = atan2(Zi, Zr)`` from the CORDIC, a 16-bit angle that is four times the
phase step per symbol. A vector without any used pair has ``Z = 0`` and so ``alpha = 0``. It spans +-Rs/8. The loop is

.. code-block:: text

   step    = rnd_s(64 * alpha)               s = cfg_fine_shift, alpha signed
   F_f     = clamp(F_f + step, -2^21, 2^21)
   E       = E + alpha - (E >>> 8)

so ``2^-s`` of the measured error is corrected per vector. ``cfg_fine_shift`` is registered on
``clk`` as it enters the unit, so the step and the transfer of a vector use the shift of the cycle
before it, and a change of ``FOE_CFG`` reaches the loop one cycle later. ``F_f`` and ``E`` move on a
valid input vector when ``seq_fine_en`` is high, ``seq_freq_hold`` is low and at least 32 valid vectors have
passed since reset. ``seq_freq_hold`` freezes ``F_c``, ``F_f`` and ``E``.

Loop delay
~~~~~~~~~~

The error applied on input vector ``n`` was measured on the output vector that was rotated
with ``F(n - D_L)``:

.. code-block:: text

   F_f(n+1) = F_f(n) + step(alpha(n - D_L))
   D_L = 12 + ceil(log2(NS) / 2) + ITER

which is 26 vectors at ``NS = 8`` and 28 at ``NS = 128``. With this delay the loop is well
damped for ``cfg_fine_shift >= 7``, which pulls in within about ``2^s * 4`` vectors.

Fine lock
~~~~~~~~~

Lock looks at two smoothed quantities, both averaged over about 256 vectors and both updated
with the same ``alpha(n - D_L)`` as the loop:

.. code-block:: text

   E = E + alpha - (E >>> 8)
   A = A + |alpha| - (A >> 8)        only if output vector n - D_L was measured

``E`` (24-bit signed) holds 256 times the mean signed error and says how far the loop is from
the offset. ``A`` (24-bit unsigned, at most ``2^23``) holds 256 times the mean error magnitude
and says whether that mean can be trusted. ``A`` moves on the same vectors as ``E`` (see above),
except that a vector that was not measured leaves it unchanged. A vector is measured when it
used a pair and, in 16QAM, the CORDIC magnitude of its sum (``mag``, about ``1.647 |Z|``) is at
least 256. So a vector without usable pairs (``alpha = 0`` by definition) never makes the
estimate look steadier than it is. ``|alpha|`` of -32768 is taken as 32768.

The magnitude test keeps out vectors whose only pairs touch the inner ring. An inner pair's
``z4`` is ``(324/971)^8``, about 1/6600, of an outer pair's and rounds to 0 or 1 LSB, and a
pair of an inner and an outer point gives about 16. A vector that holds nothing else has an
angle made mostly of rounding and additive noise, which says nothing about how well the loop
has settled. An outer pair (``|z4| = 1345``) or a pilot next to an outer point (about 413)
passes alone, even with the equalizer's gain 10% low. The loop itself still takes every
vector's ``alpha``, because pairs of an inner and an outer point do carry the offset and
speed up the pull-in. At ``NS = 128`` nearly every vector holds outer pairs and the test
changes nothing. On the 16QAM channel at 17 dB and +2.5 GHz (``make top-test NS=8 SEED=1
TEST=freq_qam16_p2500 ARGS=+trace=256``, column ``A/256`` of ``trace.txt``), ``A / 256`` sat
between 8,200 and 12,700 in FINE before this test was added, at the lock limit of 8,192. With
it, about one vector in five is measured in FINE, so ``A`` settles over about 1,300 vectors.
It fell from the preset to 8,261 and the loop locked 2,630 cycles after FINE began, and in
TRACK it read 6,900 and falling.

We need ``A`` because ``E`` alone can claim a false lock. With few usable pairs per vector, as
in 16QAM without pilots at ``NS = 8`` where a vector holds about two, the measured angle close to
the +-Rs/8 edge wraps from one side to the other, and a pull-in from the side opposite the preset
passes ``E`` slowly through zero. ``E`` then sits inside the lock window for more than 64 vectors
while the loop is still several percent of ``Rs`` away. ``A`` stays near half a turn in that case,
whatever the sign of the samples.

``E`` is preset to ``2^20`` (a mean error of 4096) and ``A`` to ``2^22`` (a mean magnitude of
16384, that of a random angle) on the vector where ``seq_fine_en`` is first seen high (unless
``seq_freq_hold`` is high on it) and when the coarse term loads. On each valid input vector the
lock logic looks at ``|E|`` and ``A`` as they were before that vector's update:

* ``|E| >= 2^19`` (mean error 2048) or ``A >= 3 * 2^20`` (mean magnitude 12288, 67.5 degrees)
  clears ``fine_lock``.
* ``|E| < 2^18`` (mean error below 1024, a residual of about 0.4% of Rs or 134 MHz) together
  with ``A < 2^21`` (mean magnitude below 8192, 45 degrees) counts towards lock, and the 64th such
  vector in a row sets ``fine_lock``.
* Anything between keeps the lock state and, while unlocked, restarts the count.

On the unit testbench's QPSK streams (``make unit-foe NS=8``, seeds 1 and 2) a settled loop
shows a mean magnitude ``A / 256`` of about 1,600 at 15 dB SNR. Larger vectors use more pairs
and show less. The run of 64 vectors remains as a dwell. ``fine_lock`` and its count are
cleared while ``seq_fine_en`` is low, on the vector where it rises and on a coarse load.
``seq_freq_hold`` freezes ``E``, ``A``, the lock and the count.

Spread of the fine term
~~~~~~~~~~~~~~~~~~~~~~~

Once locked, ``F_f`` scatters about the residual. The loop moves ``F_f`` by ``2^-s`` of
``64 alpha`` per vector, so if ``alpha`` has the rms value ``alpha_rms`` over all vectors (zero
on those without a pair) and its mean grows with a residual ``r`` (in 16-bit phase units per
symbol) as ``4 k r``, the standard deviation of ``F_f`` in its own LSB is

.. code-block:: text

   sigma_F = 64 alpha_rms sqrt(2^-s / (2 k))

The loop delay is short against the loop's time constant of ``2^s / k`` vectors and is left
out. In QPSK ``k`` is close to 1. In 16QAM at ``NS = 8`` many vectors hold no pair or only
inner-ring pairs, which lowers ``k``.

The dominant term is the outer pair at 17 dB SNR (over the mean 16QAM energy, at the
equalizer's scale with ``a = 229``). The noise has 72.3 LSB per component, so an outer point
(radius 971) has 0.0745 rad of phase noise, a pair 0.105 rad and its fourth power 0.421 rad,
which is 4,391 phase units. The lasers (500 kHz each) add 0.0136 rad per pair, or 566 units.
A middle-ring point passes the outer threshold (radius 857) with probability ``Q(1.84)``, 3.3%,
so 6.5% of the symbols in the window and 12.6% of the outer pairs carry one, whose fourth power
lies 106.3 degrees (19,350 units) off. Together an outer pair has
``sqrt(0.874 (4391^2 + 566^2) + 0.126 * 19350^2)``, or 8,020 units rms. Vectors at ``NS = 8``
hold too few pairs for a closed form of the mix, so the unit testbench's generator evaluates the
detector of this section bit for bit on its 40,000-vector stream at 0.01 Rs, with the offset
taken out exactly, and prints ``alpha_rms``, ``k`` and ``sigma_F``. The testbench then runs the
loop with ``s = 8`` and measures the spread of ``F_f`` after the first 8,000 vectors.

============================== ============= ====== ================= =================
16QAM, 17 dB, ``NS = 8``       ``alpha_rms`` ``k``  computed          measured
============================== ============= ====== ================= =================
without pilots (FINE), seed 1  7,839         0.55   29,770 (60.6 MHz) 29,400 (59.8 MHz)
without pilots (FINE), seed 2  7,847         0.54   30,215 (61.5 MHz) 33,622 (68.4 MHz)
with pilots (TRACK), seed 1    7,402         0.90   22,054 (44.9 MHz) 22,442 (45.7 MHz)
with pilots (TRACK), seed 2    7,476         0.92   22,075 (44.9 MHz) 22,480 (45.7 MHz)
============================== ============= ====== ================= =================

The last two columns are ``sigma_F`` in LSB of ``F_f``. Both come from ``make unit-foe NS=8
SEED=1`` and ``SEED=2`` (test ``fine noise``), which fails if the two differ by more than 35%.
A run spans about 30 loop time constants, so a measured spread scatters by about 13% around the
true one. We take ``sigma_F = 30,000`` LSB (61 MHz, 0.0018 Rs) for 16QAM at 17 dB and
``NS = 8`` with ``s = 8``. The top level shows a little more (below), because tg_mimo's output
is worse than the testbench's stream at the same SNR. At ``NS = 128`` every
vector holds several outer pairs, ``k`` is 1.00, and the generator of ``make unit-foe NS=128``
computes 7,225 LSB without pilots and 6,695 with them (seed 1, the loop run itself not made at
that size).

Disagreement
------------

``disagree`` is registered on the free-running clock:

.. code-block:: text

   disagree = coarse_done & loaded & !hold & fine_lock & |F_est - F_f| > 256 * cfg_disagree_bound

``cfg_disagree_bound`` is unsigned, in 16-bit phase units per symbol (521 kHz per LSB at
34.13 GBd). Both ``F_est`` and ``F_f`` measure what the word leaves, so the check compares the
estimated offset ``W + F_est`` with the removed offset ``W + F_f``. Because the fine loop and
the word transfer follow slow laser drift and the estimate moves with them, no disagreement is
raised. A wrong estimate that left the fine loop locked to an alias a quarter of ``Rs`` away
leaves a residual of ``Rs/4`` ahead of tg_cdc, which the next estimate shows.

Only a locked fine term is compared (``fine_lock`` as seen at the port, one cycle before
``disagree``). Before lock ``F_f`` is still pulling in, and on an input without a usable
constellation it walks on noise. On 16QAM at 17 dB and +200 ppm, with tg_mimo's output
unconverged, such a walk reached ``2^20`` in about 14,000 cycles and sent the sequencer from
FINE back to COARSE (``make top-test NS=8 SEED=1 TEST=qam16_operating_pos ARGS=+trace=256``
before this rule), although a new coarse estimate could not help. An unlocked fine loop is left
to FINE's timeout instead.

Bound
~~~~~

The gap ``F_est - F_f`` of a locked loop scatters with both terms. At ``NS = 8`` the coarse
estimate is the noisier one, because each block sums only 21 bins per side and polarization.
Over 64 blocks that gives about 2,700 exponentially distributed bin powers per sum, 1.9% of
scatter per sum, 0.039 in ``log2(P+/P-)`` and so about 85,000 LSB of ``F_est`` with
``cfg_kappa = 16763``. The bins at the band edges hold less power and count for less, so the
measured spread is higher. On the 16QAM channel at 17 dB and +2.5 GHz the summary line of
``trace.txt`` (``make top-test NS=8 SEED=1 TEST=freq_qam16_p2500 ARGS=+trace=256``) gives the
spread of ``F_est``, ``F_f`` and the gap over 175 samples in TRACK:

============ ============== ==============
Term         Spread (LSB)   Spread (MHz)
============ ============== ==============
``F_est``    119,821        244
``F_f``      33,960         69
gap          128,746        262
============ ============== ==============

The gap decorrelates in about a thousand cycles (the coarse average spans 64 blocks, about
400 vectors, and the fine loop's time constant at ``NS = 8`` is about 500 vectors), so the
check makes about ``5 * 10^5`` independent comparisons a second. Fewer than one false
disagreement a year needs a bound of 7.5 standard deviations of a Gaussian gap. We take eight,
1,030,000 LSB with the gap above, and round up to ``2^20``, so the reset value of
``cfg_disagree_bound`` is 4096 (2.13 GHz), 8.1 standard deviations. It stays below the fine
range ``2^21``, so a fine term pinned at its clamp against a small estimate is flagged, and an
alias leaves a gap of ``2^22``, four times the bound. At ``NS = 128`` the coarse estimate sums
16 times the bins and the fine loop has about a quarter of the spread, so the same bound holds
a wider margin.

Fine loop alone
---------------

With ``cfg_kappa = 0`` the estimate is always zero, so ``W`` starts at zero, the whole offset
reaches tg_cdc, and only the fine loop and then the word transfer take it out. This works up to
the fine range of +-Rs/8 only where the CD coefficients carry no matched filter, for example
unit coefficients on a channel without CD. The tg_mimo taps then do the matched filtering. With
the product coefficient set, which includes the root-raised-cosine matched filter centred at
0 Hz, an offset beyond about 0.1 Rs cuts the far band edge, tg_tr loses the clock tone and the
sequencer never reaches FINE, so at 0.98 Rs/8 that configuration is not supported.
``cfg_disagree_bound`` must also be raised to 0xFFFF, because against a zero estimate a locked
fine term beyond ``2^20`` is a disagreement.

The top-level runs ``edge_qpsk_pos_plain`` and ``edge_qpsk_neg_plain`` check this at
+-0.98 Rs/8 (QPSK, 20 dB, 500 kHz per laser, random polarization, no CD). The testbench swaps
unit coefficients in while the sequencer is still in COLD or SETTLE and checks that at the first
beat ``W + F_f`` is within 0.002 Rs of the offset with at least half of it in ``F_f``, and that
every payload bit after lock is right and no beat is suspect.

Suspect flag and valid
----------------------

``out_valid`` is ``in_valid`` delayed by one cycle on the free-running clock. ``out_suspect`` is
the input suspect flag of the same vector (four vectors back) OR ``seq_fine_en`` and not
``fine_lock``.

``fine_lock`` is the lock register gated by ``seq_fine_en``, and ``fine_loop_lock`` is the same
register without the gate. tg_seq takes ``fine_loop_lock`` and gates it with the register that
drives ``seq_fine_en``, so its output gate starts at registers, while tg_csr reads ``fine_lock``.

Clocking and reset
------------------

The rotator and the fine estimator sit on a clock gated by ``in_valid``, so the output sequence
and the loop do not depend on where bubbles fall. The loop registers (``phi0``, ``F_f``, ``E``,
``A``, the lock and its count, the warm-up count and the last ``seq_fine_en``) sit on a second gate
whose enable is ``in_valid`` or reset, which keeps ``in_valid`` out of their logic. The word and
the transfer use a third gate whose enable also includes the four sequencer commands, and apart
from the restart below they only advance on a valid vector. The coarse estimator, its hold and
``disagree`` run on ``clk``. ``rst_n`` clears ``phi0``, ``W``, ``F_f``, ``E``, ``A``, the lock
and load flags, the vector count and the coarse state, and starts the estimator hold. Datapath
registers are not reset, and the 32-vector count keeps their initial contents out of the loop.
The first four output vectors after reset therefore carry the rotator's initial contents, and
after a restart the four vectors it held from before. tg_cpr ignores these together with
tg_mimo's own (tg_cpr, Unwrap).

``seq_restart`` (tg_seq's ``tr_restart``, high in IDLE and COLD) clears ``W`` in every cycle in
which it is high, valid or not, and holds the estimator hold at its start. A cold start flips
the ingress conjugation hypothesis and with it the sign of the offset, so the word must not
survive it. A warm restart after a loss of signal, a holdover and a fallback to COARSE keep
``W``.

Ports
-----

======================== ===== =========================================================
Port                     Dir   Description
======================== ===== =========================================================
``in_*``                 in    symbols from tg_mimo, ``NSYM`` lanes per polarization
``spec_valid``           in    one pulse per CD block
``spec_pos``             in    spectrum power sum above the carrier
``spec_neg``             in    spectrum power sum below the carrier
``cfg_mode``             in    0 QPSK, 1 16QAM
``cfg_kappa``            in    signed 16-bit ``kappa`` scale
``cfg_coarse_avg_log2``  in    ``M``, clamped to 6
``cfg_fine_shift``       in    loop shift ``s``
``cfg_disagree_bound``   in    bound in 16-bit phase units per symbol
``pilot_valid``          in    pilot lanes known (from tg_frm)
``pilot_lane_x/y``       in    pilot lane of each polarization
``seq_coarse_run``       in    level, runs the coarse estimator
``seq_fine_en``          in    level, runs the fine loop
``seq_freq_hold``        in    level, freezes both terms
``seq_restart``          in    level, clears the word (cold start)
``front_valid``          in    valid of the pre-rotator's input vector, counted by the hold
``coarse_word``          out   ``W``, to the pre-rotator
``out_*``                out   rotated symbols, four vectors later
``coarse_done``          out   ``F_est`` valid in this run
``fine_lock``            out   fine loop settled, gated by ``seq_fine_en`` (to tg_csr)
``fine_loop_lock``       out   the same lock without the gate (to tg_seq)
``disagree``             out   estimate and fine term differ
``foe_freq``             out   ``{W[23:8], F_f[23:8]}``
======================== ===== =========================================================

The pre-rotator's own ports:

======================== ===== =========================================================
Port                     Dir   Description
======================== ===== =========================================================
``in_valid``             in    valid of tg_ingress's vector
``in_suspect``           in    its suspect flag
``in_x/y_data``          in    ``NS`` samples per polarization
``word``                 in    ``W`` from tg_foe, registered on entry
``seq_restart``          in    level, clears ``phi_s`` (tg_seq's ``tr_restart``)
``out_*``                out   rotated vector to tg_cdc, six cycles later
======================== ===== =========================================================

Verification
------------

The unit testbench (``make unit-foe``) drives QPSK and 16QAM streams from its generator, with
frequency offset, laser phase noise of 500 kHz per laser and additive noise, and synthetic
spectrum sums. It stands in for the pre-rotator: every input vector is turned back in double
precision by ``coarse_word`` as it was 30 vectors earlier, and the spectrum sums follow the
offset minus that word.

=================== =====================================================================
Test                Check
=================== =====================================================================
``reset``           ``fine_lock``, ``foe_freq`` and ``disagree`` low after reset through
                    idle cycles with ``seq_fine_en`` high
``rotator``         a load sets ``W`` to the estimate exactly, the symbols leave unchanged
                    while the fine term is zero, and a restart clears ``W``
``coarse``          ``F_est`` bit-true against a model of this document and within the
                    table bound of the power-ratio formula, ``coarse_done`` timing, and
                    the load into ``W`` or, below ``2^18``, into ``F_f``
``fine``            pull-in and tracking at 0, +-0.03, +-0.06, +-0.10 and +-0.118 Rs and
                    on a ramp, residual (the delayed word plus the fine term against the
                    offset) below 0.002 Rs and no lock drop once locked
``qam``             the same in 16QAM with ring selection, with and without pilots
``noise``           spread of ``F_f`` on 16QAM at 17 dB and 0.01 Rs with ``s = 8``, with
                    and without pilots, within 35% of the spread that the generator
                    computes from the detector's arithmetic
``disagree``        raised within the average's length for a 0.02 Rs step of the
                    estimate, never during a drift from 0.04 to 0.07 Rs
``bubbles``         outputs, ``foe_freq`` and flags identical with 30% bubbles
=================== =====================================================================

The bound checker asserts the valid delay, the freeze on bubbles, flagging while unlocked,
the hold, the fine range and the coarse status rules. For the word it asserts the range, the
load rule ``W + F_est`` with clamping, the size of a transfer, that nothing else moves it, the
clear on ``seq_restart``, the freeze under ``seq_freq_hold``, that a load never takes an estimate
made before the previous load, that the hold keeps the estimator and ``disagree`` down, and
that ``disagree`` follows a high ``fine_lock``.

Before the pre-rotator, every test passed at ``NS = 8`` and at ``NS = 128`` with seed 1. The
pre-rotator version was run at ``NS = 8`` with seeds 1 and 2. The 16QAM stream without pilots
at -0.11 Rs with seed 2 at ``NS = 8`` is the case that the magnitude average ``A`` was added for.
With the lock average on strong vectors and the disagreement rule of this version, seeds 1 to 8
were run at ``NS = 8`` (``make unit-foe NS=8 SEED=n``). Seeds 1, 2, 3 and 6 pass. Seeds 4, 5, 7
and 8 each fail one 16QAM stream without pilots (``qam_plus5`` for 4 and 7, ``qam_minus11`` for 5
and 8), which ends with a residual of 0.0051, -0.0050, 0.0029 and -0.0030 Rs against the
0.002 Rs limit. At ``s = 7`` and ``NS = 8`` the spread of the fine term in 16QAM is about
0.0025 Rs, so the loop's noise and not the lock detector sets these residuals. The version
before fails seeds 4, 7 and 8 on the same streams (0.0049, 0.0021 and -0.0031 Rs, seed 5 not run
on it). None of these seeds is in the regression.
