tg_tr: timing recovery
======================

tg_tr resamples both polarizations from the ADC clock onto the transmitter's symbol clock. A
numerically controlled oscillator (NCO) lays out the positions of the symbols that fall in each
input vector, a cubic Lagrange interpolator in Farrow form computes a symbol sample and the
midpoint after it at each position, and a detector built on the determinant of the 2x2
clock-tone matrix of the two polarizations measures the timing error of those samples. A PI
loop filter closes the loop onto the NCO. The number of symbols per input vector is
NSYM - 1, NSYM or NSYM + 1, so an elastic re-packer collects the symbol/midpoint pairs and emits
a full vector of NSYM pairs whenever it holds enough of them.

The Gardner term and the loop filter are those of *Processamento de sinais para redes ópticas
coerentes digitais de alta velocidade* (Signal processing for high-speed coherent optical
networks), section 4.2. The summed Gardner detector of that section is the trace of the clock-tone
matrix, and with half a symbol of DGD at 45 degrees the two principal states' S-curves cancel in
it, in every polarization basis. The determinant does not cancel, so the loop is driven from it.
Its S-curve repeats every half symbol, so a term that turns once per symbol is added to it. That
term comes from the sum tone, keeps the determinant's zero and fades where the sum tone cancels.

Everything up to the re-packer's write side is one pipeline that advances only on valid input
vectors (its registers sit behind the clock gate, enabled by ``in_valid``, reset or
``seq_restart``). Delays inside it are counted in vectors, and the sequence of pairs it writes is
a function of the sequence of valid input vectors alone. The re-packer's read side and output
run every cycle. A bit-true model is therefore a per-vector model of the loop followed by a
cycle model of the re-packer. ``seq_freewheel`` and the tg_mimo inputs only act on the
processing of a vector, so they need no clock edge of their own and are not part of the gate
enable.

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
     - lock thresholds of the coherence of ``Q`` and of the amplitude contrast, 1.0 = 65536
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
     - 16
     - NCO frequency word ``f``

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

Clock tones
-----------

Every slot carries a symbol ``s`` and the midpoint ``m`` after it, each a complex pair (X, Y) of
12-bit components. The clock tone of a single channel has the symbol-minus-midpoint power as its
in-phase part and the Gardner term as its quadrature part. On time the tone is real and positive,
sampling late turns it positive, and it turns once per symbol of timing offset. For a channel
``a^H (X, Y)`` with a unit vector ``a`` both parts are quadratic forms in ``a``, so the tones of
all channels come from one 2x2 matrix. We sum four of its tones over the slots of a vector: the
sum ``T_S`` of X and Y, and ``V_X``, ``V_D`` and ``V_C``, which are ``2 T_k - T_S`` for the
projections X, (X+Y)/sqrt 2 and (X+jY)/sqrt 2. Only the cross products of X and Y are added to
the usual terms.

For every symbol slot ``i < count_v``, with ``d = s_i - s_{i-1}`` (13-bit) and ``p = m_{i-1}``,
the midpoint between the two symbols:

.. code-block:: text

   PX = sXi^2 + sXq^2 - mXi^2 - mXq^2              midpoint m = m_i, after the symbol
   PY = sYi^2 + sYq^2 - mYi^2 - mYq^2
   PR = 2 ((sXi sYi + sXq sYq) - (mXi mYi + mXq mYq))
   PI = 2 ((sXq sYi - sXi sYq) - (mXq mYi - mXi mYq))
   GX = pXi dXi + pXq dXq
   GY = pYi dYi + pYq dYq
   GR = pXi dYi + pXq dYq + pYi dXi + pYq dXq
   GI = pXq dYi - pXi dYq + pYi dXq - pYq dXi

   T_S = sum (PX + PY) + j sum (GX + GY)
   V_X = sum (PX - PY) + j sum (GX - GY)
   V_D = sum PR        + j sum GR
   V_C = sum PI        + j sum GI

Slot ``i - 1`` of slot 0 is the last symbol slot of the previous vector, as its symbol and its
midpoint. The G terms of slot 0 of vector 0 are zero. Every product is exact (12 x 12 or
12 x 13 bits, formed in two stages), the eight sums are 36-bit signed and cannot overflow, and the
power and Gardner parts need no relative weight because their amplitudes agree within 3% for a
raised-cosine pulse with a roll-off of 0.1 (``PX + PY`` has a mean of about 53,400 per slot on
time and ``GX + GY`` about 52,300 a quarter symbol late, at an RMS level of 512 per component).
Each of the eight sums is then scaled to 16 bits:

.. code-block:: text

   t_k = sat(sum_k >>> (L + 4), -32767, 32767)      k = 0 .. 7

in the order ``T_S``, ``V_X``, ``V_D``, ``V_C`` for the in-phase parts (k = 0 to 3) and the same
for the quadrature parts (k = 4 to 7). Tone k is ``t_k + j t_{k+4}``.

The determinant
---------------

With ``M`` the clock-tone matrix, ``Q = T_S^2 - V_X^2 - V_D^2 - V_C^2 = 4 det M``. After DGD the
signal has two principal states whose tones are a half turn of DGD apart, so ``det M`` is the
product of the two states' tones and its phase is twice the phase at the midpoint between them.
Its zero is therefore the principal-state midpoint for any DGD up to half a symbol and any
polarization state, which is also the zero of tg_mimo's tap-centroid term, and PDL scales it by a
positive factor without moving its phase. ``Q`` repeats every half symbol, and the half is
resolved once during acquisition (see below).

