tg_tr: timing recovery
======================

tg_tr resamples both polarizations from the ADC clock onto the transmitter's symbol clock. A
numerically controlled oscillator (NCO) lays out the positions of the symbols that fall in each
input vector, a cubic Lagrange interpolator in Farrow form computes a symbol sample and the
midpoint after it at each position, and a Gardner detector measures the timing error of those
samples. A PI loop filter closes the loop onto the NCO. The number of symbols per input vector is
NSYM - 1, NSYM or NSYM + 1, so an elastic re-packer collects the symbol/midpoint pairs and emits
a full vector of NSYM pairs whenever it holds enough of them.

The detector and the loop filter are those of *Processamento de sinais para redes ópticas
coerentes digitais de alta velocidade* (Signal processing for high-speed coherent optical
networks), section 4.2.

Everything up to the re-packer's write side is one pipeline that advances only on valid input
vectors (its registers sit behind the clock gate, enabled by ``in_valid``, reset or
``seq_restart``). Delays inside it are counted in vectors, and the sequence of pairs it writes is
a function of the sequence of valid input vectors alone. The re-packer's read side and output
run every cycle. A bit-true model is therefore a per-vector model of the loop followed by a
cycle model of the re-packer. ``seq_freewheel``, ``seq_ted_select`` and the tg_mimo inputs only
act on the processing of a vector, so they need no clock edge of their own and are not part of
the gate enable.

Notation: ``x >>> s`` is an arithmetic right shift (floor), ``sat(x, lo, hi)`` clamps, and all
values are integers. Vectors are the valid input vectors, numbered from 0 after reset or
``seq_restart``. ``NSYM = NS/2`` and ``L = log2(NSYM)``.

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
   * - in_valid, in_suspect
     - in
     - 1
     - input vector valid and suspect flag
   * - in_x_data, in_y_data
     - in
     - NS x 24
     - complex samples at two samples per symbol
   * - cfg_kp_shift, cfg_ki_shift
     - in
     - 5
     - proportional and integral gains as right shifts
   * - cfg_centroid_weight
     - in
     - 8
     - weight of tg_mimo's tap centroid, 0 = off
   * - cfg_lock_on, cfg_lock_off
     - in
     - 16
     - lock thresholds of the tone coherence, 1.0 = 65536
   * - mimo_centroid
     - in
     - 8
     - tap centroid offset, signed Q4.4 in T/2 taps
   * - mimo_lock
     - in
     - 1
     - tg_mimo converged, enables the centroid term
   * - seq_restart
     - in
     - 1
     - level, reinitializes the NCO, loop filter, lock detector and re-packer
   * - seq_freewheel
     - in
     - 1
     - level, holds the loop (holdover)
   * - seq_ted_select
     - in
     - 2
     - detector input: 0 X and Y, 1 X only, 2 X+Y, 3 X+jY
   * - out_valid, out_suspect
     - out
     - 1
     - output vector valid and suspect flag
   * - out_x_data, out_y_data
     - out
     - NS x 24
     - lanes 2m and 2m+1 are symbol m and the midpoint after it
   * - tr_lock
     - out
     - 1
     - timing lock
   * - repack_overflow, repack_underflow
     - out
     - 1
     - one-cycle error pulses
   * - repack_fill
     - out
     - 9
     - pairs held by the re-packer
   * - tr_freq
     - out
     - 32
     - NCO frequency word ``f``, sign-extended

NCO
---

Positions are in input samples with 24 fraction bits. The symbol step is ``s = 2^25 + f``, where
``f`` is the loop integrator (16-bit signed, ``sat(f, -2^14, 2^14 - 1)``, which is +-488 ppm).
The limit keeps the symbol rate below what the ADC's idle cycle can drain from the re-packer (one
vector in 1,024, about 977 ppm).
``pos`` is the position of the next symbol inside the window of the current vector. The window
is NS samples long and starts 4 samples before the start of the current vector, at index
``NS - 4`` of the 2 NS-sample buffer formed by the previous vector (indices 0 to NS - 1) and the
current one (NS to 2 NS - 1). The window ends 4 samples before the newest sample because a cubic
point at ``b + mu`` needs samples ``b - 1`` to ``b + 2`` and the midpoint one sample later needs
``b + 3``.

For vector v, with the loop filter's ``prop_v`` and ``f_v``:

.. code-block:: text

   s_v       = 2^25 + f_v
   p_i       = pos_v + i*s_v                         i = 0 .. NSYM
   count_v   = number of i with p_i < NS*2^24        NSYM - 1, NSYM or NSYM + 1
   pos_{v+1} = pos_v + count_v*s_v - NS*2^24 - prop_v
   pos_0     = 0,  f_0 = 0

