Implementation
==============

The block is built for the ASAP7 PDK with one clock, ``clk``, at 533.33 MHz (1,875 ps). Synthesis
maps to the RVT cells of the slow corner (SS, 0.63 V, 100 C). Layout closes timing at the slow
corner (WC) and the fast corner (BC, FF, 0.77 V, 25 C) of the platform. The full design at
``NS = 128`` is far too large to lay out in one piece, so each unit is synthesized and laid out on
its own at ``NS = 8``, from one configuration file and one SDC. ``make synth`` synthesizes and
times the whole of tg_top at full size, one unit at a time.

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
``make synth``                                   tg_top at ``SYNTH_NS`` (128 unless given), one
                                                 stage per unit, then the table of all of them
``make synth-block DESIGN=tg_cdc``               one stage of ``make synth`` alone
``make synth-report``                            the table of the stages that have finished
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
     - 5 ps
     - see "Hold after layout" below
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - fakeram7_256x32, fakeregfile_32x46
     - tg_demap at ``NS = 128`` only, where the output FIFO and the event FIFO map to macros

The first tg_csr layout failed hold by 0.9 ps at the fast corner once the routed wires were
extracted (``read_data_reg[24]`` back to itself), so repair is asked for a few picoseconds of hold
slack rather than 0. How much is explained under "Hold after layout" below.

``syn/pnr/corners.tcl`` runs on the finished layout. It counts signal nets without wires and
reports the worst setup and hold slack at each corner from the extracted parasitics. The router's
violation count is its last iteration's total. The equivalence checker then proves the routed
netlist (fill, decap and tap cells left out) equal to the RTL. The reference is written by the
same synthesis run that wrote the netlist, so an edit to the RTL during layout cannot show up as a
difference, and the run's inner stages serve as hints. Where the reference holds an x (an
undefined value, or a read past the end of a vector), the check lets it take any value.

Synthesis of the units
----------------------

The figures below are from ``make synth-unit DESIGN=<unit> NS=8`` on each unit's latest RTL,
except tg_cdc, tg_demap, tg_seq and tg_csr, whose figures are from the earlier
``make synth-units NS=8`` (tg_demap and tg_csr from the synthesis step of their ``make pnr``
runs) and whose RTL changed little since. The slack is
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
     - 38,646
     - 6,439
     - +15
     - ``cfg_gsop_en`` to a GSOP product register (``p22_4_reg``)
   * - tg_cdc
     - 418,587
     - 68,947
     - +3
     - spectrum power term ``u_spec.g_term[23].low_reg`` to ``power_reg``
   * - tg_tr
     - 129,086
     - 23,804
     - -30
     - ``seq_ted_select`` to the detector difference ``u_gardner.diff12_reg``
   * - tg_mimo
     - 781,519
     - 96,677
     - +7
     - FIR adder tree, stage 1 to stage 2
   * - tg_srcmon
     - 61,771
     - 8,033
     - +38
     - registered input ``y_reg`` to the correlation product ``prod_reg``
   * - tg_foe
     - 69,866
     - 10,067
     - +74
     - inside the rotator's derotation
   * - tg_cpr
     - 306,683
     - 62,889
     - +20
     - a registered copy of the window size through the shifter to a 21-bit window difference
   * - tg_frm
     - 11,184
     - 2,323
     - +23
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

The pre-rotator (``tg_foe_prerotator``) sits in tg_top between tg_ingress and tg_cdc and was
synthesized on its own with ``make synth-unit DESIGN=tg_foe_prerotator``. At NS = 8 it has 43,152
cells, 4,186 of them registers, and misses the clock by 6 ps on the path from the ``in_valid``
port through the phase register's enable. An earlier version, before the cold start also cleared
that register, met the clock with 10 ps to spare, its latest path then being a lane's 12 x 14
product. At NS = 128 (the earlier version) it has 682,075 cells, 63,140 of them registers, and
misses by 19 ps in a lane's 12 x 14 product. Splitting each product into two partial products in
separate stages, as tg_cdc does, and registering ``in_valid`` ahead of the phase would give both
paths room. tg_foe itself has not been synthesized since the pre-rotator's word moved into it.

Synthesis at full size
----------------------

``make synth`` runs one synthesis stage for each unit at ``NS = 128`` and one for the top-level
logic of tg_top, in which the units are black boxes. The pre-rotator is not a stage of its own
yet, so it is part of the top-level logic, and the top-level figures below are from before it. Each stage writes its netlist, its reports
and a one-line result below ``build/synth_ns128/<block>/``, and make skips a stage whose result is
newer than its sources. A stage that was stopped (or a machine that was switched off) therefore
costs only that stage, and ``make synth`` can be called again on another machine with 8 or 2
cores (``SYNTH_THREADS``, 4 by default). A stage that fails or leaves no result makes the table
fail. Every stage runs under a memory limit of 12 GB (``SYNTH_MEMORY_KB``).

