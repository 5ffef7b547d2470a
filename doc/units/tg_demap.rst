tg_demap
========

tg_demap turns the aligned blocks of tg_frm into soft bits for the FEC. For every data symbol it
computes max-log LLRs in their piecewise-linear form, scales them, saturates them to 4 bits and
packs one beat per data block into an output FIFO, which absorbs the gaps in ``m_axis_tready``.
Beside the datapath it counts pilot and header bit errors and measures SNR, EVM and Q-factor over
windows of blocks. It has no feedback loop, so it carries bubbles along with the data and every
pipeline stage has its own valid bit.

The framing, the bit order in a beat and the LLR sign convention are given in :doc:`/framing`.

Ports
-----

=================== ===== ============= =====================================================
Port                Dir   Width         Meaning
=================== ===== ============= =====================================================
soft_rst            in    1             soft datapath reset (level)
in_valid            in    1             block present
in_suspect          in    1             block suspect
in_header           in    1             header block, no beat
in_last             in    1             block 63
in_x_data           in    NSYM x 24     X block, lane 0 known, lanes 1..NSYM-1 data
in_y_data           in    NSYM x 24     Y block
in_x_ref            in    NSYM x 2      known X symbols ``{b1, b0}`` per lane
in_y_ref            in    NSYM x 2      known Y symbols
cfg_mode            in    1             0 QPSK, 1 16QAM
cfg_llr_scale       in    8             LLR gain, unsigned, 12 fractional bits
cfg_mon_win_log2    in    5             monitor window of ``2^W`` data blocks
lock_down           in    1             some lock of the chain is down (reaches ``tuser`` in the same cycle)
out_enable          in    1             the sequencer allows output
m_axis_*            out   see framing   AXI4-Stream to the FEC
drop                out   1             one-cycle pulse per dropped data block
mon_valid           out   1             one-cycle pulse when the mon_* outputs change
mon_snr_db          out   16 s          SNR, dB x 256
mon_q_db            out   16 s          Q-factor, dB x 256
mon_evm             out   16 s          EVM, dB x 256
pilot_bit_errors    out   8             pilot bit errors of one data block (see below)
header_bit_errors   out   8             header bit errors of one header block
=================== ===== ============= =====================================================

Notation
--------

``y`` is one 12-bit component (I or Q) of a symbol. ``rnd(x)`` is ``floor((x + 2048) / 4096)``
(round half up at 12 fractional bits) and ``sat7(x)`` clamps to -7..+7. ``A = 512``,
``a = 229`` and ``2a = 458``.

LLRs
----

Each LLR is ``sat7(rnd(m * cfg_llr_scale))``, where ``m`` is a 13-bit signed metric and
``cfg_llr_scale`` is unsigned. One LLR step is therefore ``4096 / cfg_llr_scale`` LSB of the
metric (with ``cfg_llr_scale = 32`` a QPSK point at +512 gives +4). The metric is the max-log
LLR divided by the common factor ``4A/(2 sigma^2)`` or ``4a/(2 sigma^2)``, which puts the natural
LLR at ``cfg_llr_scale = 4096 * 2A / sigma^2`` (QPSK) or ``4096 * 2a / sigma^2`` (16QAM) for a
noise variance ``sigma^2`` per component.

======== ===== =========================================================================
Mode     Bit   Metric ``m``
======== ===== =========================================================================
QPSK     b0    ``I``
QPSK     b1    ``Q``
16QAM    b0    ``g(I)``
16QAM    b1    ``|I| - 2a``
16QAM    b2    ``g(Q)``
16QAM    b3    ``|Q| - 2a``
======== ===== =========================================================================

Here ``g(y) = y`` for ``|y| <= 2a``, ``2(y - a)`` for ``y > 2a`` and ``2(y + a)`` for
``y < -2a``. The metrics lie within -3638..+3636 and the product within 21 bits. In QPSK the
``b2`` and ``b3`` fields are zero. Data symbol ``s`` of a beat is lane ``s+1`` of the block.

Example (QPSK, ``cfg_llr_scale = 32``): ``I = 300`` gives ``rnd(9600) = 2``, ``I = -2048`` gives
``rnd(-65536) = -16`` and saturates to -7.

Bit errors
----------

