tg_frm
======

tg_frm finds the superframe of each polarization, resolves the X/Y swap and the conjugation,
aligns every block to lane 0, removes the quadrant ambiguity that the phase estimator leaves and
hands tg_demap one aligned block per polarization and vector. It looks for the training header
with differential hard decisions, which neither the carrier phase nor the quadrant can disturb.
Each polarization is hunted on its own, with its own lane offset, because the two equalizer
outputs can leave a whole symbol apart (a one-symbol DGD along the X/Y axes keeps both main taps
at the center). Once both headers are found one superframe apart often enough, the frame is
locked and every pilot corrects the quadrant of the data around it. The pilots also show when the
alignment is gone (the sent stream jumped, or the clock slipped symbols), long before the next
header checks do, and then every block is flagged and the frame is lost.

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
zero. Lane 0 of a data block is the pilot as it should look after the block's rotation, which
differs from the known pilot where the neighbors find the pilot itself a quadrant off (see
Output). The X output always carries the polarization that matched the X seed, so ``out_x_ref``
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
of block 1. The pilot term matters at small sizes: at ``NS = 8`` the X header is four equal
symbols and pilot 1 is equal to them too, and without it the header would match one symbol late
in every superframe.

The hunt also checks the pilot before the header, pilot 63 of the previous superframe, which
lies at the same lane one vector earlier. With ``g_k = (q(header symbol 0) - q(pilot 63)) mod 4``
for seed ``k``, the pilot term is

.. code-block:: text

   V(t, o, k, c) = [ (q(r[(t-1)*NSYM + o]) - q(r[(t-2)*NSYM + o])) mod 4 == (c ? -g_k : g_k) mod 4 ]

The triple ``(o, k, c)`` is a hit when ``S >= cfg_hunt_thresh`` and ``V = 1``. The pilot term
tells the header from its neighbors where the differences alone repeat. At ``NS = 8`` the X
header and pilot 1 are five equal symbols, so a data symbol of the same quadrant just before the
header, or just after pilot 1, extends the run, and both neighbors then match all four
differences. The data symbols one vector before such a neighbor are random, so its pilot term
holds on one superframe in four, while the header's own holds in every one.

For each ``(o, k)`` the hunter forms a two-bit conjugation mask ``M(o, k) = {hit(c=1), hit(c=0)}``. Conjugation is kept as a
mask until the pair is checked, because a header can be its own conjugate (again the X header at
``NS = 8``).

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

For example, at ``NS = 8`` with ``cfg_hunt_thresh = 3`` and the X header in lane 1 of vector
``t-1``, offset 1 scores 4 and offset 0, one symbol early, scores 3 or 4 and is a hit only when
its pilot term happens to hold. Offset 1 wins unless both score 4, and the next superframe
replaces offset 0 with offset 1 when they differ.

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

tg_seq reads ``conj`` with ``frm_lock``. A conjugated frame means that tg_cdc worked on the wrong
sign of the CD, so the sequencer moves the conjugation to tg_ingress and starts cold, and a link
normally tracks with ``conj = 0`` (tg_seq, Hypotheses).

In lock each input polarization ``P`` checks its own header at slot ``s_a - e_P``: the check holds
when ``(o_P, k_P, conj)`` is a hit or a near hit of vector ``t``, with ``k_x = swap`` and
``k_y = 1 - swap``. A near hit looks at the ``L + 1`` terms of the triple in order, the pilot term
``V`` and the ``L`` differences, and has at most one of them missed, or exactly two that are
neighbors, as one known symbol decided a quadrant off leaves them.
A miss adds one to the miss counter of ``P`` and a hit clears it. When either counter reaches
``max(cfg_loss_misses, 1)`` the frame is lost: ``frm_lock`` falls, the counters and the tables are
cleared and the hunt starts again. The frame is lost in the same way at any step at which the
alignment check (Quadrant correction and slips) finds the alignment gone. ``seq_hunt_en`` low
clears the lock state, ``frm_hypothesis`` and the pilot lanes included, and keeps the tables
empty.

