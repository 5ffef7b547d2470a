tg_frm
======

tg_frm finds the superframe of each polarization, resolves the X/Y swap and the conjugation,
aligns every block to lane 0, removes the quadrant ambiguity that the phase estimator leaves and
hands tg_demap one aligned block per polarization and vector. It looks for the training header
with differential hard decisions, which neither the carrier phase nor the quadrant can disturb.
Each polarization is hunted on its own, with its own lane offset, because the two equalizer
outputs can leave a whole symbol apart (a one-symbol DGD along the X/Y axes keeps both main taps
at the center). Once both headers are found one superframe apart often enough, the frame is
locked and every pilot corrects the quadrant of the data around it.

The framing itself is described in :doc:`/framing`. This page uses
its quadrant numbering ``q = {b1, b0 ^ b1}`` and ``NSYM = NS/2``.

Ports
-----

================== ===== =============== ==================================================
Port               Dir   Width           Meaning
================== ===== =============== ==================================================
in_valid           in    1               input vector present (a bubble otherwise)
in_suspect         in    1               in-band suspect flag of the input vector
in_x_data          in    NSYM x 24       X symbols from tg_cpr, lane 0 oldest
in_y_data          in    NSYM x 24       Y symbols from tg_cpr
cfg_mode           in    1               modulation (not used, the known symbols are QPSK)
cfg_hunt_thresh    in    8               match count for a hit
cfg_lock_hits      in    4               hits needed for lock (0 acts as 1)
cfg_loss_misses    in    4               consecutive misses for loss (0 acts as 1)
seq_hunt_en        in    1               level, hunting and tracking allowed
out_valid          out   1               aligned block present
out_suspect        out   1               block suspect (in-band or slip)
out_header         out   1               block 0 (training header)
out_last           out   1               block 63
out_x_data         out   NSYM x 24       X block, lane 0 is the pilot or header symbol 0
out_y_data         out   NSYM x 24       Y block
out_x_ref          out   NSYM x 2        known X symbols, bits ``[2i +: 2] = {b1, b0}``
out_y_ref          out   NSYM x 2        known Y symbols
frm_lock           out   1               frame locked
slip               out   1               one-cycle pulse with a block that saw a slip
frm_hypothesis     out   2               ``{swap, conj}`` of the current lock
pilot_valid        out   1               pilot lanes below are valid (equal to frm_lock)
pilot_lane_x       out   log2(NSYM)      input lane that holds the X block start
pilot_lane_y       out   log2(NSYM)      input lane that holds the Y block start
================== ===== =============== ==================================================

``out_x_ref`` holds every lane of a header block and lane 0 of a data block. Its other lanes are
zero. The X output always carries the polarization that matched the X seed, so ``out_x_ref``
comes from the X sequence whatever the swap.

Stepping
--------

tg_frm has no feedback loop into the datapath, but all of its registers advance only on a valid
input vector, so its output sequence does not depend on where bubbles fall. In what follows
"vector ``t``" is the ``t``-th valid input vector after reset and "step ``t``" is the clock edge
that takes it in. ``out_valid`` and ``slip`` are set for one cycle after a step and are low in
every other cycle. A free-running slot counter ``slot(t) = t mod 64`` numbers the steps.

The received symbol ``n`` of a polarization is lane ``n mod NSYM`` of vector ``floor(n/NSYM)``.

Header hunt
-----------

Every symbol ``r = I + jQ`` is reduced to its quadrant ``q(r) = {sq, si ^ sq}`` with
``si = (I < 0)`` and ``sq = (Q < 0)``. The differential quadrant is
``d[n] = (q(r[n]) - q(r[n-1])) mod 4``. For seed ``k`` (0 for X, 1 for Y) the known sequence
``K_k`` is the header followed by the pilot of block 1, ``NSYM+1`` symbols, and its differences
are ``h_k[m] = (q(K_k[m]) - q(K_k[m-1])) mod 4`` for ``m = 1..NSYM``.