The pilots and the header are QPSK in both modes and are decided on signs, ``b0 = (I < 0)`` and
``b1 = (Q < 0)``. For a data block ``pilot_bit_errors`` is the number of lane-0 bits of X and Y
that differ from ``in_x_ref`` and ``in_y_ref`` (0 to 4). tg_frm gives lane 0 of a data block
the pilot as its neighbors expect it after the block's rotation (tg_frm specification, Output),
so the count follows the pilots' bit error rate. For a header block ``header_bit_errors``
counts all lanes of both polarizations, saturating at 255. Each count is presented for exactly one
cycle, the second after the block's ``in_valid``, and both outputs are zero in every other cycle,
so a counter can add them every cycle. The lane and group sums are registered in the cycle
between, because the whole sum behind the input's fan-out did not fit one cycle at NS = 128.

Monitor
-------

The monitor uses lanes 1 to ``NSYM/2`` of both polarizations of every data block, so a window of
``2^W`` data blocks holds ``N_s = NSYM * 2^W`` symbols and ``N_c = 2 * N_s`` components, both
powers of two. ``W`` is ``min(cfg_mon_win_log2, 16)``. Every component ``y`` gives a decision
``z``, an error ``e = y - z`` and a folded distance ``v`` from its decision threshold:

======== ============================================ ====================
Mode     Decision ``z``                               Folded ``v``
======== ============================================ ====================
QPSK     ``+A`` if ``y >= 0``, else ``-A``            ``|y|``
16QAM    sign of ``y`` times ``(|y| >= 2a ? 3a : a)``  ``||y| - 2a|``
======== ============================================ ====================

Over a window five sums are taken in 48-bit accumulators: ``P = sum z^2``, ``E = sum e^2``,
``Y = sum y^2``, ``S1 = sum v`` and ``S2 = sum v^2`` (each over all ``N_c`` components). None can
overflow with ``W <= 16``. At the end of the window the moments are formed with 8 fractional
bits, ``mu = floor(S1 * 2^8 / N_c)`` and ``m2 = floor(S2 * 2^16 / N_c)`` (shifts, since ``N_c`` is a
power of two), and ``var = m2 - mu^2``, taken as 1 when it is not positive. The three results are

================ =============================== =============================================
Output           Definition                      Meaning
================ =============================== =============================================
mon_snr_db       ``dB(P, E)``                    decision-directed SNR per symbol
mon_evm          ``dB(E, Y)``                    EVM relative to the received power (negative)
mon_q_db         ``dB(mu^2, var)``               Q-factor, ``20 log10(mu / sigma)``
================ =============================== =============================================

The Q-factor follows the constellation definition of *Processamento de sinais para redes ópticas
coerentes digitais de alta velocidade* (Signal processing for high-speed coherent optical
networks), Introduction: the distance between the means of two decision levels over the sum of
their deviations. Folding maps every level onto the same distance ``mu`` from its threshold, so
that ratio is ``2 mu / 2 sigma``.

``dB(X1, X2)`` is ``sat16(floor(((L(X1) - L(X2)) * 3083 + 512) / 1024))``, where ``3083 / 1024``
is ``10 log10(2)`` and ``L`` is the log2 unit below. The outputs are two's complement dB x 256
(for example 12.0 dB is 3072).

Log2 unit
~~~~~~~~~

``L(X)`` is ``log2 X`` with 8 fractional bits for an unsigned ``X`` of up to 48 bits, built from a
leading-one detector and a 256-entry table. With ``p`` the position of the leading one and ``f``
the 8 bits below it (zero-filled on the right when ``p < 8``),
``L(X) = 256 p + T[f]`` and ``T[f] = round(256 log2(1 + f/256))``. ``X = 0`` is treated as 1, so
``L(0) = 0``. The table error is below 0.006 in log2, and in the unit tests the dB outputs stay
within 0.03 dB of the same formulas evaluated in double precision.

Windows
~~~~~~~

A window closes on its ``2^W``-th data block. The accumulators restart with the next block, and
``mon_valid`` pulses 15 cycles after the ``in_valid`` of the closing block, when the three outputs
change. The monitor is fully pipelined, so even one-block windows (``W = 0``) at one block per
cycle are all reported. They hold their values between windows. ``cfg_mon_win_log2`` should change only between
windows. Header blocks and bubbles do not count.