The near hit matters at small sizes. At ``NS = 8`` a hit needs all five terms, six known QPSK
symbols on the inner ring of 16QAM, and in ``tr_pol_qam16_lin0_pdl3`` (17 dB, 3 dB of PDL) the
check of Y missed on 20% of the superframes, so four misses in a row dropped a good frame about
once in 800 superframes. With the near hit a check misses only when two known symbols are wrong,
or two terms apart. A replay of the check on tg_cpr's output of that run (``python3
dv/units/frm/slips_top.py RUN`` on a run made with ``ARGS=+dump``) puts that at 4.3% of Y's
superframes and 0.4% of X's, with at most three misses in a row, against 20% and 4.4% for a hit. A
misaligned frame has random terms and passes a near hit with probability ``(1 + 5 * 3 + 4 * 9) /
4^5 = 5.1%`` at ``NS = 8`` against ``1 / 4^5`` for a hit, so the header checks still drop it after
``cfg_loss_misses`` superframes in most cases, and the alignment check below drops it earlier.
At ``NS = 128`` the near hit adds almost nothing to the threshold of 14 of 16 differences.

The hunt runs as a pipeline, so the decision of vector ``t`` is taken at step ``t+D`` with
``D = 3 + log2(4 NSYM)`` (7 at ``NS = 8``, 8 at ``NS = 16``, 11 at ``NS = 128``). The counts
are ready after step ``t+2`` and the best hit takes one step per level of a compare tree over the
``4 NSYM`` triples. ``frm_lock`` rises in the cycle after step ``t+D`` when vector ``t`` completes
the lock, and it falls in the cycle after the step that decides the last miss. No decision is
taken in the first ``D`` steps after reset.