Modules with many identical places, listed in ``syn/repeated_modules.txt``, keep their ports and
are built once, however many places they have. These are the two polarization slices of tg_cdc,
tg_cpr, tg_demap and tg_frm, the 65 Farrow interpolator slots of tg_tr, and the per-lane window
trees, arctangents, derotators and counters.
Each is timed for the least time that any of its places leaves it. A module that is fed
constants (the twiddle multipliers of the FFT, or the sine table of a fixed test phase) is not in
the list, because constants do not pass into a module that is built once.

The figures are the estimate of the layout at the slow corner, with the port budgets of the SDC
at every unit. The whole is the sum of the units and the top-level logic, and its slack is the
worst of theirs. Paths between units are therefore timed against the port budgets, not end to
end. The CPU time is that of four threads, and the wall time that of a shared machine under a load
of 25 to 60.

.. list-table:: Units at NS = 128 (``make synth``)
   :header-rows: 1

   * - Block
     - Cells
     - Registers
     - Area (um2)
     - Worst slack (ps)
     - CPU (s)
     - Peak memory
   * - tg_seq
     - 595
     - 72
     - 74
     - +235
     - 1
     - 0.1 GB
   * - tg_csr
     - 15,234
     - 3,936
     - 2,166
     - +17
     - 4
     - 0.2 GB
   * - tg_frm
     - 244,282
     - 24,267
     - 30,956
     - -95
     - 131
     - 0.9 GB
   * - tg_demap
     - 269,835
     - 35,133
     - 41,618
     - -36
     - 35
     - 0.7 GB
   * - tg_ingress
     - 467,352
     - 69,334
     - 67,301
     - -73
     - 180
     - 1.9 GB
   * - tg_srcmon
     - 674,854
     - 70,491
     - 97,745
     - -368
     - 179
     - 2.0 GB
   * - tg_foe
     - 918,341
     - 82,856
     - 118,889
     - -346
     - 188
     - 1.8 GB
   * - top-level logic
     - 16
     - 1
     - 1
     - +112
     - 4
     - 0.2 GB

tg_cdc, tg_tr, tg_mimo and tg_cpr have no figures yet. The first run of tg_cdc stopped at once,
because its coefficient banks are arrays of 29,696 bits and synthesis refuses an array of more
than 4,096 bits as a memory unless told to build it from flops, which the architecture intends.
The synthesis script now allows that. The first run of tg_tr was killed after 452 s of CPU at
4.2 GB, when the shared machine ran out of memory, not at the stage's own limit. It runs again
with the 65 Farrow slots built once. tg_mimo and tg_cpr were still running when this table was
written, so the whole has no total yet. The seven units above took 12 minutes of CPU together,
and their peak memory stayed under 2 GB. The time for the whole on a quiet machine is therefore
set by tg_cdc, tg_tr, tg_mimo and tg_cpr, whose NS = 8 builds were already the largest.

The latest paths at NS = 128 are these. All of them run from a unit input or from a wide bank of
registers into a product, a wide compare or a long sum, which is the kind of path listed under
"Failing paths" below.

.. list-table:: Latest paths at NS = 128 (``make synth``)
   :header-rows: 1

   * - Unit
     - Start and end
     - Slack (ps)
   * - tg_frm
     - ``u_hunt_y/diff_prev_reg[19]`` to ``u_hunt_y/part_a_reg[0][3]``, inside the header hunt
     - -95
   * - tg_demap
     - ``in_x_data[145]`` (input) to the monitor's ``u_mon.error_reg[20][10]``
     - -36
   * - tg_ingress
     - ``cfg_gsop_en`` (input) to a GSOP product register ``g_matrix[0].g_sample[104].p22_4_reg``
     - -73
   * - tg_srcmon
     - ``in_y_data[1515]`` (input) to the correlation product ``prod_reg[21478]``
     - -368
   * - tg_foe
     - ``cfg_coarse_avg_log2[3]`` (input) to the coarse sum ``u_coarse.sum_pos_reg[37]``
     - -346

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
     - ``seq_ted_select[0]`` (input) to ``u_gardner.diff12_reg[1][26]``
     - -30
     - the detector's channel selection (a sum or difference of the two polarizations) and the
       symbol difference behind it. Registering the select at the unit input meets the path but
       moves the mode change by one cycle, which the bit-true model of tg_tr does not follow yet,
       so it is not in the design.