Squaring a tone estimate squares its noise as well, and at NS = 8 a vector's tones come from four
slots, so the noise term would swamp ``Q``. We therefore multiply each new tone by a smoothed copy
that contains none of its noise. Each tone has a smoother ``U_k`` (``16 + A`` bits, with
``A = max(8 - L, 2)``: 64 vectors at NS = 8, four at NS = 128, about 256 symbols either way) and a copy ``W_k`` of its value
before the last update. Vector v is multiplied by ``u_k = W_k >>> A`` as it is when vector v's own
update is made:

.. code-block:: text

   Q_v  = sum over k = 0..3 of  sigma_k (t_k + j t_{k+4}) (u_k + j u_{k+4})
   R_v  = sum over k = 0..3 of  (t_{k+4} u_k - t_k u_{k+4})
   sigma = (+1, -1, -1, -1)

   if flip_v:             u_k = -u_k (32767 for -32768),  U_k = -U_k
   if not seq_freewheel:  W_k = U_k,  U_k = U_k - (U_k >>> A) + t_k

``flip_v`` is set for the first vector laid out after a half-symbol step of the NCO (see
Half-symbol resolution). That step turns every tone by half a cycle, and without the negation
``Q`` of the following vectors would change sign until the smoothers had caught up, which pushes
the loop away and drops the lock. ``u`` is thus the smoothed tone before the previous vector was added. The previous vector is left
out because slot 0 reuses its last symbol and midpoint, and that shared noise biased the
quadrature part of ``Q`` by several times its signal at NS = 8. ``Re Q``, ``Im Q`` and ``R`` are
36-bit signed. Each 16 x 16 product is formed as a signed high-byte and an unsigned low-byte
product in one stage. The next stage forms the differences and sums of ``Q``'s terms on the high
and low halves apart, and the stage after puts each one together as its high half times 256 plus
its low half, which keeps every carry chain near 26 bits. The ``u_k`` of a vector, negated when its flip is
set, is registered one vector ahead of its products, so that no negation sits in front of the
multipliers.

On time and without noise, ``Q`` at an RMS level of 512 per component is about ``1.13 x 10^7``
(``(53,400 / 16)^2`` from the slot means above, or ``1.1295 x 10^7`` from the pulse) in any
polarization state and at any DGD up to half a symbol, where it changes by less than 0.3%. PDL
with a power ratio ``g`` multiplies ``det M`` by ``1/g`` in any orientation, and holding the total
power constant brings the factor to ``4g / (1 + g)^2``. tg_ingress normalizes each polarization
on its own, which can only raise it, so the worst state is a PDL axis at 45 degrees to X and Y,
where both polarizations keep equal power. At 6 dB (``g = 3.98``) the factor is 0.642, and ``|Q|``
in that state is ``7.25 x 10^6`` at level 512 for every principal state and DGD up to half a
symbol. These are the expected values that ``gen.py`` of ``make unit-tr NS=8`` computes from the
tone formulas for the determinant_grid test, and they do not depend on NS, because the tone
scaling follows ``L``. The normalization below brings the detector's slope back within a factor of
two.

The detector costs 16 real products per slot more than a summed Gardner detector with an energy
contrast (28 against 12: 16 of 12 x 12 bits and 12 of 12 x 13 bits), which is 1,040 more per
cycle at NS = 128. Per vector it adds 36 products of 16 x 8 bits for ``Q``, ``R``, the
half-symbol test and ``E`` and six for the single-period term, which do not grow with NS. At NS = 8,
where the slots are few and the per-vector part weighs most, synthesis of the unit gives the
figures below (``make synth-unit DESIGN=tg_tr NS=8``, slow corner).

.. list-table::
   :header-rows: 1

   * - detector
     - cells
     - registers
     - area (um2)
   * - summed Gardner
     - 144,866
     - 27,050
     - 21,981
   * - determinant
     - 195,915
     - 37,000
     - 29,904

The determinant thus adds 35% to the unit at NS = 8. It was not synthesized at NS = 128, and the
figures were taken before the two half products of ``E`` were added.

Normalization and detector output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``Q`` grows with the square of the signal level and shrinks with PDL, so the loop gain would
follow both. We take a power-of-two shift from the smoothed magnitude of ``Q`` instead of
dividing. ``Q`` is summed over blocks of ``2^BL`` vectors, ``BL = max(6 - L, 1)`` (16 vectors at
NS = 8, two at NS = 128), and the block magnitude is smoothed over four blocks. The shift is
taken from a reference ``G``, which is ``M >> 2`` unless a quarter of the power of the smoothed
sum tone is larger:

.. code-block:: text

   B     = sum of Q_v over the block                (36 + BL)-bit signed per part
   b     = (|Re B| + |Im B|) >> BL
   M     = first block ? 4 b : M - (M >> 2) + b      42-bit unsigned, reset 0
   E_v   = u_0^2 + u_4^2                            32-bit unsigned
   G     = max(M >> 2, E >> 2)                      42-bit unsigned
   s     = first block done ? min(max(msb(G) - 8, 0), 31) : 15
   q_v   = sat(Im Q_v >>> s, -32767, 32767)
   det_v = sat(q_v + S_{v-3}, -32767, 32767)        S below, 0 for v < 3
   rot_v = sat(R_v >>> s, -32767, 32767)