At ``NS = 8`` the X header is four equal symbols, followed by a pilot of the same quadrant, so a
data symbol of that quadrant just before it also matches the differences one symbol early, and
one just after pilot 1 matches them one symbol late. The pilot term keeps these neighbors out of
most superframes. A payload whose last X data symbol of block 63 has the header's quadrant in
every superframe makes the early neighbor match the differences every time, and its pilot term
still holds on only one superframe in four. When it holds, the neighbor ties with the header and
the lower offset wins, so with ``cfg_lock_hits = 3`` it takes a table entry on one acquisition in
64 or so. The header itself keeps its entry once it has it. Both neighbors of a header are alike
here (the late one needs a data symbol with pilot 1's quadrant just after it), so no order of the
tie prefers the header, and the hunt is not made to. Should the frame lock on a neighbor, lane 0
of its blocks holds data symbols while the pilots sit one lane away, and the alignment check
flags every block and drops the lock (Alignment check). The header checks in lock would not drop
it, because the near hit takes the one term, the pilot term, that such a neighbor misses.

With one mismatch allowed, both neighbors of the X header match the differences on every
superframe and the Y header's neighbors on a quarter of them. The best-count rule of the hunt
table keeps these neighbors out of the table, so a header locks at its own lane. The one
exception is the neighbor one symbol before a header in lane 0, which lies in the slot before the
header's own and is decided first, with no count of the header to compare. When its pilot term
holds, it can pair with the other polarization's header one slot later (``X1, Y0`` or ``X0, Y1``).
The pair of the two real headers in the same slot is tried first, so the frame still locks
correctly when both headers are in lane 0 of the same vector. When they are not, a threshold
below ``NSYM`` can lock one polarization one symbol early, and its blocks are then flagged until
the header checks drop the lock as above. At ``NS = 128`` the first 16 differences of either header
match no other alignment of the known sequences, or the conjugate of the other header, in more
than 12 places. A neighboring offset that overlaps the header in part then needs the random
symbols to make up the rest, and at the default threshold that happens on about 3 in 100,000
superframes. Such a hit does not repeat, so the table does not keep it.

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
data by a quarter without a flag. Nor does a pilot show where a slip of tg_cpr falls among the
symbols. tg_cpr's window reaches up to 15 symbols to either side, so its own slip can take
several symbols, and a pilot in the middle of it can already show the new quadrant while the data
beside it are still turning, or the reverse. At ``NS = 8`` the window spans two blocks to either
side, and a fast phase ramp at tg_cpr's input can turn the data of a block while the next two
pilots still show the old quadrant. So a data block leaves unflagged only when five pilots in a
row agree on its quadrant: the one before it, its own, the one that closes it and the two after
that. Every data block within one pilot after a quadrant change, or two pilots before it, is
flagged.

Nor is a pilot evidence that the frame is still aligned. When the sent stream jumps by a number
of symbols that is not a multiple of the superframe (a protection switch, or a clock step that
slips symbols), lane 0 of every later block holds a data symbol or the wrong pilot, and its
offset is random. Four random offsets agree often enough (one block in 64) that the rule
above would let such blocks through. A block whose own pilot still precedes the jump is the
hardest case, because its offset is right and only the pilots after it are random. So each block
also waits for the offsets of the four blocks after it, of which the first three must agree with
its own, and the pairs of neighboring offsets over the last eight blocks must mostly agree.

The known lane-0 symbols of all blocks form one sequence per polarization, the header's symbol 0
included, so the first data block looks back at the header and the last ones look ahead through
the header into the pilots of the next superframe.

For data block ``j`` (1 to 63) each output polarization takes six offsets in block order, ``a``
to ``f`` for ``u_(j-1)`` to ``u_(j+4)``. Across a superframe boundary ``u_64`` is the offset of
the next header's symbol 0 and ``u_65`` to ``u_67`` those of the next pilots 1 to 3, and ``u_0``
is that of this superframe's header symbol 0. Per polarization

.. code-block:: text

   clean = (a == b) && (b == c) && (c == d) && (d == e)
   moved = (c != d) || (d != e) || (e != f)
   slip  = (a == b) && (b != c) && (c == d)

The block leaves rotated by ``b``. It is flagged (``out_suspect``) when either polarization is not
clean, when both polarizations have moved, or when the alignment check below does not trust the
frame. ``slip`` pulses when either polarization has a slip. A slip therefore needs the old
quadrant on two pilots and the new one on the next two. A header block (``j = 0``) leaves rotated
by ``u_0`` and is never flagged or counted by this rule, since it holds no data.

Alignment check
~~~~~~~~~~~~~~~

Each polarization keeps the last eight pairs of neighboring offsets, from ``(u_(j-4), u_(j-3))``
to ``(u_(j+3), u_(j+4))`` for the leaving block ``j``. A pair agrees when its offsets are equal
and differs when they are not. A pair counts only when both of its blocks were aligned under the
present lock, so the pairs restart empty (neither agreeing nor differing) with every lock.

The same eight pairs are also kept for the symbol one lane later and the symbol one lane earlier.
For block ``j`` these are ``v_j = (q(lane 1) - q(R_j)) mod 4`` and ``w_j = (q(s) - q(R_j)) mod 4``,
where ``s`` is the last lane of block ``j-1`` as aligned one step before. A lock one symbol early
puts every pilot in lane 1, and a lock one symbol late puts it in the last lane of the block
before, so under such a lock ``v`` or ``w`` agrees on every pair while ``u`` reads data symbols.
With ``A_u``, ``A_v`` and ``A_w`` the agreeing pairs and ``D_u`` the differing pairs of ``u`` in
one polarization, and ``N`` set when ``A_v = 8`` or ``A_w = 8``, that polarization

* trusts the frame for block ``j`` when ``A_u = 8``, or when ``A_u >= 6`` and ``N`` is not set,
* shows a shifted lock when ``D_u >= 6`` and ``N`` is set.

The frame is trusted for block ``j`` when both polarizations trust it. At any step in lock at
which at least 6 of the 8 pairs of ``u`` differ in both polarizations, or either polarization
shows a shifted lock, the frame is lost, as on a header miss. The check runs with the step that
releases block ``j``, so the blocks already aligned are not sent and the last blocks sent are
flagged. A jump of the stream or a slip of the clock moves both polarizations. A source loss
moves Y alone, and its blocks are flagged while the frame stays locked, because tg_srcmon detects
it and the sequencer restarts the Y filters only. Its noise shows a shifted lock in about 2e-5 of
the blocks, so a long loss can drop the frame as well.

The neighbor lanes matter where the hunt can take a neighbor of the header (see Lock). Lane 0
then holds data, and data whose offsets repeat for five blocks and agree on six of eight pairs
would pass the rule on about one block in 1,000 if the check looked at ``u`` alone. With the
neighbor lanes such a block needs all eight pairs of its data to agree (one block in 65,536) or
its pilots, now one lane away, to disagree somewhere, and the pilots drop the lock as soon as
eight pairs of them have been seen, usually about ten blocks after the lock. On an aligned frame
the neighbor lanes hold random data, and they cost nothing while lane 0 agrees on all eight
pairs, so a clean channel keeps every block. Only a block that already lost a pair to a wrong
pilot is also flagged when a neighbor lane agrees in full, on one such block in 32,768.
A payload whose symbols next to the pilots repeat them for nine blocks in a row cannot be told
from a lock one symbol off by the pilots, and its blocks leave as lane 0 decides them.

A frame that was aligned has about one pair in 300 differing at 17 dB in 16QAM (two for each
wrong pilot). A misaligned one has three pairs in four differing, so a jump drops the lock on
average seven blocks later and within two superframes, while the blocks in between are flagged.
After a lock the data blocks are flagged until six pairs agree, which costs the first data block
at most, when the header is the first block aligned under the lock.

These are the usual cases, with the offsets ``u`` of one polarization around block ``k``:

=================================== ================================== =============================
Event                               Offsets from ``u_(k-1)``           Outcome
=================================== ================================== =============================
quarter-turn step inside block k    ``0 0 1 1 1``                      blocks k-2 to k+1 flagged,
                                                                       one slip, block k+2 clean
                                                                       and rotated by 1
pilot k wrong                       ``0 1 0 0 0``                      blocks k-3 to k+1 flagged,
                                                                       no slip
pilots k and k+1 wrong alike        ``0 1 1 0 0``                      blocks k-3 to k+2 flagged,
                                                                       two slips
step inside a header                header ``0``, pilot 1 ``1``        blocks 62 and 63 before the
                                                                       header and block 1 flagged,
                                                                       no slip
step inside block 63                ``u_63 = 0``, ``u_64 = 1``, ``1``  blocks 61 to 63 flagged,
                                                                       one slip
stream jump inside block k          ``0 0`` then random                block k and every later block
                                                                       flagged, frame lost
=================================== ================================== =============================

A quarter-turn step is thus corrected two blocks on, within 128 symbols at ``NS = 128``, and
only the block that holds it, the block after it and the two blocks before it are flagged. The last data block of a superframe is closed by
the next header's symbol 0, which is a known QPSK symbol.

After a jump, block ``k`` and the blocks that leave before the lock falls are flagged unless the
random offsets happen to pass every test. For block ``k`` with its own pilot before the jump,
each polarization passes when ``c = d = e = b`` (4 of the 256 random patterns, 3 of them with
``f`` moved), and both pass without both having moved with probability
``(4^2 - 3^2) / 4^8 = 1.1e-4``. The later blocks add about as much again, so about 2e-4 of the
jumps leave one unflagged block with wrong data. The figure holds at every ``NS``, and also for a
jump by a multiple of ``NSYM``, whose lane 0 holds the pilots of other blocks.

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
flagged blocks from lone wrong pilots       ``10 e`` per block      7.7e-3
false slips (two wrong pilots in a row)     ``4 e^2`` per block     2.4e-6, or 3.0e-4 per
                                                                    superframe for both
                                                                    polarizations
unflagged block a quadrant off              ``2 e^5`` per block     5.4e-16, or 6.8e-14
                                                                    per superframe for both
                                                                    polarizations
blocks flagged by the alignment check       ``36 (2 e)^2`` per      8.5e-5
(two wrong pilots among nine)               block, at most
false frame loss (three wrong pilots among  ``(84 (2 e)^3)^2``      1e-13 per block, or
nine in each polarization)                  per block, at most      6e-12 per superframe
=========================================== ======================= =====================

The flags of the two polarizations both moving add less than ``(8 e)^2`` per block. In DP-QPSK
at 12 dB, where ``e`` is below 4e-5, lone wrong pilots flag fewer than 4e-4 of the blocks and a
false frame loss comes on fewer than 1e-18 of the superframes.

For comparison, a rule that trusts the two pilots around a block alone leaves ``2 e^2`` of the
blocks (1.5e-4 per superframe) unflagged a quadrant off, and counts every wrong pilot as two
slips. In QPSK the pilots are at the data level, and at 12 dB ``e`` is below 4e-5.

The measured rates are higher, because pilot errors are not independent. At ``NS = 8`` the
pilots are four symbols apart, so one phase excursion of tg_cpr can turn two of them, and the
design runs about 0.6 dB below the reference chain in these channels. We replayed the rule on
tg_cpr's output of the five 17 dB 16QAM channels at 0, ±2.5 and ±5 GHz (``make top-test NS=8
SEED=1 TEST=freq_qam16_<offset> ARGS=+dump``, then ``python3 dv/units/frm/slips_top.py`` on the
run folder, from cycle 16,000). The replay applies the five-pilot part of the rule, and the rest
of the rule only adds flags. It counts a slip as false when the majority quadrant of the
five known symbols on either side of it is the same, and it decides the data symbols on the
levels of the framing specification. The design's own slip counter (``CNT_SLIP``, from one
superframe after lock) read 12, 11, 23, 8 and 6 in the same runs.