The paths that missed in the earlier measurement are fixed in the RTL: the freewheel mute and the
lock threshold products of tg_tr (registered inputs and two-stage products), the test-phase
products and the window compare of tg_cpr (an input register and shared running-sum windows with
a registered copy of the window size per column), the step shift, the saturation OR and the FIR
adder tree of tg_mimo (rounding folded into the multiplier stage, grouped flags and carry-save
trees), and the correlation product of tg_srcmon (registered inputs), which now meets setup by
67.9 ps after layout.

The common fix is a register on the unit input before a product, a wide compare or a long sum,
and a registered per-leaf decode of configuration inputs.

The whole of tg_top at NS = 8 misses by 110 ps. That figure comes from the earlier form of
``make synth SYNTH_NS=8``, which synthesized tg_top flat in one run. There the unit inputs come
from registers of the unit before, and the latest path lies in tg_mimo's FIR adder tree
(``u_mimo.u_fir.g_sum[5].u_tree_im.sum1_reg[417]`` to ``sum2_reg[124]``), which the unit run also
shows at -18 ps.

Hold after layout
-----------------

The 50 ps clock uncertainty also applies to hold, so nearly every short register-to-register path
needs hold buffers (tg_csr has 3,400 to 3,800 endpoints below the margin after clock tree synthesis). Hold repair
adds at most one buffer for every five cells in each call, and stops there. The margin decides how
far that budget goes, because repair pads every endpoint up to the margin, also those that already
meet hold with a little to spare. The table gives the fast-corner result of tg_csr for three
margins (``make pnr DESIGN=tg_csr NS=8`` with ``HOLD_SLACK_MARGIN`` given on the command line).

.. list-table:: tg_csr at NS = 8 and the hold margin
   :header-rows: 1

   * - Margin
     - Buffer limit reached
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - 20 ps
     - yes
     - +222.9
     - +49.8
     - +532.2
     - **-3.7**
   * - 50 ps
     - after clock tree synthesis and after global routing
     - +235.0
     - +41.1
     - +567.0
     - **-6.7**
   * - 5 ps
     - after clock tree synthesis only
     - +282.0
     - +67.5
     - +561.1
     - +4.0

With 5 ps the repair after global routing met every endpoint with 2,153 buffers, below its limit,
and 4 ps of that margin survived extraction. ``syn/pnr/config.mk`` therefore sets 5 ps. The run
with 5 ps routed all 21,995 signal nets with no router violation, and the routed netlist was
proved equivalent to the RTL (layout 702 s, equivalence check 189 s, with two threads each). The
other units were laid out with 20 ps and have not been run again with 5 ps.

Simulation at full size
-----------------------

At ``NS = 128`` the testbench is built with the units and the polarization slices of tg_cdc and
tg_cpr as hierarchical blocks of the simulator (``dv/tb/full_size.vlt``). Each block is translated
and compiled on its own, in parallel with the others, and once for all of its identical places.
tg_demap stays inline, because the top-level checker reads two of its internal signals. The
build runs under a memory limit of 12 GB for each process (``TOP_MEMORY_KB``), and make prints its
wall time and peak memory. At ``NS = 8`` the same blocks gave the same result on the clean test
as the flat build, at about the same rate per CPU second.

.. list-table:: Testbench builds and runs
   :header-rows: 1

   * - Make target
     - Result
   * - ``make top-test NS=8 TEST=clean TOP_HIER="--hierarchical dv/tb/full_size.vlt"``
     - clean test passed, 40,000 cycles in 6.2 s of CPU (about 6,400 cycles per CPU second),
       lock at cycle 11,142
   * - ``make top-build NS=128``
     - not finished in the time available (see below)
   * - ``make full-top`` and ``make full-rate``
     - not run, because the build had not finished
   * - ``make unit-cdc NS=128``
     - all 17 checks passed, among them ``fft_bins`` (max 3.17 LSB of the 20-bit bins),
       ``unit_reproduce`` (178,688 samples within 1 LSB, 178,075 exact), ``cd_filter`` (max
       1.24 LSB) and ``bank_swap`` under traffic, in 17 minutes of CPU for build and run
       together (49 minutes of wall time), with a peak of 1.2 GB