``tr_freq`` is ``f``. A transmitter clock 200 ppm fast needs ``f`` near -6,700 (about -0.03 ppm
per LSB), and the tests settle around -6,200 to -6,700 with loop noise.

``pos`` stays within [-1/16, 2 + 1/8) samples, so slot i = 0 can start one sample before the
window, and the hardware only evaluates ``count`` from the three candidates NSYM - 1, NSYM and
NSYM + 1. ``pos`` is 28-bit signed and ``p_i`` is ``log2(NS) + 27`` bits signed.

Slot ``i < count_v`` is a symbol. Its base index and fractional position are

.. code-block:: text

   b_i  = NS - 4 + (p_i >>> 24)                     NS - 5 .. 2 NS - 5
   mu_i = (p_i >> 14) & 1023                        10 bits, truncated

For example, at NS = 8 with ``pos = 0.3`` and ``f = 0`` the slots sit at 0.3, 2.3, 4.3 and 6.3
samples into the window, so slot 0 interpolates between buffer indices 4 and 5 (the last samples
of the previous vector) and slot 3 between 10 and 11, using samples up to index 13 for its
midpoint.

Interpolator
------------

The cubic Lagrange interpolator is written in Farrow form: its four taps are polynomials in
``mu`` with fixed coefficients, evaluated once per slot and shared by both polarizations, both
components and both points of the slot. With ``m = mu_i`` (0 to 1023):

.. code-block:: text

   a  = m << 10                                     mu, Q0.20
   b  = m*m                                         mu^2, Q0.20
   c  = (b >> 10)*m                                 mu^3, Q0.20 (truncated)

   N_{-1} = -c + 3b - 2a                            6 h_{-1}, Q0.20, 24-bit signed
   N_0    = 3c - 6b - 3a + 6*2^20                   6 h_0
   N_1    = -3c + 3b + 6a                           6 h_1
   N_2    = c - a                                   6 h_2

   h_k    = (N_k*43691 + 2^23) >>> 24               h_k, Q1.14, 16-bit signed

43691 is ``round(2^18 / 6)``. The Farrow coefficient matrix is thus the exact Lagrange matrix
times 6, and the single division by 6 is a constant product. For each polarization and each
component (I and Q separately), with ``x(j)`` the 12-bit buffer sample at index j:

.. code-block:: text

   symbol   y_i  = sat((sum over k = -1..2 of x(b_i + k)*h_k + 2^13) >>> 14, -2048, 2047)
   midpoint ym_i = sat((sum over k = -1..2 of x(b_i + 1 + k)*h_k + 2^13) >>> 14, -2048, 2047)

Each ``x * h`` product is 12 x 16 bits. It is formed as two 12 x 8 halves, on the signed high
byte and the unsigned low byte of ``h_k``, and the next stage adds the eight halves of a point
together with the rounding constant. The division by 6 uses ``43691 = 85 * 514 + 1``. The taps times 85
(``N*85``) are formed like the taps themselves, from ``85 a``, ``85 b`` and
``85 c = (b >> 10)*(85 m)``, which the stages of ``b`` and ``c`` compute beside them. The next
stage forms
``(N*85 << 9) + (N*85 << 1)``, and the one after it adds ``N`` and the rounding constant. A
product by 85 in a stage of its own missed the clock at NS = 128. The sum of a point is
30 bits and cannot overflow. At ``mu = 0`` the taps
are exactly (0, 16384, 0, 0), so the interpolator returns the input sample. Against a
double-precision cubic Lagrange interpolator at the same ``mu`` the error is within 1 LSB, and the
truncation of ``mu`` adds at most 2^-10 sample of position error.

Tap selection
~~~~~~~~~~~~~

A slot does not need the whole buffer. Slot i sits ``pos + i*f`` past sample 2i of the window, so
its base index is ``b_i = NS - 4 + 2i + d_i`` with ``d_i = (pos + i*f) >>> 24``. With ``pos`` in
[-1/16, 2 + 1/8) and ``|f|`` at most 2^14, the offset ``pos + i*f`` lies in
[-1/16 - NSYM/1024, 2 + 1/8 + NSYM/1024) samples, which is [-1/8, 2 + 3/16) at NS = 128 and stays
inside [-1, 3) for any NS up to 1,024. ``d_i`` is therefore -1, 0, 1 or 2.