The hunt compares the first ``L = min(NSYM, 16)`` differences of the header. For vector ``t`` the
hunter of each input polarization computes, for every lane offset ``o = 0..NSYM-1``, seed ``k``
and conjugation ``c``, the count

.. code-block:: text

   C(t, o, k, c) = sum over m = 1..L of [ d[(t-1)*NSYM + o + m] == (c ? -h_k[m] : h_k[m]) mod 4 ]

This tests a header that starts at lane ``o`` of vector ``t-1``. Every symbol it needs lies in
vectors ``t-1`` and ``t``. The largest count is ``L`` (16 at ``NS = 128``, 4 at ``NS = 8``), and
the hunter compares the scaled count ``S = C * NSYM / L`` with the threshold, so that
``cfg_hunt_thresh`` keeps its meaning of matches out of ``NSYM`` at every size. For example, the
default of 56 at ``NS = 128`` asks for 14 of the 16 differences. After reset the hunter takes the
symbols before the first vector as quadrant 0.

Up to ``NS = 32`` the hunt length is the whole header and the last difference reaches the pilot
of block 1. The pilot term matters at small sizes, where it is a quarter of the count at
``NS = 8``.

The triple ``(o, k, c)`` is a hit when ``S >= cfg_hunt_thresh``. For each ``(o, k)`` the hunter
forms a two-bit conjugation mask ``M(o, k) = {hit(c=1), hit(c=0)}``. Conjugation is kept as a
mask until the pair is checked, because a header can also match its own conjugate below the
full count. For example, the X header at ``NS = 8`` differs from its conjugate in one of its four
differences.

Hunt table
~~~~~~~~~~

Each polarization keeps a table of 64 entries, one per slot, with fields ``o``, ``k``, a
conjugation mask ``cm`` and a count ``n`` (0 to 15, 0 means empty). While the frame is not
locked, the decision of vector ``t`` updates the entry ``E`` at ``slot(t)`` as follows.

Let ``B`` be the highest scaled count ``S(t, o, k, c)`` among the hits of vector ``t``, and let
the best pair be the first ``(o, k)`` in the order ``(0,0), (0,1), (1,0), (1,1), ...`` (offset
first, then seed) that has a hit with ``S = B``. Offset 0 of vector ``t`` is the neighbor one
symbol after offset ``NSYM-1`` of vector ``t-1``, so let ``B'`` be the highest ``S(t-1, NSYM-1,
k, c)`` among the hits of vector ``t-1`` at that offset. The best hit is void when ``B'`` exists
and ``B' > B``. The vector before the first one has a window of zero differences, as above.
The entry's own count ``S_E`` is the highest ``S(t, E.o, E.k, c)`` over the conjugations ``c``
set in ``M(E.o, E.k) & E.cm``.

#. If ``E.n > 0``, the best hit is not void, ``M(E.o, E.k) & E.cm`` is not zero and
   ``S_E = B``, the same header was seen one superframe ago and nothing near it matches
   better. ``E.cm`` becomes ``E.cm & M(E.o, E.k)`` and ``E.n`` grows by one (saturating at 15).
#. Otherwise, if vector ``t`` has a hit and the best hit is not void, the best pair replaces the
   entry with its mask and ``n = 1``.
#. Otherwise ``E.n`` becomes 0.

At ``cfg_hunt_thresh = NSYM`` every hit has ``S = NSYM``, so no best hit is void, the best pair
is the first hit in lane order and rule 1 reduces to a repeated hit. With a lower threshold the
neighbors of a header score below the header itself. A neighbor in the same vector never wins,
and one that tied with the header once (its random symbol happened to match) is replaced when
the header scores higher in a later superframe. The neighbor one symbol after a header in lane
``NSYM-1`` falls in the next vector, and there the header's own count ``B'`` voids it.