``msb(x)`` is the index of the highest set bit. ``q`` has an S-curve of period one sample
(half a symbol) with a slope near ``2 pi 2^8 |Q| / 2^msb`` per sample, between about 1,600 and
3,200 per sample. The block index, the block sums and ``C`` below advance only on live vectors
while ``seq_freewheel`` is low. ``M`` takes a block in the vector after its last one. Until the
first block is complete, ``s`` is 15, which suits the level tg_ingress delivers.

``u_0`` and ``u_4`` are the smoothed sum tone that a vector's products used (after a flip, see
below). The ``G`` that gives ``s`` to vector v holds ``E`` of vector v - 2, which is the vector
whose ``Q`` meets ``M`` in the same clock cycle. On every channel of the specification ``M >> 2``
is the larger. Without DGD and PDL ``|Q|`` equals ``|T_S|^2``, DGD only shrinks the sum tone, and
6 dB of PDL takes ``|Q|`` to 0.64 of ``|T_S|^2``, well above the quarter. The reference only
matters on a rank-one channel, where both inputs carry one source (during a source loss, for
example). The clock-tone matrix is then ``T a a^H``, so ``Q`` is noise and its block magnitude
falls, and a shift from ``M`` alone would raise the gain of ``q`` and of the single-period term
below without bound. With ``G`` the gain of both stays bounded and the single-period term holds
the loop on the sum tone (see below).

Single-period term
~~~~~~~~~~~~~~~~~~

An S-curve that repeats every half symbol has its unstable point a quarter symbol from the lock
point, half the margin of a Gardner detector. At 12 dB and NS = 8 noise pushed the loop over it
and the lock metric could not hold, so the loop drifted in holdover (``noise_12db`` failed with
a timing error of 0.60 sample RMS). The summed Gardner term of the sum tone turns once per symbol,
but under PDL its zero moves toward the stronger principal state (0.2 sample at 0.3T and 6 dB
with the states on the PDL axis). We therefore add a term built from the sum tone whose zero is
exactly the determinant's:

.. code-block:: text

   r_v   = sat(Re Q_v >>> s, -32767, 32767)
   n_v   = min(G >> s, 1023)
   P_v   = n_v t_4 + q_v u_0 - r_v u_4                 34-bit signed, exact
   h_v   = msb(G) / 2 + 2                               integer division, msb(0) taken as 0
   S_v   = started ? P_v >>> h_v : 0

``t_4`` is the quadrature part of the vector's own sum tone and ``u_0``, ``u_4`` are the smoothed
sum tone that its products used (after a flip). ``s`` is that of ``q_v``. ``G`` and ``started``
(the first block done) are taken one vector later than for ``s``, with ``E`` of vector v - 1 and
the ``M`` that the shift of vector v + 1 uses. With the sum tone at the phase of the principal-state midpoint ``phi``
plus an offset ``psi`` that PDL brings, ``n t_4`` turns as ``sin(phi + psi)`` and
``Im(Q U*)`` as ``sin(phi - psi)``, so their sum is ``2 sin(phi) cos(psi)``, which turns once per
symbol with its zero at the midpoint. The shift by ``h`` divides by about ``sqrt |Q|``, so ``S``
against ``q`` scales with ``|T_S| / sqrt |Q|``, which is ``cos(pi DGD / T)`` without PDL. The
detector is then about ``sin 2 phi + k sin phi`` with ``k`` between 0.7 and 1.4 times that
cosine, depending on where ``M`` falls between two powers of four. Without DGD the unstable point
moves from a quarter symbol to a third of a symbol or more from the lock point, and the zero half
a symbol away keeps a slope of only a third of the right one. At half-symbol DGD the sum tone
cancels, ``S`` fades and the detector is the determinant alone.

On a rank-one channel it is the other way round. Where ``G`` is ``E >> 2``, ``q`` and ``r`` carry
only the noise of ``Q``, ``n`` lies between 256 and 511, and ``2^h`` lies between ``|U|`` and
``2 |U|``. ``S`` is then about ``n t_4 / 2^h``, the Gardner term of the one source with an
amplitude between 128 and 512 (depending on where ``G`` falls between two powers of two) and a
slope of 400 to 1,600 per sample. It has one stable zero per symbol, at the symbol instant of the
source, so the loop keeps its half through the channel.

The noise of ``Q`` does not vanish with the determinant. At NS = 8 and 20 dB ``M >> 2`` falls only
from about ``1.2 x 10^7`` to between ``0.7 x 10^6`` and ``3 x 10^6`` on the unit test rank_one,
which is near ``E >> 2``, so ``G`` often stays with ``M``. The detector output then carries about
twice its usual RMS at a lower slope, and the loop holds its lock but tracks loosely, so rank_one
fails its limits on the integrator and the timing error (see Verification). In the escalation row
at the top level ``M >> 2`` falls from about ``1.4 x 10^7`` to about ``1.9 x 10^5``, the reference
moves to ``E``, and while the Y restarts repeat the frequency word stays within -363 to 1,006,
the range it had before the source loss (``make top-test NS=8 SEED=1 TEST=escalation
ARGS=+trace=32``).

``P`` is formed from registers of the stage of ``q`` (``n``, ``t_4``, ``u_0`` and ``u_4`` delayed
with the vector), as six 16 x 8 half products when vector v + 25 arrives, and summed when v + 26
arrives. ``S_v`` joins ``q_{v+3}`` so that the term adds nothing to the loop delay of ``q``, and
the error of vector v thus carries ``S`` of vector v - 3. The term costs three 16 x 16 products
per vector (as six halves) and about 160 register bits, nothing per slot.