Every slot gets a window of eight buffer samples that starts at index ``NS - 6 + 2i`` and takes
its five taps (``b_i - 1`` to ``b_i + 3``) from position ``d_i + 1`` of it, which is a 4:1
selection per tap. For example, at NS = 8 slot 3 with ``d_3 = 1`` has the window 8 to 15 and
takes samples 11 to 15. The window of slot NSYM runs two samples past the buffer, and those two
read as zero. They can only be selected when ``d_NSYM`` is at least 1, and the slot is then not
a symbol. Samples 0 to NS - 7 of the buffer are never read, so only the last six samples of the
previous vector are kept.

In hardware the slot adds ``pos + i*f + 2^24`` modulo 2^26 and keeps bits 25:24 as the window
position ``d_i + 1`` and bits 23:14 as ``mu``. Every slot is the same interpolator module with
the same parameters. The bound checker asserts that ``pos`` stays in [-1/16, 2 + 1/8)
(a_pos_range) and that the offsets of slot 0 and slot NSYM stay in [-1, 3) samples
(a_slot_offset). The offset is linear in i, so these two bound every slot.

Gardner detector
----------------

``seq_ted_select`` picks two channels ``A`` and ``B`` from the interpolated samples of each
slot, for the symbol and the midpoint alike:

.. list-table::
   :header-rows: 1

   * - seq_ted_select
     - A
     - B
   * - 0
     - X
     - Y
   * - 1
     - X
     - 0
   * - 2
     - X + Y
     - 0
   * - 3
     - X + jY = (XI - YQ) + j (XQ + YI)
     - 0

Channel components are 13-bit signed. For every symbol slot ``i < count_v`` and each channel:

.. code-block:: text

   e_i = Re{ Am_{i-1} * conj(A_i - A_{i-1}) }
       = AmI_{i-1}*(AI_i - AI_{i-1}) + AmQ_{i-1}*(AQ_i - AQ_{i-1})

where slot ``i - 1`` of slot 0 is the last symbol slot (``count - 1``) of the previous vector.
Slot 0 of vector 0 adds nothing. Each product is 13 x 14 bits in two stages. The vector's
detector output is

.. code-block:: text

   E_v   = sum over i < count_v of e_i(A) + e_i(B)         36-bit signed, cannot overflow
   ted_v = sat(E_v >>> (L + 6), -(2^23 - 1), 2^23 - 1)

With this sign ``ted`` is positive when we sample late. For raised-cosine QPSK with a roll-off of
0.1 at the nominal level the S-curve of ``ted`` in mode 0 peaks near 780 at a quarter symbol off
and has a slope of about 2,300 per sample at the origin. The projections in modes 2 and 3
exist because at half-symbol DGD at 45 degrees the S-curves of the two polarizations cancel in
the sum while one projection keeps at least 58% of it. The sequencer steps through modes 1 to 3
after a timing timeout. ``seq_ted_select`` fans out to every slot, so it is registered with the
vectors. The detector terms of vector v are formed when vector v + 12 arrives, with the value the
select had when vector v + 11 arrived. This holds for slot 0 as well, because the last pair of the
previous vector is kept as samples and projected together with the slots of vector v.

Carrier offset
~~~~~~~~~~~~~~

The detector, the lock metric and the frequency detector all work on the clock tone, which comes
from the two roll-off edges of the signal spectrum, at ``+-Rs/2`` around the carrier. They need
both edges to reach tg_tr. A carrier offset ``df`` moves the edges to ``df +- Rs/2``, so any
filter ahead of us must pass ``|f|`` up to ``(1 + 0.1) Rs/2 + |df|``. The detector product itself
is a function of the phase difference across half a symbol, and at an offset of 5 GHz it keeps
``cos(pi df/Rs)``, about 90%, of its slope.

A root-raised-cosine matched filter centered at 0 Hz in the CD coefficient set does not meet
this. It removes the upper edge at a positive offset and the lower edge at a negative one, and
with one edge gone the signal carries no tone at the symbol rate at all. For example, the slope
of the S-curve drops to about half at 1.4 GHz, to a few percent at 2.5 GHz, and to nothing from
about ``0.1 Rs`` (3.4 GHz). On the top-level test at +2.5 GHz the lock metric's ``qm`` then sits
near 20 to 80 instead of about 580, and the lock drops again within a few hundred vectors. The
same stimulus with the matched filter's passband widened by 5 GHz on each side locks within
about 500 cycles with ``qm`` near 580 and ``dm``, and after the sequencer's cold restart it keeps
the lock for the rest of the run except for one loss of about 250 cycles. The fix therefore
belongs ahead of tg_tr, for example a matched filter centered on the coarse frequency estimate.