For example, at ``NS = 8`` with ``cfg_hunt_thresh = 3`` and the X header in lane 2 of vector
``t-1``, offset 2 scores 4, and offset 0, two symbols early, scores 3 in about one superframe of
16, when the data symbols before the header happen to fit. Offset 2 wins, because it scores
higher.

The tables are cleared (every ``n`` set to 0) by reset, while ``seq_hunt_en`` is low and on frame
loss. They are not updated while the frame is locked.

Lock
~~~~

Let ``LH = max(cfg_lock_hits, 1)``. After the table update of vector ``t`` the lock logic looks at
the updated entries ``X0``, ``Y0`` of ``slot(t)`` and the stored entries ``X1``, ``Y1`` of
``slot(t) - 1``. Two entries form a pair when both have ``n >= LH``, their seeds differ and their
masks share a bit. The pairs are tried in this order, and the first one that qualifies locks the
frame:

========== ========= ========= ============================
Pair       ``e_x``   ``e_y``   Meaning
========== ========= ========= ============================
X0, Y0     0         0         headers in the same vector
X0, Y1     0         1         Y header one vector earlier
X1, Y0     1         0         X header one vector earlier
========== ========= ========= ============================

The lock stores the offsets ``o_x``, ``o_y`` of the pair, ``swap = k`` of the X entry,
``conj = 0`` if bit 0 of the shared mask is set and 1 otherwise, the extra delays ``e_x``, ``e_y``
and the reference slot ``s_a = slot(t)``.

========== ==================================================================
Hypothesis Found
========== ==================================================================
straight   input X matches seed X, input Y matches seed Y (``swap = 0``)
swapped    input X matches seed Y (``swap = 1``)
plain      differences match ``h_k`` (``conj = 0``)
conjugated differences match ``-h_k`` (``conj = 1``)
========== ==================================================================

In lock each input polarization ``P`` checks its own header at slot ``s_a - e_P``: the check is a
hit when ``S(t, o_P, k_P, conj) >= cfg_hunt_thresh``, with ``k_x = swap`` and ``k_y = 1 - swap``.
A miss adds one to the miss counter of ``P`` and a hit clears it. When either counter reaches
``max(cfg_loss_misses, 1)`` the frame is lost: ``frm_lock`` falls, the counters and the tables are
cleared and the hunt starts again. ``seq_hunt_en`` low clears the lock state, ``frm_hypothesis``
and the pilot lanes included, and keeps the tables empty.

The hunt runs as a pipeline, so the decision of vector ``t`` is taken at step ``t+D`` with
``D = 3 + log2(4 NSYM)`` (7 at ``NS = 8``, 8 at ``NS = 16``, 11 at ``NS = 128``). The counts
are ready after step ``t+2`` and the best hit takes one step per level of a compare tree over the
``4 NSYM`` triples. ``frm_lock`` rises in the cycle after step ``t+D`` when vector ``t`` completes
the lock, and it falls in the cycle after the step that decides the last miss. No decision is
taken in the first ``D`` steps after reset.

A neighbor of a header hits when its known symbols and the data next to the header together
reach the threshold. Such a hit depends on the data, so it rarely repeats one superframe later,
and the best-count rule keeps a neighbor out of the table whenever the header scores higher. The
one exception is the neighbor one symbol before a header in lane 0, which lies in the slot before
the header's own and is decided first, with no count of the header to compare. If its known
symbols alone reached the threshold it would repeat in every superframe and could pair with the
other polarization's header one slot later (``X1, Y0`` or ``X0, Y1``). The pair of the two real
headers in the same slot is tried first, but when the headers are not in the same vector such a
pair would lock one polarization one symbol early. Its header checks would then keep passing, so
the frame would stay locked while lane 0 of every block holds a data symbol.

