tg_cpr
======

tg_cpr removes the laser phase noise that is left after tg_foe. For QPSK it is a feedforward
Viterbi-Viterbi estimator: every symbol's fourth power is summed over a sliding window of
``2W+1`` symbols centred on it, and a quarter of the sum's angle is the phase estimate. For 16QAM
a blind phase search picks the best of 32 test phases over the same window. The estimates of a
vector are unwrapped across the lanes in parallel and the symbols are derotated.
Each polarization has its own estimate, because CMA and RDE leave the two equalizer outputs
with unrelated constant phases and a joint estimate would split the difference between them.

The QPSK algorithm is the fourth-power (m-th power, ``M = 4``) phase estimator of *Processamento
de sinais para redes ópticas coerentes digitais de alta velocidade* (Signal processing for
high-speed coherent optical networks), section 6.2. ``cfg_mode`` selects the estimator (0 QPSK,
1 16QAM) and must only change while ``seq_restart`` is held.

The notation (``rnd_s``, ``sat_w``, ``>>>``), the sine table, the derotation and the CORDIC
angle unit are those of the tg_foe document. Everything below is done separately for X and Y.

Fourth power
------------

A symbol ``y = a + jb`` is squared twice with rounding between the steps:

.. code-block:: text

   u = sat12(rnd11(a^2 - b^2)), sat12(rnd10(a*b))
   v = sat16(rnd7(ur^2 - ui^2)), sat16(rnd6(ur*ui))
   m = min(rnd7(ur^2 + ui^2), 65535)

``v`` is the raw fourth power (no amplitude normalization) and ``m = |u|^2`` scaled alike is its
magnitude, used only by the lock metric. A QPSK point at +-512 gives ``|u| = 256`` and
``|v| = m = 512``. ``u`` saturates for ``|y|`` above 2047, which only happens at the corners of
the 12-bit range.

Window
------

Number the symbols of one polarization ``g = n*NSYM + k`` for input vector ``n`` and lane
``k``. With ``W = cfg_cpr_window`` (0 to 15) the window sums are

.. code-block:: text

   S_g = sum over d = -W..W of v_{g+d}           21-bit signed, cannot overflow
   I_g = sum over d = -W..W of m_{g+d}           21-bit unsigned, lane 0 only

The window reaches ``V = ceil(15 / NSYM)`` vectors to either side of the centre vector (4 at
``NS = 8``, 1 at ``NS = 128``), so estimation waits for ``V`` vectors after the one it serves.

Every window sum of the unit, the fourth-power sums here and the distance sums of the blind
phase search below, is built the same way, so that the cost grows with ``NSYM`` and not with
``NSYM`` times the window. Each input stream ``x_g`` is turned into a running sum, and a window
sum is the difference of two running sums:

.. code-block:: text

   R_g = (R_{g-1} + x_g) mod 2^B                 B = width of the window sum
   sum_g = (R_{g+W} - R_{g-W-1}) mod 2^B

Because the true window sum fits in ``B`` bits, the wrap of ``R`` never shows in the result,
and the sums are exactly those written above. ``R`` itself is not visible and its start value
does not matter (it is cleared by reset only). In hardware a vector's lane prefix sums are
formed by a parallel prefix adder with one adder level per register stage (``L = log2(NSYM)``
stages, 2 at ``NS = 8`` and 6 at ``NS = 128``), one more stage adds the running total of the
earlier vectors, and the last stage selects ``R_{g+W}`` and ``R_{g-W-1}`` from the running sums
of the ``2V + 1`` vectors around the centre with a logarithmic shifter on ``W`` and subtracts
them. Every shifter row has its own registered copy of ``W``. A window sum therefore takes
``L + 2`` stages after the newest vector of its window has entered.

``cfg_cpr_window`` must only change while ``seq_restart`` is held. Window sums formed within
``D`` vectors of a change may use either value.

Phase estimate
--------------

The CORDIC gives ``theta_g = atan2(S_g)``, a 16-bit angle. A QPSK symbol's fourth power points
at ``4 phi + pi``, so half a turn is added before the division by four:

.. code-block:: text

   phi_g = ((theta_g + 32768) mod 65536, read as signed) >>> 2       in [-8192, 8191]