Output FIFO
-----------

Beats go through a FIFO of 32 entries in ``tg_ram_1r1w``. At ``NS = 128`` an entry is 2,019 bits
wide and the wrapper tiles it from 44 register-file macros of 32 x 46, so the depth costs nothing
over the 12 entries that the contract needs. At ``NS = 8`` the 32 x 99 bits are flops. An entry holds ``tdata``, ``tlast``, the in-band
suspect flag and the mode bit that selects ``tkeep``. The beat on the port is the RAM's read
register, so a presented beat stays stable until it is accepted. A read is issued when the FIFO
is not empty and the port is empty or accepting, so the port can take one beat per cycle.

The FEC's contract (a beat accepted on at least 63 of any 64 cycles over the long run, and
``tready`` low for at most 8 cycles in any 512) leaves at most 8 beats of backlog. Data beats are
written only while fewer than 31 entries are used (the count of written entries not yet read,
taken in the cycle of the write), which keeps one entry in reserve for the beat that closes a
superframe. The contract can therefore never overflow the FIFO, and neither can two stalls of 8
cycles one cycle apart (low 8, high 1, low 8), which leave at most 17 beats.

Superframes
~~~~~~~~~~~

The write side follows the superframe in three states.

======= ===============================================================================
State   Meaning
======= ===============================================================================
WAIT    waiting for a header, data blocks are ignored and not counted
RUN     a header arrived while ``out_enable`` was high, data beats are written
DROP    the superframe was cut short, its remaining data blocks are dropped and counted
======= ===============================================================================

================================================ =============================================
Event in RUN                                     Action
================================================ =============================================
data block, ``out_enable`` high, room            write the beat, to WAIT after block 63
data block, ``out_enable`` high, 31 entries used drop it, close, to DROP (WAIT if block 63)
``out_enable`` low                               close, to DROP, a data block in that cycle is
                                                 dropped
header block                                     close, then start the new superframe
================================================ =============================================

The state machine sits at the FIFO write, three cycles after a block's ``in_valid``, and it
samples ``out_enable`` there. "Close" writes one beat with ``tlast = 1``, ``tuser = 1``, zero
``tdata`` and the ``tkeep`` of the current mode into the reserved entry, but only if a beat of the
superframe was written, because the FEC has seen nothing of it otherwise. If the block that meets
``out_enable`` low is block 63, the state goes to WAIT instead of DROP. ``drop`` pulses once for every data block dropped in RUN or DROP, in the cycle after the block
reaches the write. In DROP a header
block starts a new superframe and block 63 returns to WAIT. A header in WAIT or DROP moves to
RUN if ``out_enable`` is high and stays in or moves to WAIT otherwise. Data beats enter the FIFO
only while ``out_enable`` is high.

A change of ``cfg_mode`` closes the write side for the next 2,047 cycles, as if ``out_enable`` were
low. ``MODE`` switches every unit of the chain at the same commit, so the blocks already on their
way from the ADC lanes were received in the old format and would be decided in the new one. The
latency of the chain in cycles is largest at NS = 8, where the last superframe of the old format
reaches the write about 450 cycles after the commit (``make top-test NS=8 TEST=mode_change
ARGS=+strict_commit``), so 2,047 cycles leave a wide margin at every NS. The superframe open at the
commit is closed, its remaining blocks are dropped and counted in ``drop``, and the first full
superframe after the flush leaves in the new format.

Suspect flag
~~~~~~~~~~~~

While a beat is presented, ``tuser`` is the OR of three terms:

* the beat's in-band flag (the block's ``in_suspect``, or 1 for a closing beat),
* ``lock_down`` in any cycle from the cycle after the previous read was issued up to and
  including the cycle in which this beat's read is issued, and
* ``lock_down`` in the first cycle in which the beat is presented.

For the second term, only cycles in which the write side is in RUN or the FIFO holds a beat count,
at the state and fill before that cycle's edge, and ``soft_rst`` clears what was seen. The third
term reaches ``m_axis_tuser`` combinationally, because a registered flag cannot see a lock that
falls in the very cycle the beat appears, and the beat still leaves in that cycle. From the
second cycle on, the value of the first cycle is held, so ``tuser`` never changes while a beat
waits. A lock that drops while a beat stalls therefore cannot change that beat but marks the next
one, and every later one while it stays down. Between beats ``tuser`` and ``tlast`` are low, because the port
register of the FIFO holds no value before its first read. The locks that were down before a superframe
started are not charged to its first beat, because its header needed ``out_enable`` high and its
blocks carry their own in-band flags.