Centroid term and loop error
----------------------------

.. code-block:: text

   cent_v = mimo_lock ? (mimo_centroid * cfg_centroid_weight) << 2 : 0
   err_v  = sat(ted_v + cent_v, -(2^23 - 1), 2^23 - 1)

A positive centroid means the equalizer's energy sits in the taps above the center, which is what
it does when we sample late, so it adds with the sign of a late Gardner error. A weight of
37 gives one sample of centroid offset the same weight as one sample of timing error in the
Gardner S-curve at the nominal level in mode 0. ``mimo_centroid``, ``mimo_lock`` and
``cfg_centroid_weight`` are registered on the core clock as they arrive from other units, and
those registers are sampled when vector v + 17 arrives. The term of ``err_v`` therefore uses the
values the three inputs had in the clock cycle before the one in which vector v + 17 arrives,
which need not be a vector cycle (after a reset the registers read 0, and ``seq_restart`` does not
clear them). The term enters ``err_v``, which is formed when vector v + 18 arrives.
``cfg_kp_shift`` and ``cfg_ki_shift`` apply to ``err_v`` when vector v + 19 arrives.

Loop filter
-----------

The loop error of vector v reaches the NCO with a loop delay of ``D = 20`` vectors. The filter
input of vector v is ``u_v = err_{v-20}``, and ``u_v = 0`` for v < 20. With ``fw_v`` the holdover
state (below) as it is when vector v arrives:

.. code-block:: text

   prop_v  = mute_v ? 0 : sat((u_v << 13) >>> cfg_kp_shift, -2^20, 2^20)
   d_v     = fd_{v-22} >>> 12
   out_v   = (d_v < 0 && f_v >= 8192) || (d_v >= 0 && f_v <= -8192)
   t_v     = (tr_lock || out_v) ? 0 : d_v
   f_{v+1} = fw_v ? f_v : sat(f_v - (u_v >>> cfg_ki_shift) - t_v, -2^14, 2^14 - 1)

Here ``mute_v`` is the mute of the proportional path (see Holdover), ``tr_lock`` is the lock
state when vector v arrives, and ``fd`` is the acquisition frequency
detector below (``fd_w = 0`` for w < 0). The detector may move ``f`` outward only while
``|f|`` is below 8,192 (250 ppm), which is explained with the detector.

``prop`` is a phase step of at most 1/16 sample per vector, applied to ``pos`` as shown in the
NCO equations. The error of vector v therefore moves the position of vector v + 21 first. The
pipeline behind the delay is: NCO (1 vector), slot products and positions (2), tap selection and
Farrow taps (5), tap products and sums (3), detector channels, products and slot terms (4), sums
over the slots (2), loop error (1), gain shifts (1) and the filter itself (1). The gain shifts
are registered, and so are the step candidates with and without ``prop`` together with
``mute_v``, so that the NCO recursion itself is one 28-bit addition behind a select per vector and
``seq_freewheel`` only reaches a register.

At the nominal level in mode 0 the proportional path corrects a fraction ``g = 1.14 / 2^cfg_kp_shift``
of a timing error per vector. ``cfg_kp_shift = 6`` (g near 1/56, ``g * D`` near 0.36) with
``cfg_ki_shift = 3`` at NS = 8 gives a damping near 1, and ``cfg_ki_shift = 5`` at NS = 128 a
damping near 0.55, which the tests use. A larger
``cfg_kp_shift`` lowers the jitter from the detector's pattern noise, which is large at a roll-off
of 0.1. In noise the NS = 8 gains are on the edge. At 12 dB SNR per symbol they give 0.12 to 0.17
sample RMS and slip cycles on some seeds of the unit test, while ``cfg_kp_shift = 7`` with
``cfg_ki_shift = 5`` gives about 0.08 and passes every seed tried.

Acquisition frequency detector
------------------------------

The Gardner sum and the L1 contrast between the symbol instants and the midpoints are the sine
and the cosine of the phase of the symbol-rate clock tone. While the clock slips, that phase
turns, and the cross product of two consecutive vectors measures how fast:

.. code-block:: text

   l_i  = |XI_i| + |XQ_i| + |YI_i| + |YQ_i|           symbol samples
   lm_i = same on the midpoints
   C_w  = sum over i < count_w of (l_i - lm_i)         23-bit signed
   s_w  = sat(ted_w, -32767, 32767)
   c_w  = sat(C_w >>> L, -32767, 32767)
   fd_w = s_w * c_{w-1} - c_w * s_{w-1}            33-bit signed, s_{-1} = c_{-1} = 0

