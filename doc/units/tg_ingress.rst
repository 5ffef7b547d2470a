tg_ingress: ADC front end
=========================

tg_ingress turns the four 8-bit ADC lanes into two polarizations of 12-bit complex samples at the
nominal level. Each lane is deskewed and has its DC offset removed. Per polarization, a
Gram-Schmidt orthonormalization (GSOP) corrects the hybrid's I/Q angle error and the I/Q power
imbalance and scales both components to an RMS of 512 LSB (``TG_RMS_LEVEL``). The polarizations
can then be conjugated and swapped. Beside the datapath the unit counts clipped samples and
detects loss of signal.

GSOP is the Gram-Schmidt procedure of *Processamento de sinais para redes ópticas coerentes
digitais de alta velocidade* (Signal processing for high-speed coherent optical networks),
section 2.2.1. The unit has no feedback loop into the datapath that depends on bubble timing, so
it runs on the free-running clock and carries bubbles along. Every statistic is updated only on
valid vectors, which makes every result a function of the sequence of valid vectors alone.

Notation: ``x >>> s`` is an arithmetic right shift (floor), ``sat(x, lo, hi)`` clamps, and every
value is an integer. A "vector" below is a valid vector, counted from zero after reset.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - clk, rst_n
     - in
     - 1
     - core clock, synchronous active-low reset
   * - s_adc_valid
     - in
     - 1
     - ADC vector valid, ignored while ``rst_n`` is low
   * - s_adc_xi_data .. s_adc_yq_data
     - in
     - NS x 8
     - signed samples, sample 0 (oldest) in the low byte
   * - cfg_deskew
     - in
     - 16
     - delay per lane in samples: XI [3:0], XQ [7:4], YI [11:8], YQ [15:12]
   * - cfg_dc_shift
     - in
     - 4
     - leak of the DC integrators as a right shift
   * - cfg_gsop_en
     - in
     - 1
     - 1 applies the GSOP matrix, 0 the fixed scaling
   * - cfg_gsop_period
     - in
     - 4
     - statistics window of 2^(cfg_gsop_period + 8) vectors
   * - cfg_conj, cfg_swap
     - in
     - 1
     - provisioned conjugation and polarization swap
   * - seq_conj, seq_swap
     - in
     - 1
     - sequencer hypotheses, XORed with the provisioned bits
   * - cfg_los_threshold
     - in
     - 16
     - loss-of-signal power threshold
   * - cfg_los_window
     - in
     - 5
     - loss of signal needs cfg_los_window + 1 vectors
   * - out_valid, out_suspect
     - out
     - 1
     - output vector valid and its suspect flag
   * - out_x_data, out_y_data
     - out
     - NS x 24
     - complex samples, I in [11:0] and Q in [23:12] of each lane
   * - los
     - out
     - 1
     - loss of signal
   * - gsop_settled
     - out
     - 1
     - first GSOP refresh applied
   * - clip_samples
     - out
     - clog2(4 NS + 1)
     - clipped samples of the vector on the output, 0 in a bubble

Latency and timing
------------------

A vector presented on ``s_adc_*`` with ``s_adc_valid`` in cycle t leaves on ``out_*`` with
``out_valid`` in cycle t + 8. A bubble leaves as a bubble eight cycles later, so ``out_valid`` is
``s_adc_valid`` delayed by exactly eight cycles (and forced low during and for eight cycles after
reset). ``clip_samples`` and ``out_suspect`` belong to the vector on the output in the same cycle.
``clip_samples`` is 0 in a bubble, so a sum over every cycle counts each sample once, and
``out_suspect`` holds its value through bubbles. The pipeline stages are: input register,
deskew, lane sums, DC subtraction, matrix product (two stages), matrix sum and rounding,
conjugation and swap.

Deskew
------

Each lane keeps its last 15 input samples from earlier valid vectors. For a delay ``d`` (0 to
15) output sample ``n`` of the lane is input sample ``n - d``, where negative indices reach back
into those samples (into the two previous vectors at NS = 8). After reset they are undefined, and
the first vectors out are marked suspect anyway because GSOP has not settled.