The estimate is in 16-bit phase units (full turn = 65536), so ``phi_g`` covers ``[-pi/4, pi/4)``.

Blind phase search (16QAM)
--------------------------

Test phase ``t = 0..31`` is ``p_t = (t - 16) * 512``, from ``-pi/4`` up to ``pi/4 - pi/64``.
The search only has to rank the test phases, so it works on a reduced copy of the symbol. Each
symbol ``y = a + jb`` gives, for every test phase,

.. code-block:: text

   a' = sat8(rnd4(a))               b' = sat8(rnd4(b))
   r_re(t) = sat9(rnd6(a' c_t + b' s_t))
   r_im(t) = sat9(rnd6(b' c_t - a' s_t))
   e(x)    = x - 42   if x >= 28
             x - 14   if 0 <= x < 28
             x + 14   if -28 <= x < 0
             x + 42   if x < -28
   dist_t  = sat6(rnd3(sat5(e(r_re))^2 + sat5(e(r_im))^2))        0 to 31

The coefficients are ``c_t = round(64 cos(p_t))`` and ``s_t = round(64 sin(p_t))`` with
``p_t`` in radians (``pi (t - 16) / 64``). None of them lies near a rounding tie. For
``t = 0..31`` they are

.. code-block:: text

   c_t: 45 47 49 51 53 55 56 58 59 60 61 62 63 63 64 64 64 64 64 63 63 62 61 60 59 58 56 55 53 51 49 47
   s_t: -45 -43 -41 -38 -36 -33 -30 -27 -24 -22 -19 -16 -12 -9 -6 -3 0 3 6 9 12 16 19 22 24 27 30 33 36 38 41 43

The levels 14 and 42 and the threshold 28 are the 16QAM levels 229 and 687 and the threshold 458
in the reduced scale (229 / 16 rounded). The saturation of ``r`` is never active, because
``|a' c_t + b' s_t|`` stays below ``128 * sqrt(2) * 64.3 = 11,636``, which rounds to at most
182. The saturation of ``e`` to ``[-16, 15]`` is active only for a component more than 15 beyond
the outer level, and that of ``dist`` only where ``e_re^2 + e_im^2`` reaches 252.

The distances are summed over the same window as the fourth powers, with the running-sum
structure above, into 10-bit unsigned sums ``B_t`` that cannot overflow (at most
``31 * 31 = 961``). The estimate is ``phi = p_t`` for the ``t`` with the smallest ``B_t`` (the
lowest ``t`` on a tie). It lies in ``[-8192, 7680]`` and goes through the same unwrap. The
result is delayed to arrive together with the CORDIC output, so the latency does not depend on
the mode.

Precision
~~~~~~~~~

The widths above were chosen by simulation against a double-precision search with the same 32
test phases and window, on 16QAM at 17 dB SNR with Wiener phase noise of 500 kHz per laser
(two lasers). The Q-factor is taken from the means and deviations of the four levels of each
component, after quarter-turn slips have been taken out against the true phase, because the
pilots correct those downstream. ``python3 dv/units/cpr/bps_precision.py`` runs the comparison
in about two minutes (``--sweep`` adds the other precisions that were tried). With its defaults
(400,000 symbols, seed 1) it gives

=========== ================== ================= ===========
``W``       double precision   fixed point       penalty
=========== ================== ================= ===========
6           10.077 dB          10.037 dB         0.040 dB
9           10.021 dB          9.994 dB          0.027 dB
12          9.974 dB           9.953 dB          0.021 dB
15          9.936 dB           9.918 dB          0.018 dB
=========== ================== ================= ===========

so the search costs at most 0.04 dB of Q-factor against the 0.5 dB that the
requirements allow for the whole chain. A 4-bit distance costs up to 0.05 dB and coefficients
scaled by 32 instead of 64 up to 0.08 dB, and a full-precision rotation (12-bit symbol, 14-bit coefficients) comes
within 0.001 dB of double precision.

In the chain
~~~~~~~~~~~~