On ``noise_12db`` (``make unit-tr NS=8``, 12 dB, +200 ppm, random polarization) the loop now
tracks at 0.127 sample RMS and stays on its half symbol after the lock, where the determinant
alone ended at 0.60 sample RMS. The lock rises late there (cycle 13,100), because the coherence of
``Q`` is noisy at NS = 8 (see Lock detector). Other polarization states at 12 dB and NS = 8 can
still drop the lock and slip in holdover, where the amplitude contrast is weak.

Half-symbol resolution
~~~~~~~~~~~~~~~~~~~~~~

The loop can settle at either zero of ``Q``. The sum tone tells them apart where it is strong:
its in-phase part is positive at the right one and negative half a symbol away. At 45 degrees it
keeps ``cos(pi DGD / T)`` of the magnitude of ``sqrt Q``, so it is strong enough up to a DGD of
T/3. For every vector we test

.. code-block:: text

   wrong = u_0 < 0  &&  u_0^2 >= (M >> 2) >> 2

with ``u_0`` the in-phase sum tone that vector v's products used and ``M`` as it is when vector
v + 25 arrives, before that vector adds a completed block to it. While ``tr_lock`` is high and
the registered ``mimo_lock`` is low, a run of 64 lock decisions at which ``wrong`` holds steps
the NCO by one sample, and the run starts again. The
step is made in the NCO update two vectors after the decision (``half_v``): the new ``pos`` from
the NCO equations gets ``-2^24`` added when it is at least one sample and ``+2^24`` otherwise.
The step turns every tone by half a cycle, and the smoothers are negated with the first vector
laid out after it (``flip``), so ``Q``, ``C`` and ``M`` carry on unchanged and the lock stays up,
while ``S`` turns with the tones and holds the loop on the new half. Once tg_mimo has locked the half is
never changed again, because the equalizer has converged on it. The test is repeated until then
rather than made once, because at NS = 8 the loop can still slip by half a symbol while it
settles. ``pos`` stays within [-1/16, 2 + 1/8) with the step, and the re-packer can hold one
pair more than the clock rate alone brings. Above T/3 the test does not
fire, and the two zeros put the principal states at ``+-DGD/2`` or ``+-(T - DGD)/2``, which the
equalizer compensates equally well, with its centroid zero at the same place. The step with a
one-position tap shift after tg_mimo locks, which would settle that case too, is not in the design.

Beyond half a symbol the zero of ``Q`` stays at the principal-state midpoint, because each
state's tone only turns with its own delay. The sum tone at the midpoint then goes with
``cos(pi DGD / T)``, so the test fires for a DGD between 2T/3 and 4T/3 (modulo 2T) and moves the
loop to the zero where the sum tone is positive, and elsewhere the loop keeps either zero as
above. For example, NS = 8 sweep case 22 (40 degrees, 3 dB PDL, 70 ps or 2.4 T of DGD) reaches
TRACK at cycle 15,417 and keeps timing lock to the end of its run, with the tap centroid at 0
(``make NS=8 ACCEPT_SET=full ACCEPT_ONLY=sweep``, run ``sweep_22``).

The transmitted symbol that lands in output lane 0 depends on the path of the acquisition,
because every wrap of ``pos`` during the pull-in writes one pair more or one less. The unit makes
no promise about it, and tg_frm finds the frame in any lane. It still matters at NS = 8 when the
header hunt threshold is set below NSYM. On ``timeout_y_restart`` (``make top-test NS=8
TEST=timeout_y_restart SEED=1``) this detector puts the X header in lane 1 after both
acquisitions, and on ``source_loss`` after the first, where the summed Gardner detector put it in
lane 0. The symbols of every lane are taken on the symbol instants in both cases. Both tests set
a threshold of 3, which lets the symbol just before the X header match. A hunt that kept the
first hit in lane order would take lane 0 and align X one symbol early, but the best-count rule
of tg_frm keeps that neighbor out of its table (tg_frm specification, section Hunt table), and
both tests pass with this detector (``make top-test NS=8 TEST=timeout_y_restart SEED=1`` and
``TEST=source_loss``).

Carrier offset
~~~~~~~~~~~~~~

The tones come from the two roll-off edges of the signal spectrum, at ``+-Rs/2`` around the
carrier, so both edges must reach tg_tr. A carrier offset ``df`` moves the edges to
``df +- Rs/2``, and any filter ahead of us must pass ``|f|`` up to ``(1 + 0.1) Rs/2 + |df|``. A
root-raised-cosine matched filter centered at 0 Hz in the CD coefficient set removes one edge at
an offset of more than about ``0.1 Rs`` (3.4 GHz), and no tone is left. The Gardner part keeps
``cos(pi df/Rs)`` of its slope, about 90% at 5 GHz, and the power part is unaffected.

Widths and saturation
~~~~~~~~~~~~~~~~~~~~~

Every value of the detector is an integer of the width below. Only the values with a range in
the last column saturate, and the others are wide enough that they cannot overflow at NS up to
128 with 12-bit samples.