Each output sample is a 16:1 multiplexer over the 16 input samples it can take, selected by
``15 - d``, so the deskew grows as ``16 NS`` multiplexer inputs per lane and never reads outside
the current vector and the kept samples.

DC removal
----------

Each lane has a DC estimate ``dc`` in ADC LSBs with 24 fraction bits (32-bit signed, reset to
0). With ``S`` the sum of the NS deskewed samples of the lane in vector k and ``L = log2(NS)``:

.. code-block:: text

   m     = S << (24 - L)                      mean of the vector, 24 fraction bits
   dc   += (m - dc) >>> cfg_dc_shift          after vector k is used
   dcq   = (dc + 2^21) >>> 22                 quarter LSBs
   z[n]  = 4*x[n] - dcq                       12-bit signed, never saturates

The 24 fraction bits keep the floor of the shifted step from biasing the estimate. With 8 fraction
bits and a shift of 11, for example, the estimate would only rise when the vector mean is 8 LSBs
above it and would settle several LSBs low.

Vector k is corrected with the estimate after vectors 0 to k-1. ``z`` is in quarter ADC LSBs and
lies in [-1020, 1020]. A shift of 0 subtracts the previous vector's mean, and each step of the
shift doubles the time constant (about 2^cfg_dc_shift vectors). ``cfg_dc_shift`` is registered
on entry, so a new value is used from the second cycle after it reaches the port.

The estimate cannot tell an ADC offset from a line of the signal itself at 0 Hz. Without a
carrier offset, known symbols whose mean is not zero put such a line into the signal, and the DC
removal takes it out together with the offsets, so every symbol of that polarization is then off
by the mean. The framing must therefore keep the mean of its known symbols near zero. For
example, at NS = 8 the known symbols of X have a mean of 0.18 + 0.10j of the QPSK amplitude over
a superframe, and the line carries 2.2% of the signal power, while those of Y carry 0.03%
(``make unit-ingress NS=8 ARGS=+test=framed_dc`` measures -16.6 dB and -32.3 dB of error). A
laser linewidth spreads the line, and the estimate then removes only the part within its own
bandwidth (about 80 kHz at a shift of 10).

GSOP statistics
---------------

The statistics use the decimated subset of lanes ``n = 8j + s_k`` (j = 0 .. NS/8 - 1) of each
polarization in vector k, which is one sample per vector at NS = 8 and 16 at NS = 128, with

.. code-block:: text

   s_k = (k + floor(k / 64)) mod 8

Every window holds a whole number of 512-vector periods, so each lane position comes exactly
``Wv/8`` times in it. At two samples per symbol the power at the symbol instants differs from the
power at the midpoints by a few percent, and the average over both phases is the true mean.

The order of the positions matters as well. The symbols on a lane differ in power and sign when
the framing gives them a pattern, and a superframe lasts 64 vectors at every NS. A subset that
repeats with the superframe reads the same known symbols in every superframe, and at 0 Hz their
products do not average out. At NS = 8 the even/odd subset ``8j + (k mod 2)`` let the 16QAM pilots
(on the inner ring, every fourth symbol) slide onto and off its two lanes with a clock offset, so
its gains stepped between windows and three cold starts missed frame lock (``make top-test NS=8
SEED=1 TEST=qam16_drawn_m3300``, and the p0800 and p3600 cases). The subset ``8j + (k mod 8)``
visited every lane but repeated every eight vectors, so without a clock offset the same eight
pilots of a superframe fed the sums in every superframe. The extra step once per superframe
moves the lane that each position of the superframe reads, so over eight superframes every
position reads every lane.

The known symbols also bias the statistics by themselves. At NS = 8 and 0 ppm the pilots of X
take the same sample position in every vector, and in ``make top-test NS=8 SEED=1
TEST=mode_change`` that lane of X's ADC samples has a correlation ``SIQ / sqrt(SII SQQ)`` of 0.11
over the run against 0.01 on the lanes of data alone, because the pilots of seed X are not
balanced over the quadrants. The correlation of X per window of 4,096 vectors was