The seeds of the framing specification keep these neighbors weak. At ``NS = 8`` an offset one
symbol from either header scores at most 2 of 4 whatever the data, and offsets two or three
symbols away score at most 3, with a probability of at most 1/16 per superframe and hypothesis.
At ``cfg_hunt_thresh = NSYM``, the register default at ``NS = 8``, the only offset up to one block
from a header that can hit is the one that starts at pilot 1 of X, which matches the conjugated X
header or the Y header with a probability of 1/64 per superframe. Such hits rarely repeat from
one superframe to the next, so ``cfg_lock_hits`` of 2 or more makes a lock on them rare. At
``NS = 128`` the first 16 differences of either header agree with no other alignment
of the known sequences, or with the conjugate of either header, in more than 10 places. A
neighboring offset that overlaps the header in part then needs the random symbols to make up the
rest. Summed over the offsets up to 16 symbols from either header, both seeds and both
conjugations, that happens at the default threshold on about 6 in 1,000,000 superframes.

Alignment
---------

The later of the two header slots is the reference slot ``s_a``. If ``(s_y - s_x) mod 64 = 1`` it
is ``s_y`` and input X is delayed by one extra vector (``e_x = 1``). If it is 63, it is ``s_x`` and
``e_y = 1``. If it is 0, neither is delayed. At step ``t`` the aligner builds, for each input
polarization ``P``, the block whose lane ``i`` is received symbol ``(t - 1 - e_P)*NSYM + o_P + i``.
The block index is ``j(t) = (slot(t) - s_a) mod 64``, so block 0 is the header of both
polarizations. The aligner uses the lock state left by the previous step, and vector ``t`` is
the newest vector it needs for the later polarization.

The output X block is the aligned input polarization with ``k = 0`` and the output Y block the
one with ``k = 1``. If ``conj = 1`` both have Q negated. Negation here and in the rotations below
saturates, so -2048 becomes +2047.

``pilot_lane_x = o_x`` and ``pilot_lane_y = o_y`` refer to the input polarizations of tg_frm (and
so of tg_foe, which has no swap). Every input vector holds exactly one block start per
polarization, at that lane. ``pilot_valid`` equals ``frm_lock``.

Quadrant correction and slips
-----------------------------

Lane 0 of aligned block ``j`` is a known symbol ``R_j`` (header symbol 0 for ``j = 0``, the pilot
of block ``j`` otherwise). Its quadrant offset is ``u_j = (q(lane 0) - q(R_j)) mod 4`` per output
polarization. A block is rotated by its own offset ``u`` with ``r * j^(-u)``:

==== ===================
u    rotated (I, Q)
==== ===================
0    ``(I, Q)``
1    ``(Q, -I)``
2    ``(-I, -Q)``
3    ``(-Q, I)``
==== ===================

A single pilot is not enough evidence for the quadrant of the data behind it. A 16QAM pilot sent
at the inner points (``±a``) is moved into the next quadrant by noise alone about once in 650
pilots at 17 dB SNR, and two neighboring pilots that agree on a wrong quadrant would turn correct
data by a quarter without a flag. So a data block leaves unflagged only when three pilots in a
row agree on its quadrant: its own, the one that closes it and one more on either side. The
known lane-0 symbols of all blocks form one sequence per polarization, the header's symbol 0
included, so the first data block looks back at the header and the last one looks ahead through
the header into pilot 1 of the next superframe.

For data block ``j`` (1 to 63) each output polarization takes four offsets in block order:
``a = u_(j-1)``, ``b = u_j``, ``c = u_(j+1)`` and ``d = u_(j+2)``. Across a superframe boundary
``u_64`` is the offset of the next header's symbol 0 and ``u_65`` that of the next pilot 1, and
``u_0`` is that of this superframe's header symbol 0. Per polarization

.. code-block:: text

   clean = (b == c) && (a == b || d == b)
   slip  = (a == b) && (b != c) && (c == d)

The block leaves rotated by ``b``. It is flagged (``out_suspect``) when either polarization is not
clean, and ``slip`` pulses when either polarization has a slip. A slip therefore needs the old
quadrant on two pilots and the new one on the next two. A header block (``j = 0``) leaves rotated
by ``u_0`` and is never flagged or counted by this rule, since it holds no data.