The L1 contrast is taken on X and Y whatever ``seq_ted_select`` is. ``fd`` is positive when we
drift late. It drives the integrator until the lock detector declares
lock, and it is what makes acquisition work at NS = 128. There a clock offset of 200 ppm moves
the tone by a quarter cycle within the 20-vector loop delay, and at that phase lag the Gardner
loop alone pulls the integrator the wrong way, out to its limit. At NS = 8 the same offset moves
the tone 16 times slower, and the detector only speeds up the pull-in. The error of vector w
enters ``fd`` when vector w + 18 arrives, the products take two more vectors, and ``fd_w``
reaches the integrator when vector w + 22 arrives.

In noise ``fd`` has a bias. Slot 0 of vector w reuses the last symbol and midpoint of vector
w - 1, so ``s_w`` and ``c_{w-1}`` share noise while ``c_w`` and ``s_{w-1}`` do not. Left alone
until lock, the bias can walk ``f`` into its limit at 12 dB SNR even at 0 ppm. We therefore let
the detector push ``f`` outward only up to 8,192 (250 ppm), which covers the supported 200 ppm
with margin. Beyond that it can still pull ``f`` back toward zero, and Gardner alone pulls in the
rest.

On the top-level operating channel (``make top-test NS=8 TEST=operating_pos``) this bias pushes
``f`` up before lock at either sign of the clock offset. At +200 ppm, where the clock needs about
-6,700, it drove ``f`` to +3,800 before the first lock and to the +8,192 limit within 500 cycles
of a later cold start. The bias only decides there because the clock tone reaching us is weak
(``qm`` near 130, against 330 on the -200 ppm channel, see Carrier offset above). At NS = 8 the
detector has a second fault. A vector holds only four slots, so ``s_w`` and ``c_w`` carry the
pattern noise of four symbols, and ``fd`` spreads by several hundred LSB of ``f`` per vector
while the turning of the tone at 200 ppm adds well under one. Before lock this walked ``f`` by
7,000 to 10,000 within 200 vectors of a cold start even at 0 ppm. A sine without slot 0, with
both values averaged over blocks of 64 slots as in the lock detector and the cross product formed
once per block, removes both. On that channel it holds ``f`` between -6,000 and -7,500 from the
first lock and the frame locks at cycle 13,704, and the -200 ppm channel still locks. It is not
in the design yet, because it changes the acquisition path of every test and the 16QAM mode
change test (``TEST=mode_change``) then sees two unflagged bit errors in 466,000, where it sees
none with the present detector.

Lock detector
-------------

The lock detector measures how steady the clock tone is rather than how large it is. It looks at
the tone's cosine through two contrasts between the symbol instants and the midpoints, both
always taken on X and Y whatever ``seq_ted_select`` is. The first is taken on the energy
``|X|^2 + |Y|^2`` and the second on the L1 amplitude ``|XI| + |XQ| + |YI| + |YQ|``, which is
the contrast the frequency detector uses. A Nyquist pulse puts more energy in the symbol
instants than in the midpoints, and constant-modulus symbols also have a larger L1 amplitude
there, so both contrasts are positive when we sample on time and change sign every half symbol
while the clock slips. For each contrast we compare its smoothed mean with the smoothed
magnitude of the same contrast summed over blocks of about 64 slots. The ratio is near 1 when the
tone stands still and near 0 when it turns.

The energy contrast depends only on the pulse and the symbol power. A polarization rotation ahead
of us and the carrier phase leave it unchanged, and it is the same in QPSK and 16QAM. The L1
contrast has neither property. Behind a rotation of 53 degrees it shrinks from 21% of the
symbol-instant level to 1%, at 45 degrees it turns negative, and in 16QAM at 17 dB its ratio
drops below the release level often enough to lose the lock. On QPSK without such a rotation,
however, the symbol instants all carry the same L1 amplitude, and the L1 ratio is much less
noisy than the energy ratio. On the unit test ``noise_12db`` (``make unit-tr NS=8``), with the
energy contrast alone driving the lock, its ratio fell below 0.25 in 1,153 of 20,978 decisions,
where the L1 ratio did so in 13. Both are therefore used. The lock rises when the L1 ratio
reaches the lock-on level, as it always has, or when the energy ratio has been at that level for
64 decisions in a row. It falls when both ratios are below the release level. Where the L1 tone
is clean, the lock therefore behaves as it did with the L1 contrast alone, and the energy tone
takes over where rotation or modulation weaken it.

