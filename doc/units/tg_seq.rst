tg_seq
======

tg_seq decides what every adaptive unit of the chain is allowed to do. It brings the receiver up
stage by stage in chain order, each stage on its own lock signal, and once the receiver tracks it
watches every lock and falls back only as far as the stage whose lock was lost. Every state but
IDLE and TRACK has a programmable timeout, and counters of consecutive fallbacks send a fallback
that keeps repeating to a cold start, so from any state a bounded number of cycles leads to
TRACK or to a restart.

The unit has no NS parameter. Its commands are levels, decoded from the state register and a few
flags, and they are held for as long as the state lasts.

States
------

The state codes are the ``TG_SEQ_*`` macros of the shared definitions and appear in
``STATUS.SEQ_STATE``.

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - Waits for
     - Leaves to
   * - 0
     - IDLE
     - ``cfg_enable``
     - COLD
   * - 1
     - COLD
     - its time (restart commands held)
     - SETTLE
   * - 2
     - SETTLE
     - ``gsop_settled`` and not ``los``
     - TIMING
   * - 3
     - TIMING
     - ``tr_lock`` for 192 cycles
     - EQUALIZE
   * - 4
     - EQUALIZE
     - ``mimo_lock``
     - SOURCE
   * - 5
     - SOURCE
     - its time
     - COARSE, or FINE after a first TRACK
   * - 6
     - COARSE
     - ``coarse_done`` while ``foe_coarse_run`` is high
     - FINE
   * - 7
     - FINE
     - ``fine_lock``
     - PHASE
   * - 8
     - PHASE
     - ``cpr_lock``
     - HUNT
   * - 9
     - HUNT
     - ``frm_lock``
     - TRACK
   * - 10
     - TRACK
     - any lock loss
     - a fallback
   * - 11
     - HOLDOVER
     - ``tr_lock``
     - EQUALIZE
   * - 12
     - LOS_HOLD
     - ``los`` low
     - TIMING (warm restart)
   * - 13
     - Y_RESTART
     - 64 cycles, then ``mimo_lock``
     - SOURCE
   * - 14
     - REHUNT
     - ``frm_lock``
     - TRACK

The adaptive units stay in restart through SETTLE, because GSOP changes the signal level when
its first result is applied. At NS = 128 tg_tr and tg_mimo would otherwise lock on the fixed
ingress scaling well before that. The equalizer's outputs then grow by the level step
(``make full-top``, NS = 128, about 1.6 times in amplitude), and the error metric drops ``mimo_lock``
within a few hundred cycles of SOURCE, which sends the sequencer to COLD.

TIMING passes only when ``tr_lock`` has stood for 192 consecutive cycles, and a drop of the lock
starts the count again. tg_tr raises its lock while its frequency word is still pulling in, which
after a coarse word load in TIMING lasts a few hundred cycles at NS = 8, and the equalizer, held in
TIMING, would otherwise adapt across that pull-in. In ``freq_qam16_m5000`` and
``freq_qam16_p2500`` (``make top-test NS=8 TEST=<case> SEED=1 ARGS=+trace=32``) tg_tr's frequency
word stood at about 4,900 and 7,600 when it locked and fell to near 0 during EQUALIZE. tg_mimo
locked about 300 cycles into EQUALIZE on the drifting sampling phase, its metric rose to the release
within 300 cycles of SOURCE, and the link went cold. With the dwell both channels reach frame
lock in their first cold attempt. The dwell is paid on every cold attempt, and at 512 cycles
``qam16_state_40``, which then needed three attempts, reached frame lock too late for its fourth
monitor reading. At 256 and 320 cycles the first superframe after frame lock in
``qam16_operating_neg`` matched no transmitted one. HOLDOVER returns to EQUALIZE on ``tr_lock``
alone, because tg_tr keeps its frequency there.

tg_srcmon holds ``src_ok`` high until it has seen enough windows to declare a loss, so SOURCE
cannot pass on ``src_ok`` alone. It waits out its programmed time instead, and the timeout of
SOURCE is therefore its check time and not a failure. ``src_ok`` is watched from COARSE on, so a
loss that tg_srcmon declares during SOURCE sends the link to Y_RESTART in the first cycle of
COARSE, or of FINE after a first TRACK.

A change of ``cfg_enable`` acts in the next cycle: low sends every state to IDLE, high moves IDLE
to COLD. In IDLE the restart commands are held and the conjugation hypothesis returns to 0.

Commands
--------

