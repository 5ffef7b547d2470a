Implementation
==============

The block is built for the ASAP7 PDK with one clock, ``clk``, at 533.33 MHz (1,875 ps). Synthesis
maps to the RVT cells of the slow corner (SS, 0.63 V, 100 C). Layout closes timing at the slow
corner (WC) and the fast corner (BC, FF, 0.77 V, 25 C) of the platform. The full design at
``NS = 128`` is far too large to lay out in one piece, so each unit is synthesized and laid out on
its own at ``NS = 8``, from one configuration file and one SDC. ``make synth`` synthesizes and
times the whole of tg_top at full size.

The commands of the synthesis, layout and equivalence tools sit in ``tools/`` (see its README).
The constraints and the layout settings stay in ``syn/``.

Constraints
-----------

``syn/constraints.sdc`` is the one SDC for synthesis and layout of tg_top and of every unit. It
gives each unit's ports the same budgets as the top-level ports.

=========================== ============================
Constraint                  Value
=========================== ============================
clock period                1,875 ps
clock uncertainty           50 ps, setup and hold
input delay, max and min    500 ps and 50 ps
output delay, max and min   500 ps and 50 ps
timing exceptions           none
=========================== ============================

Note that the maximum input delay leaves only 1,375 ps to any path that starts at a unit input.
An input that feeds a multiplier, a wide compare with a large fan-out or a long sum must be
registered first. Most of the failing paths below are of that kind.

Flow
----

A unit run takes the unit's own RTL from the project file list, with ``NS`` set where the unit
has that parameter (tg_seq has none). Everything is written below ``build/impl/<unit>_ns<NS>/``.

================================================ ==============================================
Command                                          What it does
================================================ ==============================================
``make synth-unit DESIGN=tg_csr NS=8``           synthesis of one unit, its netlist, cell count
                                                 and timing estimate at the slow corner
``make synth-units NS=8``                        the same for every unit in turn
``make pnr DESIGN=tg_csr NS=8``                  synthesis, then placement and routing, then the
                                                 per-corner report and the equivalence check of
                                                 the routed netlist against the RTL
``make synth``                                   tg_top at ``SYNTH_NS`` (128 unless given)
================================================ ==============================================

Layout runs the stock OpenROAD-flow-scripts on the ASAP7 platform with the unit's synthesized
netlist in place of its own synthesis. ``syn/pnr/config.mk`` is the one configuration, and
``DESIGN`` names the unit. The settings that differ from the platform's are these:

.. list-table:: Layout settings
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``CORNERS``
     - WC BC
     - timing and repair at the slow and fast corner
   * - ``CORE_UTILIZATION``
     - 50
     - room for the clock tree, hold buffers and timing repair
   * - ``PLACE_DENSITY``
     - 0.65
     - a little over the platform's 0.60, which the utilization above leaves room for
   * - ``HOLD_SLACK_MARGIN``
     - 20 ps
     - see below
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - fakeram7_256x32, fakeregfile_32x46
     - tg_demap at ``NS = 128`` only, where the output FIFO and the event FIFO map to macros

The first tg_csr layout failed hold by 0.9 ps at the fast corner once the routed wires were
extracted (``read_data_reg[24]`` back to itself). We therefore ask repair for 20 ps of hold slack
instead of 0. That did not close tg_csr, for the reason given under "Hold after layout" below.

``syn/pnr/corners.tcl`` runs on the finished layout. It counts signal nets without wires and
reports the worst setup and hold slack at each corner from the extracted parasitics. The router's
violation count is its last iteration's total. The equivalence checker then proves the routed
netlist (fill, decap and tap cells left out) equal to the RTL. The reference is written by the
same synthesis run that wrote the netlist, so an edit to the RTL during layout cannot show up as a
difference, and the run's inner stages serve as hints. Where the reference holds an x (an
undefined value, or a read past the end of a vector), the check lets it take any value.

Synthesis of the units
----------------------