=================== ================== ==================
Subset              QPSK windows       16QAM windows
=================== ================== ==================
``8j + (k mod 2)``  +0.01 to +0.05     -0.01 to +0.01
``8j + (k mod 8)``  +0.09 to +0.17     +0.03 to +0.04
``s_k`` above       +0.04 to +0.12     -0.03 to +0.02
=================== ================== ==================

The even/odd subset missed the pilots' lane in this run, which is chance. A matrix computed from
a QPSK window is applied two windows later, so after the change to 16QAM the image left in X at
tg_cpr's output was 5.8% with ``8j + (k mod 8)``, and two 16QAM symbols at 24 dB gave zero LLRs.
With ``s_k`` it is 2.0% to 3.9%, and 0.5% to 0.9% from cycle 37,000 on, once the matrices come
from whole 16QAM windows (fits over 1,024 cycles). The rest is the framing's own I/Q correlation
at 0 Hz, which no choice of lanes removes.

With ``I = z`` of the XI (or YI) lane and ``Q = z`` of the XQ (or YQ) lane at the same position,
each vector adds the products to three window sums per polarization:

.. code-block:: text

   SII += sum I*I        48-bit unsigned
   SQQ += sum Q*Q        48-bit unsigned
   SIQ += sum I*Q        48-bit signed

The sums cover a window of ``Wv = 2^(cfg_gsop_period + 8)`` vectors and hold ``M = 2^e`` samples,
``e = cfg_gsop_period + 8 + log2(NS/8)``. They cannot overflow (at most 2^47 at NS = 128 and
cfg_gsop_period = 15). At the end of each window they are handed to the coefficient unit and
cleared. A window is aligned to the vector count: window j holds vectors j Wv to (j+1) Wv - 1.

Coefficient unit
----------------

One sequential unit serves both polarizations, X first. It computes the matrix of one
polarization from its three sums with one shared 20 x 20 multiplier and finishes both
polarizations in about 150 cycles, well inside the shortest window of 256 vectors. It never
divides. Reciprocal square roots come from a 48-entry table and two Newton steps, and the
correlation ratio is a product with the squared reciprocal square root.

Normalization of a positive value ``V`` (below 2^50) to an even exponent:

.. code-block:: text

   zz   = number of leading zeros of V in a 50-bit field, rounded down to even
   mant = (V << zz) >> 34                     16 bits, 2^14 <= mant < 2^16

Reciprocal square root of ``mant`` (``y`` approximates 2^24 / sqrt(mant), Q2.16 of
1/sqrt(mant/2^16)):

.. code-block:: text

   y = TABLE[mant >> 10]                      index 16 .. 63
   repeat twice:
     s = (y*y) >> 16
     p = (mant*s) >> 16
     r = 3*2^16 - p
     y = (y*r) >> 17

   TABLE[i] = round(2^16 / sqrt((i + 0.5) / 64))   for i = 16 .. 63

Scaling of ``y`` to a matrix entry with ``sh = e2/2 + zz/2 - 22``:

.. code-block:: text

   scale(y, zz) = sh >= 0 ? min(y << sh, 32767)
                          : min((y + 2^(-sh-1)) >> -sh, 32767)

For one polarization, with ``o = e & 1`` and ``e2 = e + o`` (so that ``e2`` is even):