.. list-table::
   :header-rows: 1

   * - Command
     - High in
   * - ``tr_restart``, ``mimo_taps_reset``, ``cpr_restart``
     - IDLE, COLD, SETTLE
   * - ``src_restart``
     - IDLE, COLD, SETTLE, the first 64 cycles of Y_RESTART
   * - ``mimo_y_restart``
     - the first 64 cycles of Y_RESTART
   * - ``tr_freewheel``
     - LOS_HOLD
   * - ``mimo_hold``
     - TIMING, REHUNT, HOLDOVER, LOS_HOLD
   * - ``mimo_center_en``
     - EQUALIZE before the first TRACK since the last cold start
   * - ``mimo_mucma_en``
     - as ``mimo_center_en``, and Y_RESTART on its escalated run
   * - ``foe_coarse_run``
     - every state but IDLE, COLD and SETTLE, except the first 64 cycles of a COARSE entered by
       a fallback
   * - ``foe_fine_en``
     - from the entry into FINE until the next IDLE, COLD or COARSE
   * - ``foe_freq_hold``
     - HOLDOVER, LOS_HOLD, and TIMING, EQUALIZE and SOURCE after a first TRACK
   * - ``frm_hunt_en``
     - HUNT, TRACK, REHUNT, and every state but IDLE and COLD after a first TRACK
   * - ``seq_conj``
     - conjugation hypothesis, see below
   * - ``seq_swap``
     - never (tg_frm resolves the swap)

"After a first TRACK" means the state was reached from TRACK through fallbacks without a cold
start in between. Those entries form the warm path: the taps, NCOs and frequency are kept,
centering and MUCMA stay off, the frequency stays held until FINE, and SOURCE goes straight to
FINE because the coarse estimate is still loaded. tg_frm keeps its lock through the warm path
and through short fallbacks, and its own loss hysteresis decides whether the frame survived.

HOLDOVER does not command a freewheel. tg_tr holds its lock metric under the command, so the
lock could never return in HOLDOVER, and after a timing loss tg_tr holds its integrator at its
mean frequency and mutes its proportional path anyway. In LOS_HOLD the held metric keeps the dead input out of it.

The coarse estimator runs from TIMING on, in parallel with timing and equalizer acquisition, so
its estimate is usually ready when COARSE is reached. It keeps running in TRACK, because tg_foe
raises ``disagree`` only while it runs. A disagreement fallback drops ``foe_coarse_run`` for 64
cycles, which clears the estimate and its load flag in tg_foe, and the next rise starts and loads
a new estimate.

Output gating
-------------

.. code-block:: text

   out_enable = (state == TRACK) & !los & tr_lock & mimo_lock & src_ok & (fine_lock & fine_on)
                & cpr_lock & frm_lock
   lock_down  = !out_enable

Both are combinational from the state register and the lock inputs, so the cycle in which a lock
falls already flags the output, one cycle before the state leaves TRACK. No beat leaves before
the first TRACK.

``fine_lock`` is tg_foe's ``fine_loop_lock``, the loop's lock register without the gate by
``seq_fine_en``. We gate it here with ``fine_on``, the register that drives ``foe_fine_en``, so
the product is exactly tg_foe's gated ``fine_lock`` and the path to ``out_enable`` starts at a
register in both units. ``fine_on`` is set from FINE on and cleared in IDLE, COLD and COARSE, so it
is high in every state that watches ``fine_lock``, and the transitions use the input as it
comes.

Timeouts
--------

``cfg_timeouts`` holds a 16-bit field per state, state ``s`` in bits ``[16s +: 16]``, in units of
64 cycles, and a field of 0 counts as 1. The field is looked up in a table with an entry for each
of the 16 state codes, so that no code can index past the end of ``cfg_timeouts``. The unused
code 15 reads 0. A state lasts at most ``max(field, 1) * 64`` cycles and
leaves exactly then if nothing else moves it. A prescaler and a unit count restart at every state
change. A field changed while its state runs takes effect from the next unit boundary.

.. list-table::
   :header-rows: 1

   * - State
     - What its time does
   * - IDLE
     - nothing
   * - COLD
     - length of the restart
   * - SOURCE
     - source check time, then on
   * - TRACK
     - time in TRACK after which the fallback counts clear (checked at every unit boundary)
   * - every other state
     - timeout: to COLD with a one-cycle ``timeout`` pulse

``state_change`` pulses in the first cycle of every new state, and ``timeout`` pulses in the same
cycle when the move was a timeout, so the new state is then COLD.

Hypotheses
----------

``seq_conj`` flips on every entry into COLD other than from IDLE, so successive cold attempts
alternate the ingress conjugation. There is no timing-detector hypothesis, because tg_tr's
determinant detector works in every polarization state and at any DGD up to half a symbol.

Fallbacks
---------

Each state watches the locks of the stages before it, in this priority order. The first one that
is lost decides the move.