.. list-table::
   :header-rows: 1

   * - value
     - width
     - range or bound
   * - tone sums (eight per vector)
     - 36-bit signed
     - exact, at most ``NSYM + 1`` slots of 26-bit terms
   * - ``t_k``
     - 16-bit signed
     - saturates at +-32767
   * - ``U_k``, ``W_k``
     - ``16 + A``-bit signed
     - ``-32767 * 2^A`` to ``2^(15 + A) - 1``, cannot overflow
   * - ``u_k``
     - 16-bit signed
     - -32768 negated by a flip becomes 32767
   * - tone products
     - 32-bit signed
     - exact
   * - ``Re Q``, ``Im Q``, ``R``
     - 36-bit signed
     - exact, at most ``2^33`` in magnitude
   * - ``B`` (per part)
     - ``36 + BL``-bit signed
     - exact
   * - ``M``
     - 42-bit unsigned
     - at most ``2^36``
   * - ``C``
     - 42-bit signed
     - at most ``2^39`` in magnitude
   * - ``s``
     - 5-bit
     - 0 to 31, 15 before the first block
   * - ``q``, ``r``, ``rot``, ``det``
     - 16-bit signed
     - saturate at +-32767
   * - ``n``
     - 10-bit
     - saturates at 1023
   * - ``P``
     - 34-bit signed
     - exact
   * - ``h``
     - 6-bit
     - 2 to 19
   * - ``err``
     - 24-bit signed
     - saturates at +-(2^23 - 1)

Centroid term and loop error
----------------------------

.. code-block:: text

   cent_v = mimo_lock ? (mimo_centroid * cfg_centroid_weight) << 2 : 0
   err_v  = sat(det_v + cent_v, -(2^23 - 1), 2^23 - 1)

A positive centroid means the equalizer's energy sits in the taps above the center, which is what
it does when we sample late, so it adds with the sign of a late detector output. A weight of 37
gives one sample of centroid offset the same weight as about one sample of timing error at a
detector slope of 2,400 per sample. ``mimo_centroid``, ``mimo_lock`` and ``cfg_centroid_weight``
are registered on the core clock as they arrive from other units, and those registers are sampled
when vector v + 24 arrives. The term of ``err_v`` therefore uses the values the three inputs had
in the clock cycle before the one in which vector v + 24 arrives (after a reset the registers read
0, and ``seq_restart`` does not clear them). ``err_v`` is formed when vector v + 25 arrives, and
``err_v`` and ``rot_v`` are zero for vectors that are not live. ``cfg_kp_shift`` and
``cfg_ki_shift`` apply to ``err_v`` when vector v + 26 arrives.

Loop filter
-----------

The loop error of vector v reaches the NCO with a loop delay of ``D = 27`` vectors. The filter
input of vector v is ``u_v = err_{v-27}``, and ``u_v = 0`` for v < 27. With ``fw_v`` the holdover
state (below) as it is when vector v arrives:

.. code-block:: text

   prop_v  = mute_v ? 0 : sat((u_v << 13) >>> cfg_kp_shift, -2^20, 2^20)
   r_v     = rot_{v-26} >>> max(12 - 2L, 0)
   out_v   = (r_v < 0 && f_v >= 8192) || (r_v >= 0 && f_v <= -8192)
   t_v     = (tr_lock || out_v) ? 0 : r_v
   f_{v+1} = fw_v ? sat(F_v >>> 10, -2^14, 2^14 - 1)
           : sat(f_v - (u_v >>> cfg_ki_shift) - t_v, -2^14, 2^14 - 1)
   F_{v+1} = fw_v ? F_v : F_v - (F_v >>> 10) + f_v - g_v        28-bit signed, reset 0
   g_v     = L >= 5 ? prop_v >>> L : 0

Here ``mute_v`` is the mute of the proportional path and ``sf_v`` the value of ``seq_freewheel``
(see Holdover), and ``tr_lock`` is the lock state when vector v arrives. ``F`` is the mean
frequency over about 1,024 vectors outside holdover, and from NS = 64 on it includes the
proportional step per symbol ``g``. When ``half_v`` is set (the half-symbol step of
the decision made when vector v - 1 arrived), ``pos_{v+1}`` from the NCO equations is moved by
one sample as described above. The rotation term may move ``f`` outward only while ``|f|`` is below 8,192 (250 ppm).

``prop`` is a phase step of at most 1/16 sample per vector, applied to ``pos`` as shown in the
NCO equations. The error of vector v therefore moves the position of vector v + 28 first. The
pipeline behind the delay is: NCO (1 vector), slot products and positions (2), tap selection and
Farrow taps (5), tap products and sums (3), tone products, pairs and slot tones (5), sums over the
slots (2), tone scaling (1), tone products (2), tone combinations and ``Q`` (2), normalization (1),
loop error (1), gain shifts (1) and the filter itself (1). The single-period term ``S`` reaches the
loop error three vectors later than ``q`` of the same vector, so its own loop delay is 30 vectors.
The gain shifts are registered, and so are the step candidates with and without ``prop`` together with ``mute_v``, so that the NCO
recursion itself is one 28-bit addition behind a select per vector and ``seq_freewheel`` only
reaches a register.

The detector's slope at the normalized level is close to the old Gardner detector's, so the same
gains apply: ``cfg_kp_shift = 6`` with ``cfg_ki_shift = 3`` at NS = 8 and ``cfg_ki_shift = 5`` at
NS = 128. The determinant collects the noise of four tones where the summed Gardner detector had
one, and the loop delay is seven vectors longer, so the timing jitter is larger than before.

Acquisition rotation term
-------------------------

While the clock slips, every tone turns at the same rate, and ``R`` is the sum of the tones'
turns from the smoothed value to the new one (the in-phase and quadrature parts of ``t u*``
summed over the four tones with equal signs, so it never cancels). It is positive when we drift
late and drives the integrator until the lock rises, which matters at NS = 128, where 200 ppm
turns the tone a quarter cycle within the loop delay. Its shift ``max(12 - 2L, 0)`` makes its pull
per vector about 1% of the frequency error at NS = 128 and negligible at NS = 8, where its noise
would otherwise walk ``f`` by thousands before lock.