The full-size build translated every block in parallel and had compiled tg_ingress, tg_tr,
tg_mimo, tg_srcmon, tg_foe and tg_frm after one hour on the shared machine, with no process above
2.4 GB. The blocks left were the polarization slices of tg_cdc and tg_cpr, above all the blind
phase search (``tg_cpr_bps``, 143 C++ files), and then tg_cdc, tg_cpr and the top level. Its
processes had a small share of the CPU throughout, so the hour says little about a quiet machine
with 8 cores. Note that Verilator 5.052 writes the rule that translates a block with two targets,
so a parallel make translates each block twice at the same time. That doubles the memory of the
translation (tg_cpr took 3.9 GB twice) and is the first thing to remove from this build.

``make full-top`` builds the testbench at ``NS = 128`` and runs the clean DP-QPSK channel at
20 dB with 10,000 ps/nm of CD (case ``clean_cd``) through the product framing. It checks frame
lock, every payload bit, ``m_axis_tlast`` on every 63rd beat and no suspect beat after lock, and
prints the cycle of the first beat. ``make full-rate`` runs the 8,192-cycle smoke test at
``NS = 128`` and prints the simulation rate.

``make unit-cdc NS=128`` builds the tg_cdc unit testbench at full size and runs all of its
checks, against numpy.fft on the 1,024-point transforms. It is not in the regression list,
because its build and run take 17 minutes of CPU, more than CI can spare.

Lint and elaboration at full size
---------------------------------

``make lint`` runs Verilator and slang on tg_top at ``NS = 8`` and ``NS = 128``, four runs side by
side (``LINT_JOBS``), and prints the wall time, CPU time and peak memory of each. At full size
nearly all of the time goes into a few units. The table gives each unit alone at ``NS = 128``
(``make lint-verilator-128 lint-slang-128 LINT_TOP=tg_foe``). It was measured on the shared
machine, so the wall times carry its load.

.. list-table:: Lint of each unit alone at NS = 128, wall time in seconds on the shared machine
   :header-rows: 1

   * - Unit
     - Verilator
     - slang
   * - tg_seq
     - 7
     - 1
   * - tg_csr
     - 10
     - 2
   * - tg_frm
     - 34
     - 1
   * - tg_demap
     - 24
     - 1
   * - tg_ingress
     - 61
     - 3
   * - tg_srcmon
     - 20
     - 1
   * - tg_foe
     - 336
     - 485
   * - tg_cdc
     - 2,278
     - 67
   * - tg_tr
     - 117
     - 6

The machine ran at a load of 25 to 60 on its 8 cores during these runs, so the wall times are
several times the CPU times and are good for comparing units, not for the budget of CI. At
``NS = 8`` the Verilator lint of tg_top took 38 s of CPU in 142 s of wall time, and slang 6 s
(``make lint-verilator-8 lint-slang-8``). tg_foe costs both tools far more than its size
suggests, and tg_cdc costs Verilator most of all. tg_mimo and tg_cpr were not measured in the time
available, and neither was ``make lint`` as a whole at ``NS = 128``. Verilator's hierarchical
blocks do not shorten its lint. With ``--hierarchical`` and the blocks of ``dv/tb/full_size.vlt``
the lint of tg_top at ``NS = 8`` took the same CPU time (37 s), so ``make lint`` does not use them.

``make elab`` fails on a read that can pass the end of a vector, which is x in simulation and any value in the netlist. On the current RTL it stops at ``NS = 8`` with ten
such reads: the lane deskew of tg_ingress, the Gardner channel selects and ``wr_pairs`` of tg_tr,
the two ``buf3`` reads of tg_tr, the pilot reads of tg_frm, the timeout table of tg_seq and the
counter read mux of tg_csr. At ``NS = 128`` the same ten appear, and an eleventh in the row read
of the RAM wrapper (``g_macros.rd_rows``), which maps to macros only at full size.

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

At full size, ``make synth`` finished for seven of the eleven units and the top-level logic.
tg_cdc, tg_tr, tg_mimo and tg_cpr were still being synthesized, so the whole has no total and no
worst slack yet. The testbench build at ``NS = 128`` had not finished, so neither the clean
full-size test (``make full-top``) nor the simulation rate (``make full-rate``) has been
measured. ``make lint`` was not timed as a
whole at ``NS = 128``, and tg_mimo and tg_cpr were not linted alone.

Synthesis of every unit was run at NS = 8. tg_cdc took 6 minutes, tg_mimo 12 and tg_cpr 18, with
four threads. tg_top at NS = 8 was synthesized flat in 26 minutes, to 2,379,862 cells (376,293
registers, 349,166 um2), and misses the clock by 110 ps (see above).

The equivalence checks of tg_csr and tg_demap let an x in the reference take any value. The
tg_csr x came from a read past the end of ``counts``, which is now bounded, and its check has not
been run again since. The tg_demap reference holds x in the ``fraction`` of its log2 units
(``u_mon``).