These are the usual cases, with the offsets ``u`` of one polarization around block ``k``:

=================================== ================================== =============================
Event                               Offsets from ``u_(k-1)``           Outcome
=================================== ================================== =============================
quarter-turn step inside block k    ``0 0 1 1 1``                      block k flagged, one slip,
                                                                       block k+1 clean and rotated
                                                                       by 1
pilot k wrong                       ``0 1 0 0 0``                      blocks k-1 and k flagged,
                                                                       no slip
pilots k and k+1 wrong alike        ``0 1 1 0 0``                      blocks k-1, k and k+1
                                                                       flagged, two slips
step inside a header                header ``0``, pilot 1 ``1``        nothing flagged, no slip
step inside block 63                ``u_63 = 0``, ``u_64 = 1``, ``1``  block 63 flagged, one slip
=================================== ================================== =============================

A quarter-turn step is thus corrected on the next block, within 128 symbols at ``NS = 128``,
and only the block that holds it is flagged. The last data block of a superframe is closed by
the next header's symbol 0, which is a known QPSK symbol.

The in-band suspect of an aligned block is the OR of ``in_suspect`` of vectors ``t``, ``t-1`` and
``t-2``, which covers every vector that either polarization drew from. ``out_suspect`` is that flag
OR the quadrant flag above.

Pilot noise
~~~~~~~~~~~

With independent pilot errors the rule gives the rates below. In 16QAM the known symbols are
the inner points at level ``a`` (framing specification). The noise per component has the deviation ``sigma = a sqrt(10 / (2 SNR))``,
so a component crosses its axis with probability ``e = Q(a / sigma)``, and a pilot is decided a
quarter turn off either way with probability ``e`` each. At 17 dB, ``sigma = 0.316 a`` and
``e = 7.7e-4``. At the QPSK level ``A``, ``e`` is below 1e-11.

=========================================== ======================= =====================
Figure (per polarization)                   Formula                 16QAM, 17 dB
=========================================== ======================= =====================
flagged blocks from lone wrong pilots       ``4 e`` per block       3.1e-3
false slips (two wrong pilots in a row)     ``4 e^2`` per block     2.4e-6, or 3.0e-4 per
                                                                    superframe for both
                                                                    polarizations
unflagged block a quadrant off              ``4 e^3`` per block     1.8e-9, or 2.3e-7 per
                                                                    superframe for both
                                                                    polarizations
=========================================== ======================= =====================

For comparison, a rule that trusts the two pilots around a block alone leaves ``2 e^2`` of the
blocks (1.5e-4 per superframe) unflagged a quadrant off, and counts every wrong pilot as two
slips. In QPSK the pilots are at the data level, and at 12 dB ``e`` is below 4e-5.

The measured rates are higher, because pilot errors are not independent. At ``NS = 8`` the
pilots are four symbols apart, so one phase excursion of tg_cpr can turn two of them, and the
design runs about 0.6 dB below the reference chain in these channels. We replayed the rule on
tg_cpr's output of the five 17 dB 16QAM channels at 0, ±2.5 and ±5 GHz (``make top-test NS=8
SEED=1 TEST=freq_qam16_<offset> ARGS=+dump``, then ``python3 dv/units/frm/slips_top.py`` on the
run folder, from cycle 16,000). It counts a slip as false when the majority quadrant of the
five known symbols on either side of it is the same. The design's own slip counter (``CNT_SLIP``,
from one superframe after lock) read 20, 17, 37, 25 and 6 in the same runs.

==================== ============= ======== ============= ===========================
Channel              Superframes   Slips    False slips   Unflagged blocks a quadrant
                                                          off (polarizations)
==================== ============= ======== ============= ===========================
``freq_qam16_m5000``   686         18       2             0
``freq_qam16_m2500``   686         17       0             0
``freq_qam16_0``       686         37       3             0
``freq_qam16_p2500``   686         23       2             0
``freq_qam16_p5000``   686         6        0             0
==================== ============= ======== ============= ===========================