Lock detector
-------------

The lock detector measures how steadily ``Q`` points at zero phase. Its in-phase part is smoothed
over 64 vectors and compared with the block magnitude ``M`` used for the normalization:

.. code-block:: text

   C    = C - (C >>> 6) + Re Q_v                    42-bit signed, reset 0
   cn   = sat((C >>> 6) >>> s, -32767, 32767)
   dn   = min(((M >> 2) >> s), 1023)
   tone = (M >> 2) >= 2^20
   on   = tone && cn * 65536 >= dn * cfg_lock_on
   off  = !tone || cn * 65536 < dn * cfg_lock_off

The ratio is near 0.7 to 0.9 while locked and near zero while the clock slips, whatever the level,
the polarization state, the DGD and the PDL. An input without a clock tone, such as an unmodulated
carrier or a dead input, leaves both sums near zero, and their ratio is then decided by rounding
(with ``cn = dn = 0`` the lock-on test holds). ``tone`` is the floor that keeps such an input from
locking. Below it the ratio counts as unsteady.

The floor of ``2^20`` (about 1.05 x 10^6) sits 7.4 dB below ``|Q|`` of the weakest legal signal.
tg_ingress delivers 512 per component for any ADC RMS of at least 4 LSB, far below the 22.6 LSB per
lane at which a loss of signal ends with the reset ``ING_LOS``, and there ``|Q|`` on time is ``1.13
x 10^7`` (see The determinant). The worst 6 dB PDL state takes it to 0.642 of that, and at 12 dB SNR
the signal carries 0.89 of the power at two samples per symbol, which takes ``Q`` to 0.79 (a filter
ahead of us can only raise it), so the weakest signal gives about ``5.7 x 10^6``. The smallest ``M
>> 2`` seen under lock in a trace every 256 cycles is ``4.95 x 10^6`` at 12 dB (``make top-test NS=8
TEST=operating_neg SEED=1 ARGS=+trace=256``) and ``5.5 x 10^6`` with 6 dB PDL at half-symbol DGD
(``TEST=pol_cold_45_pdl6``). An unmodulated carrier with one ADC LSB of noise under a level of 40
LSB reaches at most ``4.8 x 10^5``, and one near 0 Hz with quantization noise alone at most 2
(``make unit-tr NS=8``, tests no_clock_tone and no_clock_tone_quiet). White noise gives large random
tones, so its ``M`` is far above the floor, and there the ratio itself stays near zero. With
``cfg_gsop_en = 0`` tg_ingress passes eight times the ADC level, and because ``|Q|`` goes with the
fourth power of the level, the weakest signal then clears the floor only from about 42 ADC LSB RMS
per component.

At 12 dB and NS = 8, however, the smoothed in-phase
part crosses the release level for a few tens of vectors at a time, so both decisions need a run
of 48 agreeing comparisons. ``cn`` and ``dn`` are formed when vector v + 25
arrives, the products when v + 26 arrives and the comparisons when v + 27 arrives. The products
take ``cfg_lock_on`` and ``cfg_lock_off`` through a register on the core clock, so they use the
values of the clock cycle before the one in which vector v + 26 arrives (0 after a reset). A lock decision
is made when vector n arrives, for every n >= 28, from the comparisons of vector n - 28 and the
power check of vector n - 23. ``pm`` is the smoothed signal power of the former lock detector:

.. code-block:: text

   l_i   = |sXi| + |sXq| + |sYi| + |sYq| + |mXi| + |mXq| + |mYi| + |mYq|
   P_v   = sum over i < count_v of l_i
   Ps   += P_v - (Ps >> 6)                          29-bit unsigned, reset 0
   pm    = Ps >> 12

The coherence of ``Q`` alone dropped the lock on ``noise_12db``, where a vector's ``Q`` carries
about ten times its mean in noise and even the ratio of the smoothed sums stays near 0.3 for
hundreds of vectors while the loop tracks. The L1 amplitude contrast between symbol instants and
midpoints is far cleaner in QPSK, because every symbol instant carries the same amplitude, but it
depends on the polarization state (at a rotation of 45 degrees it turns negative on time). It
therefore only holds the lock and never raises it. Per vector, with blocks of ``2^K`` vectors,
``K = max(6 - L, 0)`` (16 vectors at NS = 8, one at NS = 128):

.. code-block:: text

   c_i   = |sXi| + |sXq| + |sYi| + |sYq| - |mXi| - |mXq| - |mYi| - |mYq|
   A_v   = sum over i < count_v of c_i                23-bit signed
   As   += A_v - (As >>> 6)                           29-bit signed, reset 0
   if v mod 2^K == 0:
     Ds += |Ab| - (Ds >> (6 - K))                     29-bit unsigned, reset 0
     Ab  = A_v                                        24-bit signed, reset 0
   else:
     Ab += A_v
   aon  = (As >>> 6) * 65536 >= (Ds >> 6) * cfg_lock_on
   aoff = (As >>> 6) * 65536 <  (Ds >> 6) * cfg_lock_off

``As``, ``Ds`` and ``Ab`` advance on every live vector, also under freewheel, and the decision
made when vector n arrives uses ``aon`` and ``aoff`` of vector n - 23. No sum can overflow at the
supported sizes.