The 64 decisions keep a slipping clock from raising the lock through the energy tone. While the
tone turns once in about 50 vectors, as after a clock step of 5,000 ppm at NS = 8, the energy
ratio still passes the lock-on level for a few decisions at a time. The fall has no such delay,
so a real loss drops the lock as fast as the smoothing allows. A smoothing of the energy
contrast over 256 vectors instead of 64 would make the count unnecessary, but it delays the fall
on that clock step long enough for the phase and frame stages to fail first, and the sequencer
then goes cold without a holdover (``make top-test NS=8 TEST=timing_loss``).

Note that a contrast must not be divided by the total energy or amplitude instead. That ratio is
only a few percent on time, and noise adds to the normalizer but not to the contrast, so its
level would depend on the SNR and no fixed threshold would suit it.

Per vector, with blocks of ``B = 2^K`` vectors, ``K = max(6 - L, 0)`` (16 vectors at NS = 8,
one at NS = 128):

.. code-block:: text

   e_i  = (XI_i^2 + XQ_i^2 + YI_i^2 + YQ_i^2) >> 10  symbol samples, 0 to 2^14
   em_i = same on the midpoints
   l_i  = |XI_i| + |XQ_i| + |YI_i| + |YQ_i|           symbol samples
   lm_i = same on the midpoints
   E_v  = sum over i < count_v of (e_i - em_i)         22-bit signed
   C_v  = sum over i < count_v of (l_i - lm_i)         23-bit signed
   P_v  = sum over i < count_v of (l_i + lm_i)
   Ps  += P_v - (Ps >> 6)                            29-bit unsigned, reset 0
   pm   = Ps >> 12

and for each contrast ``Z_v`` (``E_v`` and ``C_v``) a state of its own:

.. code-block:: text

   Qs  += Z_v - (Qs >>> 6)                           29-bit signed, reset 0
   if v mod B == 0:
     Ds += |Qb| - (Ds >> (6 - K))                    29-bit unsigned, reset 0
     Qb  = Z_v                                       24-bit signed, reset 0
   else:
     Qb += Z_v
   qm   = Qs >>> 6,  dm = Ds >> 6

The smoothing time constant is 64 vectors for ``Qs`` and ``Ps`` and ``2^(6 - K)`` blocks, also
64 vectors, for ``Ds``, so at steady state ``qm/dm`` is the mean of the block contrast over its
mean magnitude. A slot adds at most 2^14 to ``|E_v|`` and 2^15 to ``P_v``, so ``|E_v|`` stays
below 2^21 and ``P_v`` below 2^22 (65 slots at NS = 128). ``|Qb|`` stays below 2^22 (80 slots
in a block of 16 vectors at NS = 8), which keeps every sum below 2^28 without saturation. ``qm``
(signed) and ``dm`` are 23 bits and ``pm`` is 17 bits. ``Ps`` only checks that there is a
signal. The contrasts keep six more bits than the power because they are only a few percent of
it. The squares are formed in the first detector stage, the energies in the next and the energy
contrast in the third, so its sum is complete at the same stage as the other sums.

``cfg_lock_on`` and ``cfg_lock_off`` are registered on the core clock, and each product of a
threshold with a ``dm`` is formed as four nibble products, two byte sums and the full sum over
the three stages after the smoothed sums. A lock decision is made when vector n arrives, for
every n >= 22, from the sums as they were after vector n - 22 was added (the sums are complete
18 vectors after a vector arrives, and the comparison takes four more). With ``warm`` the number
of decisions since reset, restart or the last loss (saturating at 256, and counted after the
decision), and ``steady`` the number of decisions in a row, this one included, at which
``pm >= 16`` and the energy contrast passed the lock-on level (saturating at 64, and cleared
only by reset and restart):

.. code-block:: text

   on(E)  = qm(E) * 65536 >= dm(E) * cfg_lock_on,   likewise on(C)
   off(E) = qm(E) * 65536 <  dm(E) * cfg_lock_off,  likewise off(C)
   steady = (pm >= 16 && on(E)) ? min(steady + 1, 64) : 0
   rise   = !tr_lock && warm >= 256 && pm >= 16 && (on(C) || steady == 64)
   fall   = tr_lock && (pm < 16 || (off(E) && off(C)))

A fall clears ``tr_lock``, sets ``hold`` and clears ``warm``. A rise sets ``tr_lock`` and clears
``hold``. The ``pm`` term of the fall drops the lock on a dead input, where every ``qm`` and
``dm`` decays to zero. ``cfg_lock_off`` must be below ``cfg_lock_on``.