==================== ============= ======== ============= ===========================
Channel              Superframes   Slips    False slips   Unflagged blocks a quadrant
                                                          off (polarizations)
==================== ============= ======== ============= ===========================
``freq_qam16_m5000``   686         12       2             0
``freq_qam16_m2500``   686         11       0             0
``freq_qam16_0``       686         23       2             0
``freq_qam16_p2500``   686         8        2             0
``freq_qam16_p5000``   686         6        2             0
==================== ============= ======== ============= ===========================

That is 8 false slips in 3,430 superframes, 2.3e-3 per superframe against the 3.0e-4 computed
above, and no unflagged block a quadrant off. Replayed with the two known symbols around each
block alone (``--pairs``), the same runs count 2,521 slips, of which 2,466 are false, and leave
four block-polarizations unflagged a quadrant off (one in each run but ``freq_qam16_m2500``).

In the same runs the design flagged 2.9% of the beats of ``freq_qam16_m5000``, 3.0% of
``freq_qam16_m2500``, 5.5% of ``freq_qam16_0``, 2.6% of ``freq_qam16_p2500`` and 2.8% of
``freq_qam16_p5000`` (``make top-test NS=8 SEED=1 TEST=freq_qam16_<offset>``, the suspect beats
of the scoreboard over all beats, the first superframe after lock included).