.. list-table::
   :header-rows: 1

   * - Loss
     - Watched in
     - Fallback (row)
   * - ``los`` high
     - TIMING to TRACK, REHUNT, Y_RESTART, HOLDOVER
     - LOS_HOLD (los)
   * - ``tr_lock`` low
     - EQUALIZE to TRACK, REHUNT, Y_RESTART
     - HOLDOVER (timing)
   * - ``mimo_lock`` low
     - SOURCE to TRACK, REHUNT
     - COLD
   * - ``src_ok`` low
     - COARSE to TRACK, REHUNT
     - Y_RESTART (source)
   * - ``disagree`` high
     - FINE to TRACK, REHUNT
     - COARSE (carrier)
   * - ``fine_lock`` low
     - PHASE to TRACK, REHUNT
     - COARSE (carrier)
   * - ``cpr_lock`` low
     - HUNT, TRACK, REHUNT
     - PHASE (carrier)
   * - ``frm_lock`` low
     - TRACK
     - REHUNT (frame)

A slip is corrected by tg_frm in place and does not reach the sequencer. Each row keeps a count of
its uses. A use with the count at ``cfg_fallback_limit`` or above goes to COLD instead. The
source row allows one more use than the limit, run with MUCMA on, and the use after that goes
cold. All counts clear on every entry into COLD or IDLE and whenever TRACK has lasted its
programmed time, so a fallback that keeps succeeding locally without the link staying up (a Y
restart that converges onto the X source again, a coarse estimate with a repeated bias) ends in
a cold start. With ``cfg_fallback_limit = 0`` every loss goes cold, except the source row's one
MUCMA run.

Bounded progress
----------------

Every state other than IDLE and TRACK leaves within its timeout. Without passing TRACK or COLD
the sequencer can only walk forward through the acquisition chain (at most ten states) or take
a fallback, and the fallbacks between two visits to TRACK or COLD are limited by the row counts
to ``5 (cfg_fallback_limit + 2)``. The number of states between two visits to TRACK or COLD is
therefore at most ``10 (5 (cfg_fallback_limit + 2) + 1)``, and each lasts at most its timeout.
The bound checker of the unit asserts both limits on every cycle.

Reset
-----

``rst_n`` (the datapath reset, which includes the soft reset) returns the state to IDLE and
clears the hypotheses, the counts, the flags and the pulses.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cfg_enable``
     - in
     - 1
     - run acquisition
   * - ``cfg_timeouts``
     - in
     - 15 x 16
     - per-state timeouts, units of 64 cycles
   * - ``cfg_fallback_limit``
     - in
     - 4
     - uses of a fallback row before it goes cold
   * - ``los``, ``gsop_settled``, ``tr_lock``, ``mimo_lock``, ``src_ok``, ``coarse_done``, ``fine_lock``, ``disagree``, ``cpr_lock``, ``frm_lock``
     - in
     - 1 each
     - unit status, meanings in the unit specifications (``fine_lock`` is tg_foe's
       ``fine_loop_lock``)
   * - ``seq_conj``, ``seq_swap``
     - out
     - 1 each
     - ingress hypotheses
   * - ``tr_*``, ``mimo_*``, ``src_restart``, ``foe_*``, ``cpr_restart``, ``frm_hunt_en``
     - out
     - levels
     - commands, see the table above
   * - ``out_enable``
     - out
     - 1
     - output allowed
   * - ``lock_down``
     - out
     - 1
     - output must be flagged
   * - ``state``
     - out
     - 4
     - current state
   * - ``state_change``
     - out
     - 1
     - first cycle of a new state
   * - ``timeout``
     - out
     - 1
     - the move into COLD was a timeout

Verification
------------

The unit testbench drives the lock inputs directly and checks the acquisition order with the
commands of every state, the timeout of every acquisition state to the cycle, the conjugation
stepping, every fallback row with its escalation and the clearing of the counts in TRACK,
the warm restarts, and a random run of 400,000 cycles in which the locks arrive and drop at
random while ``lock_down`` and ``out_enable`` are checked on every cycle. The bound checker
asserts the output gating, the state of every command and the two progress bounds.

The formal harness in ``dv/formal/seq`` proves by k-induction (depth 4, with every lock
input free and the configuration held constant after reset) that no state other than IDLE and
TRACK outlasts its timeout and that no fallback row count exceeds its limit (the source row its
limit plus one). Two helper properties make the induction close: the registered limit follows
the state's field outside the first cycle of a state, and the timer is zero in that first cycle.
It runs from that folder with ``sby -f -d <work folder> tg_seq.sby`` in about a second. The
number of states between two visits to TRACK or COLD is checked in simulation only.