With ``warm`` the number of decisions made while ``seq_freewheel`` was low since reset, restart,
the last loss or the last decision made while ``seq_freewheel`` was high (saturating at 256):

.. code-block:: text

   son  = on  ? min(son + 1, 48) : 0               at every decision
   soff = off ? min(soff + 1, 48) : 0
   warm = seq_freewheel ? 0 : min(warm + 1, 256)    at every decision without a fall
   run  = seen ? 8 : 48
   rise = !tr_lock && warm >= 256 && pm >= 16 && son == 48
   fall = tr_lock && (pm < 16 || (soff >= run && aoff) || seq_freewheel)
   seen = set at a decision without a fall at which tr_lock and aon hold

A fall clears ``tr_lock``, ``seen`` and ``warm`` and sets ``hold``. A rise sets ``tr_lock`` and
clears ``hold``. ``son`` and ``soff`` are cleared by reset and restart only, ``seen`` also by a
re-packer error. Once the amplitude contrast has stood above the lock-on level under lock, it is
trusted to confirm a loss, and a run of 8 suffices. On the clock step of ``clock_step`` the lock
then drops 113 vectors after the step instead of 197 (``make unit-tr NS=8``). At the top level
this lets it fall before the carrier stages have used up their fallbacks, so the sequencer holds
over instead of going cold (``make top-test NS=8 TEST=timing_loss``). Where the contrast never
rose (a rotation near 45 degrees, half-symbol DGD) the run stays at 48.

A freewheel command drops the lock and clears ``warm`` at every decision it covers, whether the
lock was up or down when it came, because the metric is held through it. A warm restart after a
loss of signal therefore locks only on the returning signal, at least 256 vectors after the
command ends. tg_seq
commands it in LOS_HOLD only, so that the metric keeps running in HOLDOVER and the lock can return
there.
``cfg_lock_off`` must be below ``cfg_lock_on``, and the recommended values are 32768 (0.5) and
16384 (0.25).

Holdover
--------

``fw_v = seq_freewheel | hold``. ``hold`` is set when ``tr_lock`` falls and on a re-packer
overflow or underflow, and it is cleared when ``tr_lock`` rises again or by ``seq_restart``. An
overflow or underflow also clears ``tr_lock`` and ``warm`` in the cycle after the pulse, whether
or not a vector arrives. In holdover the integrator holds the mean frequency ``F >>> 10``, so
the NCO runs at the frequency of the last 1,024 vectors or so and the interpolator keeps
producing pairs, which leave flagged suspect. ``F`` itself is frozen, so the integrator keeps
that value until the holdover ends.

We hold the mean rather than the last integrator value for two reasons. A loss of signal lasts
long enough for the loop noise in the last value to move the phase by a large part of a symbol.
A lock that falls on its own does so when the loop error has been wrong for a while, so the last
value is at its least trustworthy then. Held there, a word 48 ppm off would move the sampling
phase by 0.39 symbol over a HOLDOVER of 2,048 cycles at NS = 8.

At NS = 8 the integrator wanders by 361 LSB RMS (11 ppm) in TRACK on a 20 dB
channel, which over a loss of 5,333 cycles (21,332 symbols) is 0.23 symbol RMS, and its means
over blocks of 1,024 vectors by 102 LSB, or 0.065 symbol over the same loss (``make top-test NS=8
TEST=pol_los_warm SEED=1 ARGS=+trace=128``). That channel sends root-raised-cosine pulses and the
receive filter sits in the CD coefficients. Where whole raised cosines reach unit coefficients,
the noise outside the signal band also reaches the detector, and the integrator wanders by about
760 LSB RMS in TRACK at the same SNR (``make top-test NS=8 TEST=los_warm_dgd_m018 SEED=1
ARGS=+trace=32``). The ADC level plays no part in either figure, because tg_ingress brings every
signal to 512 per component before us. Above a DGD of T/3 the half-symbol test does not fire and the loop relocks on
the nearer zero of ``Q``, and the zero half a symbol away puts the held tg_mimo taps one position
off, which tg_mimo is slow to undo. The phase error that the loop had when the command came is
kept (0.19 sample on the 12 dB record of the unit test los_phase, ``make unit-tr NS=8``).

At NS = 128 the integrator (``cfg_ki_shift = 5``) still settles thousands of vectors after the
lock, and the proportional path makes up the difference, so its mean alone lags the clock. On
the clean +200 ppm record the integrator reads -6,697 at vector 16,000 and its mean -6,677,
against -6,711 for the clock, which over 4,000 vectors moves the phase by 0.5 sample. The mean
with ``g`` reads -6,710 there and the phase moves by 0.007 sample (los_phase_clean, ``make
unit-tr NS=128``, not part of the regression, where los_phase fails because the 12 dB record has
no lock yet at vector 16,000). At NS = 8 the phase jitter of 0.13 sample at 12 dB
would put about 500 LSB into ``g``'s share of a 1,024-vector mean, so ``g`` is left out below
NS = 64.

While ``seq_freewheel`` is high the tone smoothers ``U`` and ``W``, the block sums, the block
index and ``C`` hold their values, and so does ``M`` because no block completes. A loss of signal
therefore leaves the reference tones and the normalization where they were, and when the signal
returns the detector starts from the phase and the level the loop had before. ``pm`` keeps
running, so a dead input still shows.

The proportional path is muted in holdover too, with one exception. With ``sf_v`` the value of
``seq_freewheel`` when vector v arrives and ``rel`` a flag that is 0 after a reset or restart:

.. code-block:: text

   mute_v  = sf_v | (hold_v & !rel_v)
   rel_v+1 = hold_v & (rel_v | sf_v)

So once the sequencer has commanded a freewheel during the unit's own ``hold``, the fall of that
command unmutes the proportional path while the integrator stays at the mean until the lock rises.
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

The half-symbol step of the NCO can add one pair to any of these fills. Every pair is emitted
exactly once and in the order written. Output lane 2m is the symbol of pair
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
leave at least one cycle later. The loop delay is ``D = 27`` vectors, and a lock decision uses the
tone metric of the vector that arrived 28 vectors earlier (23 for the amplitude contrast and the
power check). Bubbles only stretch these delays in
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
(``make unit-tr NS=8``). At NS = 16 it was not run after the determinant detector came in. At NS = 128, where the generator alone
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
     - 22,000 cycles at +200 ppm behind a real rotation of 45 degrees without noise: the lock
       rises, never drops, and a timing error below 0.15 sample RMS
   * - rank_one
     - run on request (``ARGS=+test=rank_one``): 22,000 cycles at +200 ppm and 20 dB behind a
       random polarization rotation, with the X output on both inputs from vector 6,000 to 14,000
       (raised-cosine edges of 64 symbols). The lock rises before vector 6,000 and never drops,
       ``f`` stays within 2,000 of its mean over vectors 4,000 to 6,000, and the timing error
       over vectors 6,500 to 14,000 is below 0.15 sample RMS
   * - determinant_grid
     - 16,000 vectors at 0 ppm, no noise, for each of 32 channels: DGD of 0, 0.3, 0.45 and
       0.5 symbol, principal states at 0, 45 and 67.5 degrees and circular, no PDL and 6 dB on an
       axis at 45 degrees. Lock, the loop's mean position within 0.1 sample of the
       principal-state midpoint (on either half symbol), and the smoothed in-phase part of ``Q``
       over the second half within 25% of the expected ``|Q|``, which ``gen.py`` derives from the
       tone formulas and the pulse (see below)
   * - clock_step
     - lock at 0 ppm, then a clock step of -5,000 ppm after 6,000 vectors, which the loop cannot
       follow: the lock drops within 200 vectors of the step and does not rise again
   * - bubble_independence
     - one input with the idle cycle alone and with 1% random bubbles added gives the same
       pairs and flags
   * - centroid_term
     - a centroid of +0.0625 sample at a weight of 37, with ``mimo_lock`` from vector 3,000 on,
       moves the sampling between 0.03 and 0.1 sample early (sign and scale of the term)
   * - lock_loss_freewheel
     - lock, ``f`` held under ``seq_freewheel`` (which also drops the lock), suspect inputs
       flagged, timing loss on a dead signal with ``f`` held at its mean in holdover, and relock
   * - no_clock_tone, no_clock_tone_quiet
     - 8,000 vectors of an unmodulated carrier on both polarizations at the nominal level, at
       0.7 and 1.1 GHz with noise of one ADC LSB under a level of 40 and 30 LSB, and at 100 kHz
       with quantization noise alone: the lock never rises
   * - los_phase, los_phase_clean
     - lock on the 12 dB record (on the clean +200 ppm record), then a dead input under
       ``seq_freewheel`` for 4,000 vectors: the symbol instants laid out as the signal returns lie
       within 0.15 sample of those laid out as the command began
   * - warm_restart
     - a dead input with the lock down, then ``seq_freewheel`` for 450 vectors, under which the
       clean signal returns for the last 50: the lock stays down for 256 vectors after the
       command ends and then rises
   * - restart, reset_mid_traffic
     - ``seq_restart`` or ``rst_n`` under traffic: quiet outputs during the command, then exactly
       the behaviour after the first reset, with a vector in the first cycle after it
   * - overflow_out_of_range
     - run on request only (``ARGS="+test=overflow +tr_overflow_expected"``): +200 ppm without the
       idle cycle overflows, pulses ``repack_overflow`` and drops the lock

The expected ``|Q|`` of the grid follows from the tone formulas. For one raised-cosine channel
sampled ``theta`` symbols late, the expected clock tone per slot is

.. code-block:: text

   z(theta) = 2 sum over n of (p(theta - n)^2 - p(theta + 1/2 - n)^2)
            + 2j sum over n of p(theta - 1/2 - n) (p(theta - n) - p(theta - 1 - n))

with the pulse ``p`` and QPSK symbols of power 2. The two principal states carry independent
data, so the clock-tone matrix at the midpoint is ``D L (e1 e1^H z(-DGD/2) + e2 e2^H z(DGD/2)) L^H D``
over 16, where ``L`` is the PDL matrix and ``D`` the per-polarization scaling to an RMS of 512.
``Q`` is four times its determinant. The states are orthogonal, and with the PDL axis at 45 degrees
both polarizations get the same scaling, which gives

.. code-block:: text

   |Q| = (2 * 512^2 |z(DGD/2)| / (16 (1 - beta/4)))^2 * 4g / (1 + g)^2

for a roll-off ``beta`` and a PDL power ratio ``g``, whatever the principal states (the values are
given under The determinant). An estimate from 400,000 symbols at four of the points
agrees within 1% (``gen.py --check-q 400000``). The smoothed in-phase part that the test measures
comes out about 6% below ``|Q|``, because of the loop's jitter, and the data of one record scatter it
by about 5% (one sigma over 8,000 vectors), so the band of 25% holds more than three sigma. On
``make unit-tr NS=8`` the 32 points read 0.86 to 1.00 of the expectation.