The recommended thresholds are ``cfg_lock_on = 32768`` (0.5) and ``cfg_lock_off = 16384``
(0.25). While the clock slips by most of a symbol per 64 vectors, as at 200 ppm and NS = 128
before the frequency detector has pulled in, both ratios stay near zero. At NS = 8 the tone turns
slowly enough that a ratio reaches the lock-on level while the clock is still within a quarter
symbol of the tone's peak, and from there the Gardner loop alone pulls in. The earliest lock is
at vector 278 after a reset.

The ``qm`` values quoted under Carrier offset, Acquisition frequency detector and Holdover are
those of the L1 contrast ``C``, measured when it alone drove the lock.

Holdover
--------

``fw_v = seq_freewheel | hold``. ``hold`` is set when ``tr_lock`` falls and on a re-packer
overflow or underflow, and it is cleared when ``tr_lock`` rises again or by ``seq_restart``. An
overflow or underflow also clears ``tr_lock`` and ``warm`` in the cycle after the pulse, whether
or not a vector arrives. In holdover the integrator is frozen, so the NCO keeps its last
frequency and the interpolator keeps producing pairs, which leave flagged suspect.

The proportional path is muted in holdover too, with one exception. With ``sf_v`` the value of
``seq_freewheel`` when vector v arrives and ``rel`` a flag that is 0 after a reset or restart:

.. code-block:: text

   mute_v  = sf_v | (hold_v & !rel_v)
   rel_v+1 = hold_v & (rel_v | sf_v)

So once the sequencer has commanded a freewheel during the unit's own ``hold``, the fall of that
command unmutes the proportional path while the integrator stays frozen until the lock rises.
This is the warm restart after a loss of signal. The timing phase is arbitrary by then, and with
the path muted the lock could only rise where the tone happened to stand within about a quarter
cycle of the symbol instants, which on the top-level loss-of-signal test (``make top-test NS=8
TEST=los_warm``) took about 1,800 cycles. A lock that falls outside a freewheel keeps the path
muted, so that acquisition and the HOLDOVER after a timing loss run exactly as with a full mute.

Re-packer
---------

The pairs of vector v (``count_v`` of them, in slot order, each with X and Y symbol and
midpoint) are written in the cycle in which vector v + 12 arrives. Vectors 0 to 11 after a reset
or restart write nothing, because the vectors in the pipeline before the command are discarded.
The read side runs every cycle:

.. code-block:: text

   rd        = fill >= NSYM                          fill at the start of the cycle
   fill_next = fill - NSYM*rd + count*wr
   output    = the NSYM oldest pairs when rd, in the next cycle; a bubble otherwise

The depth is ``5 NSYM / 2 + 8`` pairs (18 at NS = 8, 168 at NS = 128). At +200 ppm each vector
brings ``NSYM (1 + 2e-4)`` pairs on average, 1,023 vectors arrive in 1,024 cycles, and the idle
cycle drains the surplus. The fill then stays at or below ``2 NSYM + ceil(0.2046 NSYM)``
(9 at NS = 8, 142 at NS = 128), and the +200 ppm test reaches 137 at NS = 128. At -200 ppm it
stays at or below ``2 NSYM``. A write that would take the fill past the depth drops the pairs that do not
fit and pulses ``repack_overflow``. ``repack_underflow`` pulses when a window of 1,024 cycles
(counted from reset or restart, the window of the first output excluded) emits fewer than 1,000
vectors, which means a clock or an upstream rate well outside the supported range. Both errors
drop the timing lock. At NS = 8 the surplus of +200 ppm is under one pair per 1,024 cycles and
the fill stays at or below 8, which the tests observe.

The append is a rotation. The write's ``NSYM + 1`` slot pairs sit in lanes 0 to NSYM of a vector
of NS lanes, and a rotator of ``log2(NS)`` levels (7 at NS = 128, each a 2:1 selection per lane)
turns them by the write position modulo NS. Entry k then always takes lane ``k mod NS``, whenever
it lies at or past the write position and before the write position plus ``count``. A write
brings at most ``NSYM + 1`` pairs, fewer than NS, so its lanes never wrap onto each other
(a_write_count in the bound checker).