That is 7 false slips in 3,430 superframes, 2.0e-3 per superframe against the 3.0e-4 computed
above, and no unflagged block a quadrant off. Replayed with the two known symbols around each
block alone (``--pairs``), the same runs count 2,744 slips, of which 2,621 are false, and leave
one block-polarization unflagged a quadrant off (in ``freq_qam16_0``).

The design's ``slip`` count over a run must not exceed the suspect blocks of the double-precision
reference chain over the same number of superframes (the model counts, per polarization, every
block whose pilot and closing symbol differ) by more than three standard deviations of a Poisson
count, ``3 sqrt(n)``, plus three. No unflagged data block may be decided a quadrant off.

Output
------

Block ``j`` aligned at step ``t`` is held at steps ``t+1`` and ``t+2`` and leaves in the cycle
after step ``t+3``, once the blocks aligned at ``t+1`` and ``t+2`` have given ``c`` and ``d``. Output
starts with a header block (``out_header = 1``) aligned at least one step after lock, so the first
block leaves between 4 and 67 steps after ``frm_lock`` rises. After that every
block leaves in order: 64 per superframe, the 63 data blocks each carrying ``NSYM-1`` data
symbols in lanes 1 to ``NSYM-1``, and ``out_last`` on block 63. Nothing leaves while the frame
is not locked. A block leaves only if it and the two blocks aligned after it were aligned under
lock, so output stops with the first block aligned after loss and the two held blocks are not
sent either.

================== ==============================================
Output             Value for block ``j``
================== ==============================================
out_header         ``j == 0``
out_last           ``j == 63``
out_x_ref lane 0   ``{b1, b0}`` of header symbol 0 or pilot ``j``
out_x_ref others   header symbol ``i`` for ``j == 0``, else 0
================== ==============================================


Latency
-------

=================================================== =========================
Path                                                Steps
=================================================== =========================
vector ``t`` to its hunt decision                   ``3 + log2(4 NSYM)``
vector ``t`` (newest of block ``t``) to the output  3 (out in the cycle after step ``t+3``)
``frm_lock`` to the first output block              4 to 67
first vector after reset to the first hunt decision  ``3 + log2(4 NSYM)``
=================================================== =========================

Implementation
--------------

======================= ==============================================================
Module                  Job
======================= ==============================================================
tg_frm                  slot counter, swap and conjugation
tg_frm_align            lane rotator of one polarization
tg_frm_lfsr             known header and pilot symbols of one seed (constants)
tg_frm_hunt             differential counts and hit masks of one polarization
tg_frm_table            hunt table of one polarization
tg_frm_lock             pair check, lock state and loss counting
tg_frm_pilot            two hold stages, quadrant offsets, rotation, flags and slips
======================= ==============================================================

The hunter decodes every position of its two-vector window once into a one-hot quadrant, which
all offsets and hypotheses share, so a comparison with a known difference is the selection of
one bit. Each count is then a population count of ``L`` selected bits, split into two halves
whose partial sums are registered and added with the scaling and the threshold compare in the
next stage. Per polarization and vector the hunt takes ``4 NSYM L`` selected bits into
``4 NSYM`` counts (4,096 bits in 256 counts at ``NS = 128``), so it grows linearly with ``NS``.
The full-length hunt it replaces took ``4 NSYM^2`` two-bit compares (16,384 at ``NS = 128``).

The tables are flops (64 x 13 bits per polarization at ``NS = 128``). Each table reads the entry
of the next slot into registers one step ahead and keeps the updated entry of the slot it
leaves as the entry before. The decision then starts from flops and not from two 64-way reads of
the table. A step writes only the slot it leaves, so the entry read ahead is never stale, and a
clear empties the registered copies with the table.