The figures below are from ``make synth-units NS=8``. Those of tg_srcmon, tg_demap and tg_csr come from
the synthesis step of their ``make pnr`` runs, because their RTL changed in between. The slack is
synthesis's estimate of the layout (wires, clock tree and port buffers) at the slow corner, so it
can differ from the layout's own result by some tens of picoseconds either way.

.. list-table:: Units at NS = 8
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Worst slack (ps)
     - Latest path
   * - tg_ingress
     - 38,515
     - 6,429
     - +10
     - ``cfg_gsop_en`` to a GSOP product register (``p22_4_reg``)
   * - tg_cdc
     - 418,587
     - 68,947
     - +3
     - spectrum power term ``u_spec.g_term[23].low_reg`` to ``power_reg``
   * - tg_tr
     - 136,049
     - 24,204
     - -210
     - ``seq_freewheel`` to the NCO step ``move_more_reg``
   * - tg_mimo
     - 756,469
     - 96,148
     - -30
     - ``step_min_q`` to the tap saturation flag ``u_taps.sat_toggle_reg``
   * - tg_srcmon
     - 63,313
     - 8,659
     - +17
     - ``in_y_data`` to the correlation product ``prod_reg``
   * - tg_foe
     - 69,313
     - 10,027
     - +17
     - rotator output ``out_im_reg`` to the fine estimator's ``ba_reg``
   * - tg_cpr
     - 856,116
     - 148,768
     - -426
     - ``in_y_data`` to a test-phase product ``u_bps_y ... im_cos_reg``
   * - tg_frm
     - 11,252
     - 2,323
     - +21
     - ``step_count_reg`` to the lock counter ``u_lock.miss_x_reg``
   * - tg_demap
     - 32,221
     - 6,718
     - +16
     - ``u_mon.block_s1_reg`` to the window sum ``u_mon.win_y_reg``
   * - tg_seq
     - 595
     - 72
     - +235
     - ``state_reg`` to the timeout counter ``count_reg``
   * - tg_csr
     - 14,570
     - 3,844
     - +1
     - ``s_apb_paddr`` to ``read_data_reg``

Layout of the units
-------------------

Each line comes from ``make pnr DESIGN=<unit> NS=8``. Slacks are in ps, after routing, from
extracted parasitics. Open nets are signal nets of two or more pins without a wire. The wall time
is that of layout and of the equivalence check, on a shared machine with four threads each.

.. list-table:: Units laid out at NS = 8
   :header-rows: 1

   * - Unit
     - Open nets
     - Router violations
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Equivalence
     - Wall time
   * - tg_seq
     - 0 of 1,216
     - 0
     - +484.6
     - +57.1
     - +740.5
     - +18.8
     - equivalent
     - 61 s and 2 s
   * - tg_frm
     - 0 of 17,505
     - 0
     - +356.3
     - +69.5
     - +931.9
     - +16.6
     - equivalent
     - 139 s and 6 s
   * - tg_csr
     - 0 of 23,754
     - 0
     - +222.9
     - +49.8
     - +532.2
     - **-3.7**
     - equivalent
     - 144 s and 16 s
   * - tg_srcmon
     - 0 of 111,070
     - 0
     - **-14.0**
     - +81.3
     - +692.3
     - +16.5
     - equivalent
     - 1,216 s and 153 s
   * - tg_demap
     - 0 of 51,659
     - 0
     - +23.2
     - +84.7
     - +716.2
     - +17.6
     - equivalent
     - 127 s and 62 s
   * - tg_ingress
     - 0 of 59,536
     - 0
     - +28.7
     - +90.6
     - +653.1
     - +16.0
     - equivalent
     - 166 s and 136 s
   * - tg_foe
     - 0 of 99,406
     - 0
     - +8.1
     - +87.3
     - +704.5
     - +15.8
     - equivalent
     - 341 s and 164 s

Failing paths
-------------

These paths miss the clock and must be fixed in the RTL. The clock is never relaxed for them.

Each case gives the unit, the path, its slack by synthesis's estimate (or after layout, where
stated) and the logic in between.