At the top level we hold the search to a double-precision search (same 32 test phases, same
window, levels at 229 and 687) run on the unit's own input, the tg_foe output of the same run.
Losses ahead of tg_cpr then count against neither. ``python3 dv/units/cpr/bps_top.py RUN`` reads
the symbol dump of a top-level run made with ``ARGS=+dump``, recovers both streams from cycle
14,000 on with the frame recovery of the double-precision model, and counts the quarter-turn
slips that hold for at least five of nine consecutive header and pilot symbols. The runs are
``make top-test NS=8 TEST=<channel> SEED=1 ARGS=+dump``, 16QAM at 17 dB with 500 kHz per laser
and ``W = 8``, and Q is the folded Q-factor of tg_demap's monitor.

==================== ============ ============ ============ ============ ======== ========
Channel              BER tg_cpr   BER double   slips        slips        Q tg_cpr Q double
                                               tg_cpr       double
==================== ============ ============ ============ ============ ======== ========
``freq_qam16_0``     5.54e-3      5.41e-3      23           13           8.80 dB  8.84 dB
``freq_qam16_p5000`` 3.66e-3      3.71e-3      8            7            9.08 dB  9.11 dB
``freq_qam16_m5000`` 2.93e-3      2.89e-3      9            4            9.48 dB  9.52 dB
==================== ============ ============ ============ ============ ======== ========

The unit stays within 0.04 dB of Q-factor of double precision in the chain. The reduced rotation
raises the rare phase slips (40 against 24 in the three runs), which costs about 1% of the bit
errors. The several hundred slips that tg_frm counts in such a run are almost all single pilots
decided in the wrong quadrant, because the QPSK pilots lie on the inner ring. The model's own
chain has 418 suspect blocks in 700 superframes of ``freq_qam16_0``.

Unwrap
------

The estimate is only known modulo a quarter turn. Each lane's difference from the lane before
it in time is wrapped into ``[-pi/4, pi/4)`` and the differences are added up:

.. code-block:: text

   d_g   = ((phi_g - phi_{g-1} + 8192) mod 16384) - 8192
   psi_g = (psi_{g-1} + d_g) mod 65536

For lane 0, ``phi_{g-1}`` and ``psi_{g-1}`` are those of the last lane of the previous vector.
In hardware the ``NSYM`` lanes of a vector are done at once: a register stage forms all ``d``,
a parallel prefix adder (two levels per stage, ``P = ceil(log2(NSYM) / 2)`` stages) sums them,
and a last stage adds the previous vector's ``psi`` of the last lane, which is the only
vector-to-vector feedback. Because every ``d`` lies in ``[-8192, 8191]``, ``psi`` never steps by
more than ``pi/4`` between adjacent symbols, and a bound checker asserts it. Slips (a step of
the true phase by a quarter turn) are left to tg_frm.

As an example with ``NSYM = 4``: if the previous vector ended with ``phi = 8000`` and
``psi = 40000``, and the estimates of the next vector are ``-8100, -8000, 100, 8100``, the
differences are ``-16100 -> 284``, ``100``, ``8100``, ``8000`` and the unwrapped phases are 40284,
40384, 48484 and 56484.

After reset or ``seq_restart`` both the previous ``phi`` and ``psi`` are zero, and they stay
zero until the unwrap starts. Input vectors are counted from 0 at the first valid vector after
reset, or after ``seq_restart`` falls. The data registers of tg_mimo and tg_foe are not reset,
so the first vectors that tg_foe hands over after a reset carry whatever those registers held,
and after a restart they carry symbols from before it. In the chain these are 9 vectors, 5 from
tg_mimo's FIR and 4 from tg_foe's rotator, because tg_tr's re-packer hands over real data from
its first vector. That count was read from the symbol dump of
``make bittrue-top NS=8 SEED=1 TEST=freq_qam16_0``, and by the two units' latencies it is the same
at ``NS = 128``. We allow for ``F = 16`` such vectors (input vectors 0 to 15), and no estimate
that the unit uses reaches into them. The unwrap starts on input vector ``F + V + 3`` (23 at
``NS = 8``, 20 at ``NS = 128``), whose window begins at vector ``F + 3``, and the first lock
decision counted is that of centre vector ``F + V`` (see Lock). The output vectors before the
unwrap start are flagged suspect, and their values are left open.

In hardware a count of valid input vectors runs from 0 to ``C = F + 2V + L + 23`` (49 at
``NS = 8``, 47 at ``NS = 128``) and then holds. The estimate that reaches the first unwrap stage
together with input vector ``C`` is the first one unwrapped from the zero state, and the lock
counter moves from input vector ``C`` on.