The design's ``slip`` count over a run must not exceed the suspect blocks of the double-precision
reference chain over the same number of superframes (the model counts, per polarization, every
block whose pilot and closing symbol differ) by more than three standard deviations of a Poisson
count, ``3 sqrt(n)``, plus three. No unflagged data block may be decided a quadrant off.

Output
------

Block ``j`` aligned at step ``t`` is held at steps ``t+1`` to ``t+4`` and leaves in the cycle
after step ``t+5``, once the blocks aligned at ``t+1`` to ``t+4`` have given ``c`` to ``f``. Output
starts with a header block (``out_header = 1``) aligned at least one step after lock, so the first
block leaves between 6 and 69 steps after ``frm_lock`` rises. After that every
block leaves in order: 64 per superframe, the 63 data blocks each carrying ``NSYM-1`` data
symbols in lanes 1 to ``NSYM-1``, and ``out_last`` on block 63. Nothing leaves while the frame
is not locked. A block leaves only if it and the four blocks aligned after it were aligned under
lock, so output stops with the first block aligned after loss and the four held blocks are not
sent either.

================== ==============================================
Output             Value for block ``j``
================== ==============================================
out_header         ``j == 0``
out_last           ``j == 63``
out_x_ref lane 0   ``{b1, b0}`` of header symbol 0, or of pilot ``j`` turned by ``a - b``
                   quarters when ``a == c``
out_x_ref others   header symbol ``i`` for ``j == 0``, else 0
================== ==============================================

A data block's lane 0 leaves turned by its own offset ``b``, so it always shows the known pilot.
Where the neighbors agree (``a == c``), the pilot should have shown their offset instead, and the
reference is the known pilot turned by ``a - b`` quarters (by ``r * j^(a-b)``). tg_demap compares
lane 0 with the reference, so a pilot decided a quadrant off counts one bit error and one decided
opposite counts two, at the pilots' own error rate. Where the neighbors differ (a slip, or one of
them wrong) the reference is the known pilot and no error is counted. For example, with offsets
``0 1 0`` the pilot leaves turned by 1, where it shows its known quadrant, and its reference is
the known pilot turned back by one quarter, one bit away from it.


Latency
-------

=================================================== =========================
Path                                                Steps
=================================================== =========================
vector ``t`` to its hunt decision                   ``3 + log2(4 NSYM)``
vector ``t`` (newest of block ``t``) to the output  5 (out in the cycle after step ``t+5``)
``frm_lock`` to the first output block              6 to 69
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
tg_frm_pilot            four hold stages, quadrant offsets, alignment check, rotation,
                        flags, slips and pilot references
======================= ==============================================================