For example, with ``m_axis_tready`` high, a lock that falls in cycle 100 flags the beat first
presented in cycle 100 (its third term) and the beat whose read is issued in cycle 100 (its
second term), which is presented in cycle 101.

Resets
------

``rst_n`` clears everything, ``m_axis_tvalid`` is low while it is asserted and the first beat can
appear 5 cycles after the first block that follows it.

``soft_rst`` clears the pipeline, the FIFO, the superframe state, the monitor accumulators and the
error outputs, and it ignores ``in_valid``. It leaves the port alone: a presented beat stays
until it is accepted, even while ``soft_rst`` is high, and no new read is issued while it is
high. If the last beat that reached the port did not carry ``tlast``, the FEC has an open
superframe, so a closing beat is written into the FIFO in the first cycle after ``soft_rst``
falls and is presented after the held beat.

Latency
-------

=================================================== ======
Path                                                Cycles
=================================================== ======
``in_valid`` to the FIFO write                      3
``in_valid`` to ``m_axis_tvalid`` (empty FIFO)      5
``in_valid`` to ``pilot_bit_errors``                2
``lock_down`` to ``m_axis_tuser`` of a new beat     0
closing block to ``mon_valid``                      15
=================================================== ======

Implementation
--------------

============== ================================================================
Module         Job
============== ================================================================
tg_demap       pipeline control, superframe state, packing
tg_demap_llr   metrics, scaling, rounding and saturation of one symbol
tg_demap_mon   block sums, window accumulators, moments and dB outputs
tg_demap_log2  leading-one detector and table
tg_demap_fifo  RAM, pointers, reserve, port register and tuser rule
============== ================================================================

Verification
------------

The unit testbench (``make unit-demap NS=8``) takes blocks and NumPy references from
``dv/units/demap/gen.py`` and checks the FEC stream with a scoreboard: every superframe that was
opened must arrive as a prefix of its reference beats followed by its own block 63 or by a closing
beat, and ``drop`` must count exactly the missing beats.

====================== ===========================================================================
Group                  What it covers
====================== ===========================================================================
llr_*                  LLR values and packing, ``tkeep``, ``tlast`` and ``tuser`` in QPSK and
                       16QAM, edge values, scale 32 to 255, random bubbles
bit_errors_*           pilot and header bit error counts against the reference
monitor_*              SNR, Q and EVM bit for bit against the integer model, window sizes 1 to 16
monitor_accuracy_*     the same results against a double-precision evaluation (0.05 dB)
axi_protocol_*         beat stability while stalled, from the testbench side
contract_*             low 8, high 1, low 8, bursts of 8 per 512 cycles and random bursts: no loss
overflow_*             an 80-cycle stall and a 2/3 duty: drops counted, superframes closed
latency                5 cycles to ``m_axis_tvalid``, 15 to ``mon_valid``, 2 to the error counts
soft_reset_tready_low  beat held through the reset, then the closing beat, then a new superframe
                       that starts in the first cycle after the reset
hard_reset_mid_traffic ``tvalid`` low during and after the reset, clean restart
out_enable_cut         ``out_enable`` low inside a superframe: closing beat and drop count
cut_superframe         a header inside a superframe (a new hunt upstream): one closing beat and
                       no drop, and the same while the superframe is being dropped after a stall
lock_down_stall        ``lock_down`` while a beat stalls marks only the next beat
====================== ===========================================================================

All groups pass at ``NS = 8`` (seeds 1 to 3), ``NS = 16`` and ``NS = 128``, except
cut_superframe, which was added later and has run at ``NS = 8`` with seed 1 and at ``NS = 16``
with seed 2 only. The bound checker
``tg_demap_checker`` holds the AXI4-Stream rules (``tvalid`` held and payload
and sideband stable until accepted), ``tvalid`` low after a hard reset, data beats only with
``out_enable``, the reserve rule and the FIFO bound.