Derotation
----------

Each symbol is derotated by its own ``psi_g`` with the sine table and the rounding of tg_foe:
``out_g = derotate(y_g, psi_g)``.

Lock
----

Per input vector the metric looks at the window sums of lane 0. In QPSK it compares the coherent
and incoherent fourth-power sums. ``mag`` is the CORDIC magnitude of ``S`` (1.647 times ``|S|``),
and a polarization is good when

.. code-block:: text

   mag * 2^14 > cfg_lock_thresh * I

so ``cfg_lock_thresh = 16384 * 1.647 * r`` asks for ``|S| / I > r``. With random phases the
ratio is about ``1 / sqrt(2W+1)`` (0.18 for ``W = 15``), and QPSK at 12 dB SNR gives about 0.7.
``r = 0.5`` (``cfg_lock_thresh = 13491``) separates the two.

The fourth-power ratio of 16QAM is only about 0.5 even without noise, so in 16QAM the search
sums are used instead. With ``B_best`` the smallest sum and ``B_opp`` the sum of the test phase
16 steps (``pi/4``) away, a polarization is good when

.. code-block:: text

   B_best * 2^14 < cfg_lock_thresh * B_opp

which asks for ``B_best / B_opp < cfg_lock_thresh / 16384``. Noise gives a ratio near 1, and a
recovered constellation well below 0.5 (``cfg_lock_thresh = 8192``).

A vector is good when both polarizations are.

The same test also flags single vectors while the lock holds. A window whose symbols do not
agree on one phase, because the phase at the input moved by a large part of a quarter turn within
the window, gives a ratio near 1 in either mode, and its estimate can land up to ``pi/4`` away
from the phase of the symbols it serves. Such symbols can be decided wrong in every position
without any pilot leaving its quadrant, so tg_frm cannot see them. Output vector ``n`` is
therefore flagged suspect when centre vector ``n - 1``, ``n`` or ``n + 1`` fails this doubt test.
In 16QAM the doubt test is the lock test itself, and at 17 dB it adds 0.3% to 1.8% of the output
beats to those that tg_frm flags, which makes 2.6% to 6.7% in all (``make top-test NS=8 SEED=1
TEST=<row>`` for the 18 passing rows ``freq_qam16_*``, ``qam16_state_*``, ``qam16_operating_*``
and ``qam16_drawn_*`` at 17 dB).

In QPSK the doubt test asks for three quarters of the lock ratio only,

.. code-block:: text

   mag * 2^14 > L - floor(L / 4)          L = cfg_lock_thresh * I

which is ``|S| / I > 0.375`` at the reset value. A QPSK window between the two ratios still
leaves its estimate far inside the 45-degree decision margin. In a floating-point replay of the
test on tg_cpr's input of the NS = 8 accuracy run ``q_qpsk_m2500`` such windows were 6 to 8
degrees off on average (3.5 degrees in the others), and the lock ratio alone flagged 0.63% of the
vectors.

``cpr_lock`` sets after 8 consecutive good vectors and clears after 8 consecutive vectors that are
not good. It and its counter are cleared by reset and by ``seq_restart``, and they do not move
during the first ``C`` valid vectors afterwards (49 at ``NS = 8``, 47 at ``NS = 128``).

Latency and timing
------------------

All registers but the output registers sit on a clock gated by ``in_valid`` (control registers
also by reset and ``seq_restart``), so the unit advances one stage per valid input vector and
bubbles reappear at the output one cycle later. ``out_valid``, ``out_suspect``, the lock state
and its run counter, and the last stage of the derotation, which drives ``out_x_data`` and
``out_y_data``, are registers on the free-running clock. They only load when the gate would let
the clock through, so they behave exactly as behind the gate, but the clock trees behind the
gates do not delay them at the ports.
Output vector ``n`` is input vector ``n - D`` derotated, with

================= ========= =========================================
Stage             Vectors   Note
================= ========= =========================================
input register    1         also the first stage of the symbol delay line, with
                            a copy in every fourth-power lane