The hunter decodes every position of its two-vector window once into a one-hot quadrant, which
all offsets and hypotheses share, so a comparison with a known difference is the selection of
one bit. Each count is then a population count of ``L`` selected bits, split into two halves
whose partial sums are registered and added with the scaling and the threshold compare in the
next stage. Per polarization and vector the hunt takes ``4 NSYM L`` selected bits into
``4 NSYM`` counts (4,096 bits in 256 counts at ``NS = 128``), so it grows linearly with ``NS``.
The full-length hunt it replaces took ``4 NSYM^2`` two-bit compares (16,384 at ``NS = 128``).
The pilot term takes the quadrants of two older vectors, one two-bit difference per lane and a
compare per triple, registered with the partial counts.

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

With the partial counts the hunter registers, per triple, whether two neighboring terms were
missed, and with the threshold compare it forms the near-hit mask from that bit and the count.
The near-hit mask travels with the tree like the hit mask and is read only by the header check in
lock.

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

The four hold stages cost ``4 x 2 NSYM x 24`` flops (12,288 at ``NS = 128``). The alignment check
keeps seven agree and seven differ bits per polarization for lane 0 and seven agree bits for each
neighbor lane, and counts eight of each with a small adder tree in the step that releases a
block. The early neighbor's offset reads the last lane of hold stage 0, so no lane is added to
the aligner.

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
pilot_lone            one wrong pilot and one wrong header symbol 0, flagged with no slip, and the
                      two pilot bit errors that lane 0 and its reference show
pilot_pair            two wrong known symbols in a row, inside a superframe and across a header
bubbles               random bubbles with noise, bubble independence
bubble_on_header      bubbles right at the header vectors
suspect_hunt_off      in-band suspect flags and a short drop of ``seq_hunt_en``
best_lane_1..         header in lanes 1 to ``NSYM-1`` at ``cfg_hunt_thresh = NSYM-1``, lock lane
                      and alignment
jump_*                the sent stream jumps ahead by 1, ``NSYM-1``, ``NSYM``, ``NSYM+2`` and
                      ``5 NSYM+1`` symbols in lock: no unflagged block with wrong data, loss
                      and a new lock on the new alignment
echo_x                the last X data symbol before every header has the X header's quadrant
                      (``cfg_hunt_thresh = NSYM``, lock hits 3): X locks at its own lane
smear_late            a quarter turn of X whose pilot turns ahead of the data after it: the block
                      after the pilot is flagged
smear_early           a quarter turn of Y whose data turn ahead of the pilot: the block before the
                      pilot is flagged
smear_ahead           a quarter turn of Y whose data turn two and a half blocks ahead of the first
                      pilot that shows it: the three blocks before that pilot are flagged
header_one_wrong      one header symbol a quarter turn off in six superframes in a row in X and
                      three in Y, in lock: the frame stays locked
copy_early_x          the last X data symbol of every block repeats the next known symbol, a
                      quarter turn off before every eighth pilot, so at NS = 8 X locks one symbol
                      early in every acquisition: no block leaves unflagged with wrong data
copy_early_x_loss     as copy_early_x, with blocks 19 to 30 of superframe 9 ending in random
                      data: at NS = 8 the lock falls there
===================== ===========================================================================

The bound checker ``tg_frm_checker`` asserts 63 data blocks between headers with ``out_last`` on
the last one, no output on a bubble, slips only on flagged data blocks and a stable hypothesis
while locked. ``tg_frm_hunt_checker`` asserts that no partial count of the hunt exceeds ``L/2``,
so no count exceeds ``L``, and that the best pair of the tree is the one a plain search over the
delayed counts finds, void rule included. The cases pass at ``NS = 8`` on seed 1 and at
``NS = 16`` on seed 2, and the model check (``make mcheck-frm``) passes at both sizes. The cases
before ``best_lane`` also passed at both sizes on seeds 1 to 6 before the best-count rule. Before
the three-symbol quadrant rule they also passed on seed 1 at ``NS = 64``, the smallest size at
which the hunt covers only part of the header, and at ``NS = 128`` (six sampled offsets at both),
and those two sizes have not been run since. A run at ``NS = 128`` builds a full-size unit, so it
is not part of the regular runs.

The slip and quadrant figures of a top-level run are checked by the top-level scoreboard, which
fails a run on any unflagged data block that it finds a quadrant off. It counts a block of one
polarization when at least three quarters of its data symbols decide exactly as the sent symbols
turned by one, two or three quarters.