.. list-table:: Failing paths at NS = 8
   :header-rows: 1

   * - Unit
     - Start and end
     - Slack (ps)
     - Logic on the path
   * - tg_tr
     - ``seq_freewheel`` (input) to ``move_more_reg[25]``
     - -210
     - the freewheel OR, the mux that mutes ``prop``, then the 28-bit difference of ``step_more``
       (itself ``freq << LOG_NSYM`` plus ``freq`` plus a constant) and ``prop``. ``move_less_reg``
       and ``move_mid_reg`` follow the same way.
   * - tg_tr
     - ``cfg_lock_on`` (input) to ``on20_reg[32]``
     - -312 (ideal clocks)
     - the 17x16 product ``pm19_reg * cfg_lock_on`` straight from the port, and likewise
       ``cfg_lock_off`` to ``off20_reg``
   * - tg_cpr
     - ``in_y_data[64]`` (input) to ``u_bps_y.g_lane[2].g_phase[3].im_cos_reg[23]``
     - -426
     - a test-phase product of the blind phase search taken straight from the port
   * - tg_cpr
     - ``cfg_cpr_window[3]`` (input) to ``u_vv_x.g_window[0].u_tree_re.g_level[2].g_reg.partial_reg[79]``
     - -665 (ideal clocks)
     - the window compare ``{1'b0, window} >= DIST`` with a fan-out to every leaf, the leaf mask,
       then the first levels of the window adder tree
   * - tg_mimo
     - ``step_min_q[4]`` to ``u_taps.sat_toggle_reg``
     - -30
     - the step-enable compare, the tap sum and its saturation compare, then the OR of the
       saturation flags of every tap
   * - tg_mimo
     - ``u_step.shift_b_reg`` to ``u_step.delta_reg``
     - -385 (ideal clocks)
     - the variable arithmetic shift of ``product_reg`` by ``shift - 1`` and the rounding
       increment
   * - tg_srcmon
     - ``in_x_data[13]`` (input) to ``prod_reg[358]``
     - -14.0 after layout (WC)
     - the correlation product straight from the port, then seven hold buffers. The registers sit
       behind the clock gate with 240 ps of clock latency, so every input path needed hold
       buffers against the 50 ps minimum input delay.

The common fix is a register on the unit input before a product, a wide compare or a long sum,
and a registered per-leaf decode of configuration inputs.

The whole of tg_top at NS = 8 misses by 110 ps (``make synth SYNTH_NS=8``). There the unit inputs
come from registers of the unit before, and the latest path lies in tg_mimo's FIR adder tree
(``u_mimo.u_fir.g_sum[5].u_tree_im.sum1_reg[417]`` to ``sum2_reg[124]``), which the unit run also
shows at -18 ps.

Hold after layout
-----------------

The 50 ps clock uncertainty also applies to hold. Nearly every short register-to-register path
then needs hold buffers (tg_csr had 3,753 hold endpoints after clock tree synthesis). Repair stops
at its buffer limit of about a fifth of the cells, and tg_csr keeps a few paths on which a register
feeds back to itself, such as ``u_events.entry_mem[5][53]``, that miss hold by up to 4 ps at the
fast corner. This is a constraint question rather than an RTL one, and it is left open here.

Structures that grow with NS
----------------------------

A selector, sum or compare whose size grows as ``NS^2`` is the first thing to break at full size,
so each unit's RTL was read for one. Lane rotators and shifters are built as ``log2`` stages of
2:1 multiplexers, and sums as trees with at most one carry-propagate add per register stage.
The table lists what was read and found in each unit.

.. list-table:: Structures that grow with NS
   :header-rows: 1

   * - Unit
     - Read
     - Found
     - Action
   * - tg_ingress
     - lane deskew, clip count, DC lane sums, statistics sums
     - The deskew is a 16:1 multiplexer per sample (``16 NS`` inputs per lane), but its index was
       computed in 32 bits and could point past the vector in the synthesis view. The clip count
       added ``4 NS`` flags in a chain within one cycle. The DC lane sums and the statistics sums
       are linear in ``NS`` and one cycle deep.
     - Deskew rebuilt as a window of 16 samples with a 4-bit select, clip count rebuilt as a
       pipelined tree of 8-input sums over the stages it already crossed, same behaviour. The DC
       and statistics sums are left as they are
   * - tg_cdc
     - block capture, output slot select, coefficient lanes, parity pick, spectrum sums
     - Block capture is fixed wiring from the history registers, the output select is 6:1 per
       sample, the parity pick and the spectrum sums are trees. Nothing grows as ``NS^2``.
     - none
   * - tg_foe
     - rotator lane phases, fine estimator pairs and adder tree, pilot lane compare
     - Lane phases are a constant multiple of the frequency per lane, the adder tree has a
       register after every second level, and the pilot compare is ``log2(NSYM)`` bits per lane.
       Nothing grows as ``NS^2``.
     - none
   * - tg_frm
     - lane rotators, hunt, hunt table, pilot quadrants
     - The rotators shifted the window by ``offset x 24`` bits, a generic shifter over
       ``2 NSYM x 24`` bits. The table's first hit was a priority chain of ``2 NSYM`` pairs. The
       hunt makes ``4 NSYM^2`` two-bit compares per polarization and vector. The pilot symbol of
       block 0 was read past the end of the pilot vector.
     - Rotators rebuilt as ``log2(NSYM)`` lane stages in their own module, first hit rebuilt as a
       tree of 2:1 picks, pilot read from a 64-entry table, all with the same behaviour. The hunt
       is kept (see the tg_frm specification).
   * - tg_demap
     - pilot strip, beat packing, error counts, monitor sums
     - tg_frm delivers lane 0 as the pilot, so the strip and the packing are fixed wiring. The
       error counts and monitor sums are linear in ``NS``.
     - none
   * - tg_csr
     - register and counter read multiplexers
     - No part depends on ``NS``. The counter read indexed 9 counters with a 4-bit index.
     - Counter read padded to 16 entries, same behaviour

The tg_frm hunt is the one ``NS^2`` structure left in these units. The units that changed were
synthesized again at ``NS = 8`` (``make synth-unit DESIGN=<unit> NS=8``), with the figures of the
table in Synthesis of the units as the earlier state.

.. list-table:: Units at NS = 8 after the changes above
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Worst slack (ps)
     - Before
   * - tg_ingress
     - 38,646
     - 6,439
     - +15
     - 38,515 cells, +10 ps
   * - tg_foe
     - 69,866
     - 10,067
     - +74
     - 69,313 cells, +17 ps
   * - tg_frm
     - 11,184
     - 2,323
     - +23
     - 11,252 cells, +21 ps

tg_foe grew by the magnitude average of its lock detector, and its latest path is now inside the
rotator's derotation. None of the three was laid out again.

What was not run
----------------

Layout was run on tg_seq, tg_frm, tg_csr, tg_demap, tg_ingress, tg_foe and tg_srcmon only. The other
units were not laid out in the time available. tg_tr, tg_mimo and tg_cpr miss the clock in
synthesis already, and tg_mimo (756,469 cells) and tg_cpr (856,116) are far past the size that
layout handles in minutes. Layout time followed the load of the shared machine more than the
size: tg_srcmon (63,313 cells) took 20 minutes while the machine was busy, and tg_ingress (38,515)
under 3 minutes once it was quieter. The layout of tg_cdc (418,587 cells) was not run, so its run
time is not known.

Synthesis of every unit was run. tg_cdc took 6 minutes, tg_mimo 12 and tg_cpr 18, with four
threads. tg_top at NS = 8 was synthesized with ``make synth SYNTH_NS=8 JOBS=4``, in 26 minutes, to
2,379,862 cells (376,293 registers, 349,166 um2), and misses the clock by 110 ps (see above).
``make synth`` at the full size of NS = 128 was not run, because the design at NS = 8 already
took 26 minutes and 8 GB, and the full size is many times larger.

The tg_csr reference holds an x from a read past the end of ``counts`` (``tg_csr.v``, the counter
read mux), and the tg_demap reference holds x in the ``fraction`` of its log2 units (``u_mon``).
Their equivalence checks therefore let x in the reference take any value. The read in tg_csr
should be bounded in the RTL.