fourth power      4         test rotations and distances in 16QAM
look-ahead        ``V``     4 at NS = 8, 1 at NS = 128
window sum        ``L + 2`` L = 2 at NS = 8, 6 at NS = 128
CORDIC            13        compare tree and alignment in 16QAM
unwrap            ``2 + P`` P = 1 at NS = 8, 3 at NS = 128
derotation        3
================= ========= =========================================

so ``D = 24 + V + L + P``, which is 31 vectors at ``NS = 8`` and 34 at ``NS = 128``. The lock
decision of centre vector ``c`` passes through four more stages (alignment and a two-stage
multiply) and enters the counter on input vector ``c + V + L + 23``. The lock state that flags
output vector ``n`` therefore includes the decisions of centre vectors up to ``n + 1 + P``.

``out_valid`` is ``in_valid`` delayed by one cycle. ``out_suspect`` is the input suspect flag of
the same vector OR not ``cpr_lock`` OR a failed test of centre vector ``n - 1``, ``n`` or
``n + 1`` (see Lock).

Ports
-----

======================== ===== =========================================================
Port                     Dir   Description
======================== ===== =========================================================
``in_*``                 in    rotated symbols from tg_foe
``cfg_mode``             in    0 QPSK (fourth power), 1 16QAM (blind phase search)
``cfg_cpr_window``       in    half window ``W``, 0 to 15
``cfg_lock_thresh``      in    lock ratio, 16-bit unsigned with 14 fractional bits
``seq_restart``          in    level, clears the unwrap and lock state
``out_*``                out   derotated symbols, ``D`` vectors later
``cpr_lock``             out   phase estimate locked
======================== ===== =========================================================

Verification
------------

The unit generator writes QPSK and 16QAM streams with Wiener phase noise of 500 kHz per laser
(two lasers), additive noise and a different constant phase on each polarization, together with
the expected output from a NumPy model of this document. The testbench (``make unit-cpr``)
checks the output bit for bit from the first unwrapped vector on.

=================== =====================================================================
Test                Check
=================== =====================================================================
``ref``             ``W = 10``, 14 dB, 45 degrees between the polarizations: bit-exact,
                    no symbol errors after the best quarter turn, lock held
``wide``            ``W = 15``, 12 dB, a residual frequency of 2e-4 Rs
``narrow``          ``W = 3``, 18 dB
``restart``         ``seq_restart`` in mid-stream, unwrap restarted from zero
``qam``             16QAM, blind phase search, ``W = 12``, 20 dB
``qam17``           16QAM, ``W = 8``, 17 dB, ``cfg_lock_thresh = 13491``: bit-exact, lock held,
                    and per polarization at most 10% and 5 symbol errors more than a
                    double-precision search with the same test phases and window on the same
                    stream
``bubbles``         the ``ref`` stream with 30% bubbles gives identical outputs
``fill``            the ``ref``, ``restart`` and ``qam17`` streams with ``F = 16`` vectors of
                    full-scale noise after reset, or after the restart, give the same
                    outputs from the unwrap start on and the same flags
``lock``            ``W = 0`` with zero and nonzero vectors: runs of 7 good vectors never
                    lock, lock spans of exactly 8 and 24 vectors for 8 good then 8 bad and
                    for 8 good, two runs of 7 bad, then 8 bad
``noise``           Gaussian noise never locks, in both modes
``excursion``       the ``qam17`` stream with 8 Y symbols turned by 45 degrees at vector 600:
                    the lock holds and every output vector with a turned symbol is flagged
=================== =====================================================================

The bound checker asserts the unwrap step bound on every vector, the valid delay, the freeze on
bubbles, flagging while unlocked, that ``seq_restart`` clears the lock and that no vector
before input vector ``F + V`` is unwrapped from the zero state. For the bounds stated
above it asserts, in every window, that each window sum equals the plain sum of its ``2W + 1``
terms and that this sum fits the window width, so the wrap of the running sums never shows
(this holds the distance sums at or below 961). It also asserts that every test rotation stays
within 11,636 before rounding, so that its saturation is never active. A cover point records a
distance at its limit of 31.

Every test passes at ``NS = 8`` with seeds 1 and 2 and at ``NS = 16`` with seed 1. At ``NS = 128``
the unit has been linted with both linters, but not simulated since the blind phase search was
added, because its simulation model takes far longer to build than the test budget allows.