Each lane rotator moves the block start from lane ``o_P`` of its two-vector window to lane 0 in
``log2(NSYM)`` stages of 2:1 lane multiplexers, stage ``s`` shifting by ``2^s`` lanes when bit
``s`` of the offset is set. That is 6 multiplexer levels and ``2 NSYM x 24 x log2(NSYM)`` bits of
multiplexer at ``NS = 128``, with no register inside, followed by the swap and the saturating
negation of the conjugation in the same cycle. Both polarizations use the same rotator module
with the same parameters.

The best hit is a tree of ``log2(4 NSYM)`` registered levels of 2:1 picks, one magnitude compare
of two unscaled counts per level, where the left child wins a tie. The unscaled count orders the
hits like ``S``, because the scale is a constant shift. The hit masks travel alongside the tree.
The count ``B'`` is the level-2 node of offset ``NSYM-1``, delayed by one vector, and the root
compares it with both of its children in parallel, so the root stage keeps one compare in depth.
Rule 1 needs the entry's own counts at the decision, so each table reads the entry of the slot
``log2(4 NSYM)`` steps ahead, selects its two counts from the registered counts and delays them
with the tree. No decision writes that slot in between.

Every variable index stays inside its vector. The known lane-0 symbol of block ``j`` is read
from a 64-entry table (the header symbol, then the 63 pilots) with the 6-bit block index.

Verification
------------

The unit testbench (``make unit-frm NS=8``) replays cases that ``dv/units/frm/gen.py`` builds from
the framing reference: transmitted superframes, a channel with swap, conjugation, quadrant
rotation, whole-symbol delays, quarter-turn steps, noise and bubbles, and a step model of this
page. Every step is compared with the model (lock, hypothesis, pilot lanes, every output field),
and each output sequence is also checked against the transmitted symbols, so a model that shares
a mistake with the RTL still fails.

===================== ===========================================================================
Case                  What it covers
===================== ===========================================================================
offset_0..3           hunt and alignment at every lane offset (NS = 8), random quadrants
hyp_swap*_conj*       the four hypotheses, X/Y swapped with Q inverted included
xy_apart_*            X and Y one symbol apart, either one later, and across the lane wrap
lock_hits_6           lock after exactly six hits
loss_misses           three corrupted headers, loss after two consecutive misses, relock
step_ordinary         quarter-turn step inside a data block
step_last_block       step in the last data block before a header
step_header           step inside the header
pilot_lone            one wrong pilot and one wrong header symbol 0, flagged with no slip
pilot_pair            two wrong known symbols in a row, inside a superframe and across a header
bubbles               random bubbles with noise, bubble independence
bubble_on_header      bubbles right at the header vectors
suspect_hunt_off      in-band suspect flags and a short drop of ``seq_hunt_en``
best_lane_1..         header in lanes 1 to ``NSYM-1`` at ``cfg_hunt_thresh = NSYM-1``, lock lane
                      and alignment
===================== ===========================================================================

The bound checker ``tg_frm_checker`` asserts 63 data blocks between headers with ``out_last`` on
the last one, no output on a bubble, slips only on flagged data blocks and a stable hypothesis
while locked. ``tg_frm_hunt_checker`` asserts that no partial count of the hunt exceeds ``L/2``,
so no count exceeds ``L``, and that the best pair of the tree is the one a plain search over the
delayed counts finds, void rule included. The cases pass at ``NS = 8`` on seed 1 and at
``NS = 16`` on seed 2. The cases before ``best_lane`` also passed at both sizes on seeds 1 to 6
before the best-count rule. Before
the three-symbol quadrant rule they also passed on seed 1 at ``NS = 64``, the smallest size at
which the hunt covers only part of the header, and at ``NS = 128`` (six sampled offsets at both),
and those two sizes have not been run since. A run at ``NS = 128`` builds a full-size unit, so it
is not part of the regular runs.

The slip and quadrant figures of a top-level run are checked by the top-level scoreboard, which
fails a run on any unflagged data block that it finds a quadrant off. It counts a block of one
polarization when at least three quarters of its data symbols decide exactly as the sent symbols
turned by one, two or three quarters.