To keep the per-entry compares and the rotator out of one cycle, the fill, the read decision and
the write position are computed as above, but the storage lags them by one cycle. The read and
write of a cycle are decoded into a move flag (take the entry NSYM places up) and an append flag
per entry, and registered together with the incoming pairs and the rotation amount. The next
cycle rotates the pairs and updates the storage. The output register takes the NSYM oldest
entries from the inputs of the storage rather than from the storage itself, so the re-packer adds
no latency and a read still leaves in the next cycle. Only the storage contents lag by a cycle,
which the conservation proof accounts for.

Every pair is emitted exactly once and in the order written. Output lane 2m is the symbol of pair
m and lane 2m + 1 its midpoint, each as 12-bit I in [11:0] and Q in [23:12]. ``repack_fill`` is
the fill at the start of the cycle.

Suspect flag
------------

A pair is suspect when the vector it came from or the vector before it was suspect, or when it
was written while ``tr_lock`` was low or the loop was in holdover (``seq_freewheel`` or ``hold``
in the cycle of the write). An output vector is suspect when any of its pairs is.

Latency
-------

A vector's pairs are written to the re-packer twelve valid vectors after the vector arrives and
leave at least one cycle later. The loop delay is ``D = 20`` vectors, and a lock decision uses the
metric of the vector that arrived 22 vectors earlier. Bubbles only stretch these delays in
cycles.

Restart and reset
-----------------

While ``rst_n`` is low or ``seq_restart`` is high, ``pos``, ``f``, the error pipeline, the
detector's previous-symbol registers, the lock detector and the re-packer are cleared, the
vectors in the pipeline are discarded, ``tr_lock`` is low and nothing leaves. The first valid
vector in a cycle without the command is vector 0, and the vector before it is taken as all zeros
(not suspect). A restart therefore behaves exactly like a reset of the unit, and the unit takes no
vector while either is asserted.

Verification
------------

The unit testbench runs the RTL beside a per-vector model written from this document and
compares every pair that leaves the re-packer, in order, and every output suspect flag. It uses
raised-cosine QPSK (roll-off 0.1, two samples per symbol) from ``gen.py``, noiseless except for
one noisy record, and runs at NS = 8
(``make unit-tr NS=8``), and it also passes at NS = 16. At NS = 128, where the generator alone
takes about four minutes, the suite was last run before the tap selection and the re-packer took
their present form. Every run ends with idle cycles that drain the re-packer,
and the pairs left behind must equal the fill and be fewer than NSYM. The bound checker asserts
pair conservation through the re-packer, the fill limit, the range of the slot offsets, no
overflow, and that the loop only moves on a valid vector.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - interpolation
     - all 64 coarse bins of ``mu`` and slots at both vector edges, within 1 LSB of a
       double-precision cubic Lagrange interpolator at the same ``mu``
   * - ppm_plus200, ppm_minus200
     - 22,000 cycles each at +-200 ppm with the ADC idle cycle: exact pair conservation and
       order, no overflow or underflow, fill within the bound, lock, and a timing error below
       0.15 sample RMS against the true symbol instants
   * - noise_12db
     - 22,000 cycles at +200 ppm behind a random polarization rotation with white Gaussian
       noise at 12 dB SNR per symbol: lock, still locked at the end, ``|f|`` below 16,000
       throughout, and a timing error below 0.2 sample RMS
   * - rotation_45
     - 22,000 cycles at +200 ppm behind a real rotation of 45 degrees without noise, where the L1
       contrast is negative on time: the energy contrast raises the lock, which never drops, and
       a timing error below 0.15 sample RMS
   * - clock_step
     - lock at 0 ppm, then a clock step of -5,000 ppm after 6,000 vectors, which the loop cannot
       follow: the lock drops within 200 vectors of the step and does not rise again
   * - bubble_independence
     - one input with the idle cycle alone and with 1% random bubbles added gives the same
       pairs and flags
   * - ted_select_1 to ted_select_3
     - lock and a timing error below 0.2 sample RMS with X alone and with each projection
   * - centroid_term
     - a centroid of +0.125 sample at a weight of 37 moves the sampling about an eighth of a
       sample early (sign and scale of the term)
   * - lock_loss_freewheel
     - lock, ``f`` frozen under ``seq_freewheel``, suspect inputs flagged, timing loss on a dead
       signal with ``f`` held in holdover, and relock
   * - restart, reset_mid_traffic
     - ``seq_restart`` or ``rst_n`` under traffic: quiet outputs during the command, then exactly
       the behaviour after the first reset, with a vector in the first cycle after it
   * - overflow_out_of_range
     - run on request only (``ARGS="+test=overflow +tr_overflow_expected"``): +200 ppm without the
       idle cycle overflows, pulses ``repack_overflow`` and drops the lock