.. code-block:: text

   VI   = SII << o
   (zzI, mantI), yI  from VI
   m11  = scale(yI, zzI)                               1/sqrt(P_I), Q5.10
   inv  = (yI*yI) >> 16                                2^32 / mantI
   a    = 34 - zzI
   siqa = sat((SIQ << o) >>> a, -2^17, 2^17 - 1)       (left shift by -a if a < 0)
   c    = sat(-((siqa*inv) >>> 16), -2^17, 2^17 - 1)   -SIQ/SII, Q1.16
   t    = (c*siqa) >>> 16
   VQ   = max((SQQ << o) + (t << a), 1)                (t >>> -a if a < 0)
   (zzQ, mantQ), yQ  from VQ
   m22  = scale(yQ, zzQ)                               1/sqrt(P_Q'), Q5.10
   m21  = sat((m22*c) >>> 16, -32768, 32767)           -rho/P_I times 1/sqrt(P_Q')

Here ``P_I = SII/M``, ``rho = SIQ/M`` and ``P_Q' = P_Q - rho^2/P_I``, so ``VQ`` is the window sum
of the squared Gram-Schmidt residual. The matrix entries carry the target level: ``m11`` is
``512 * 1024 / sqrt(P_I)`` and so on, in Q5.10 with 1.0 = 1024, which saturates at a gain of
32 (an input RMS below 4 ADC LSBs).

A result is good when both polarizations have ``SII >> e >= 16`` and ``SQQ >> e >= 16`` (a mean
power of at least one ADC LSB squared). A good result computed from window j is applied from the
first vector of window j + 2 on, and the matrices of both polarizations change together. A result
that is not good leaves the matrices as they are. Until the first good result is applied the
matrices are the fixed scaling below. ``gsop_settled`` is set when the first good result is
applied and stays set until reset, so it rises with the first vector of window 2 at the earliest
(512 vectors after reset at ``cfg_gsop_period = 0``). It rises in the cycle in which the first
vector multiplied by that result enters the matrix product, four cycles before the vector leaves
on ``out_*``. Bubbles between the last vector of window j + 1 and the first of window j + 2
therefore delay it. For example, when the idle cycle falls between the last vector of window 1
and the first of window 2, and the latter is presented in cycle t, ``gsop_settled`` rises in
cycle t + 4.

The matrices hold through a loss of signal. A result from window j is discarded, as if it were
not good, when ``los`` is set after the decision of any vector of window j or of the first half
of window j + 1 (vectors (j+1) Wv to (j+1) Wv + Wv/2 - 1). The second half of the rule catches
the dead vectors that arrive before ``los`` is declared, because the window of the declaration
holds at most 32 vectors and the shortest GSOP window has 256. Without the rule the receiver's
own noise during the loss gives results that pass the power test and set gains of up to 32, and
the warm restart would start from them. For example, with ``cfg_gsop_period = 0``, a loss
declared at vector 1,009 and released at vector 1,610 discards the results of windows 3 to 6,
so the matrix from window 2, applied at vector 1,024, stays in use until the result of window 7
is applied at vector 2,304.

Matrix
------

Per polarization, for every one of the NS samples:

.. code-block:: text

   oi = sat((m11*I + 512) >>> 10, -2047, 2047)
   oq = sat((m21*I + m22*Q + 512) >>> 10, -2047, 2047)

With ``cfg_gsop_en = 0`` the fixed scaling ``m11 = m22 = 2048, m21 = 0`` is applied instead
(an ADC full scale of +-128 becomes +-1024), while the statistics and ``gsop_settled`` run on.
Each product is 12 x 16 bits and takes two pipeline stages. The output range is symmetric, so
conjugation never overflows.

Conjugation and swap
--------------------

``conj = cfg_conj ^ seq_conj`` negates ``oq`` of both polarizations. ``swap = cfg_swap ^
seq_swap`` exchanges X and Y after the conjugation. Both controls are sampled in the last stage,
so a change applies from the vector that is in that stage on.

Clip count
----------

``clip_samples`` is the number of input samples of the ADC vector (all four lanes, before
deskew) equal to -128 or +127. It is reported with the vector that left the output and is 0 in
a bubble.

The count is a tree that sums groups of eight per register stage (three stages for the 512 flags
at NS = 128, two at NS = 8) and is then delayed to the output, so no stage adds more than eight
values of at most 10 bits.

Loss of signal
--------------

The vector power is the mean square of the decimated subset over all four lanes, in quarter-LSB
squared:

.. code-block:: text

   P = (sum over both polarizations of the vector's SII, SQQ terms) >> (2 + log2(NS/8))

``los`` is declared after ``cfg_los_window + 1`` consecutive vectors with
``P < cfg_los_threshold``. It is cleared after ``cfg_los_window + 1`` consecutive vectors with
``P >= 2 * cfg_los_threshold``. Any vector that breaks a run restarts the count, and the count
also restarts when ``los`` changes. The decision for a vector is made when its power sum is
complete, so ``los`` changes one cycle before that vector leaves on the output.

At NS = 8 the subset is one sample per polarization per vector, and the power of a QPSK signal in
a single sample can drop well below its mean. We recommend a window of at least 8 vectors and a
threshold at or below a sixteenth of the nominal power there. At NS = 128 the subset holds 64
products per vector and a short window is safe.

The loss-of-signal window must end before the first dead vector reaches tg_tr and tg_mimo, so
that the sequencer's holds arrive first. ``los`` rises in the cycle before the vector that
completes the window leaves tg_ingress, which is when the first dead vector of the run is
``cfg_los_window`` vectors ahead of it, at the input of tg_cdc. The rule is

.. code-block:: text

   cfg_los_window + 1 + sequencer delay (cycles) <= tg_cdc latency (cycles)

and it holds as long as no bubble falls inside the window. tg_ingress adds nothing to the left
side, because ``los`` leads its own output by one cycle.

Suspect flag
------------

``out_suspect`` is set on a vector that was multiplied with the fixed start-up matrix while
``cfg_gsop_en = 1`` (GSOP not settled), and on every vector that leaves while ``los`` is
asserted (the vector that completes the window included).

Reset
-----

While ``rst_n`` is low the ADC is ignored, ``out_valid``, ``los``, ``gsop_settled`` and
``clip_samples`` are 0, and every estimate, window sum and count is cleared. The first ADC vector
accepted is the one presented in the first cycle with ``rst_n`` high, and it is vector 0.

Verification
------------

The unit testbench compares every output vector, its suspect flag and ``clip_samples`` bit for
bit with a per-vector model written from this document, checks that ``out_valid`` is the input
valid eight cycles later, and adds the checks below. It runs with the ADC idle cycle and random
bubbles (``make unit-ingress NS=8``, and the same suite passes at NS = 128), and the bound checker
asserts the valid latency, the quiet reset and the sticky GSOP state.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - deskew
     - per-lane delays of 0, 3, 9 and 15 samples on ramps, including delays past one vector
   * - dc_removal_shift6, dc_removal_shift11
     - residual DC below 0.25 LSB after settling, for a fast and a slow estimate
   * - gsop
     - 10 and -7 degree hybrid errors with I/Q gains of 0.8 and 1.15 and DC offsets: output level
       within 2% of 512, correlation below 0.02, and RMS distance to a double-precision GSOP below
       3% of the level
   * - gsop_quiet_q
     - Q lanes at zero for five windows: every result is not good, so the fixed scaling stays,
       the output matches the model and ``gsop_settled`` stays low
   * - clip_count
     - random clipped samples on all lanes
   * - loss_of_signal
     - declaration exactly at the tenth dead vector and release within the hysteresis rule
   * - gsop_los_hold
     - 600 vectors of 3 LSB receiver noise between two stretches of an unbalanced signal, with
       GSOP on and windows of 512 vectors: output equal to the model throughout, and the level
       within 25% of 512 after the loss, where the matrix from before it is still in use
   * - reset_mid_traffic
     - reset under traffic, quiet outputs during reset, and the vector presented in the first
       cycle after reset coming out eight cycles later and equal to the model's first vector
   * - framed_dc_0hz (alone, ``ARGS=+test=framed_dc``)
     - both polarizations framed as specified, at 0 Hz and without noise, with lane offsets of
       5, -3, -2 and 4 LSB and the shift of 10 that ``ING_CFG`` resets to: over the second half
       of 16,384 vectors the output differs from the signal without offsets by less than -30 dB
       of its power on each polarization
