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

``syn/constraints.sdc`` is the one SDC for synthesis and layout of tg_top and of every unit. The
chip ports of tg_top (the ADC lanes, APB, AXI4-Stream, ``irq`` and ``rst_n``) keep the same
budgets wherever they appear, on tg_top or on the unit that holds them. The ports between units
get budgets that add up to the period, so a path from a register in one unit to a register in the
next is timed in two parts whose sum fits the clock, although each unit is synthesized and laid
out alone.

.. list-table:: Budgets of the SDC
   :header-rows: 1

   * - Constraint
     - Value
   * - clock period
     - 1,875 ps
   * - clock uncertainty
     - 50 ps, setup and hold
   * - chip input delay, max and min
     - 500 ps and 50 ps
   * - chip output delay, max and min
     - 500 ps and 50 ps
   * - unit input delay, max and min
     - 700 ps and 50 ps
   * - unit output delay, max and min
     - 1,225 ps and 50 ps
   * - timing exceptions
     - none

A unit output must settle 600 ps after the clock edge at the unit's ports (1,875 - 50 - 1,225).
That is room for a register and its wire, because the synthesis estimate charges the insertion
delay of the unit's clock tree, and of a clock gate in front of the register, to every output
(about 380 ps for the registers behind tg_srcmon's clock gate, whose outputs missed a 500 ps
budget by 77 ps). The estimate gives the same delay back to every input of the unit that reads
the output, and that unit starts its path at 700 ps, so it has 1,125 ps and its own insertion
delay. The 100 ps between the two budgets are for the wires and gates of tg_top between units,
such as the OR of ``src_ok`` into tg_foe's suspect flag. An input that feeds a multiplier, a wide
compare with a large fan-out or a long sum must be registered first.

A path that crosses a unit without a register cannot meet these budgets, because it would reach
the output at 700 ps or later. A chip input that crosses a unit as a wire is the exception: it
arrives at 500 ps and has 100 ps to reach the output, as the coefficient address and data do on
their way from ``paddr`` and ``pwdata`` through tg_csr to tg_cdc. Where the design crosses a unit on purpose, the SDC splits the
period along the path. Each unit on it gets its own part, and the next unit starts where that
part and 100 ps of wires end.

.. list-table:: Paths that cross a unit, and their budgets
   :header-rows: 1

   * - Path
     - Part inside the unit crossed
     - Output delay
     - Input delay of the reader
   * - the coefficient write, decoded by tg_csr from the APB inputs and gated with tg_cdc's
       ``swap_pending`` (at 700 ps), to ``coef_wr_en`` of tg_cdc
     - 150 ps after 700 ps
     - 975 ps
     - 950 ps
   * - ``seq_fine_en`` through tg_foe to ``fine_lock`` (tg_csr) and ``out_suspect`` (tg_cpr)
     - 150 ps after 700 ps
     - 975 ps
     - 950 ps
   * - the lock inputs through tg_seq's output gate to ``out_enable`` and ``lock_down`` of
       tg_demap
     - 170 ps after 700 ps
     - 955 ps
     - 970 ps

The minimum delays are not split. Hold between units depends on the skew between the clock trees
of units that are laid out apart, which only a layout of tg_top can give, so these budgets do not
cover it.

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
the split equivalence check (see tools/)         the equivalence check in two steps, the routed
                                                 netlist against the synthesized one and the
                                                 synthesized netlist against the RTL
``make pnr-from-cts DESIGN=tg_tr NS=8``          the layout again from clock tree synthesis on
                                                 the placement of the last run
``make synth``                                   tg_top at ``SYNTH_NS`` (128 unless given), one
                                                 stage per unit, then the table of all of them
``make synth-block DESIGN=tg_cdc``               one stage of ``make synth`` alone
``make between-units``                           tg_top synthesized flat at ``NS = 8`` (the
                                                 netlist of ``make gate-synth``) and the worst
                                                 paths into each unit from the others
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

``syn/pnr/corners.tcl`` runs on the finished layout. It counts signal nets without wires, reads
the router's violation report and reports the worst setup and hold slack at each corner from the
extracted parasitics. It prints every figure and then fails if a net is open, if the router left
a violation, if any slack is negative, or if a figure is missing or cannot be read (no signal net,
no violation report or one in an unknown form, a corner without a timed path). ``make pnr`` also
fails if the router's count of its last iteration is missing or not 0. A failed check stops the
run before the equivalence check. The equivalence checker then proves the routed
netlist (fill, decap and tap cells left out) equal to the RTL. The reference is written by the
same synthesis run that wrote the netlist, so an edit to the RTL during layout cannot show up as a
difference, and the run's inner stages serve as hints. Where the reference holds an x (an
undefined value, or a read past the end of a vector), the check lets it take any value.

Synthesis of the units
----------------------

The figures below are from ``make synth-unit DESIGN=<unit> NS=8`` on each unit's present RTL
with the port budgets of the SDC above. The slack is
synthesis's estimate of the layout (wires, clock tree and port buffers) at the slow corner, so it
can differ from the layout's own result by some tens of picoseconds either way. Where a path
misses, synthesis relaxes the whole clock, so the other paths of that unit are then timed against
a longer period than the SDC's.

.. list-table:: Units at NS = 8
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Worst slack (ps)
     - Latest path
   * - tg_ingress
     - 39,378
     - 6,449
     - +31
     - the DC estimate ``dc_reg[2]`` through its own 34-bit add. The static timing before
       repair misses by 131 ps from a GSOP coefficient (``m21_reg``) to a product register
       (``p21_4_reg``), and every input path meets, the tightest (``rst_n``) by 98 ps
   * - tg_foe_prerotator
     - 43,416
     - 4,186
     - -21
     - a lane's input register ``g_lane[1].u_lane.y_im_reg`` to its 12 x 14 product
       (``u_rotate_y.im_cos_reg``)
   * - tg_cdc
     - 442,217
     - 69,584
     - +28
     - the block cycle of the accumulators (``tag_reg``) to an output register of tg_cdc_acc
       (``u_pol_x.g_acc[51].u_acc.out_data``)
   * - tg_tr (every register kept)
     - 206,948
     - 40,071
     - -23
     - the tone sums (``u_tones.tone16_reg`` to ``group17_reg``) by the timing of the whole,
       where the estimate's own path list meets them by 5.6 ps. No path of the sum tone's power
       products is among the worst, and the layout meets every path
   * - tg_mimo
     - 864,784
     - 111,210
     - -40
     - ``centroid_out_reg`` to the output ``mimo_centroid`` (see the port table below). Every
       path inside the unit meets, the latest with 15.8 ps to spare, from a FIR tap copy
       (``u_fir...taps_reg``) to a tap product. The kept FIR symbol module's own list, which
       models its window port with a buffer, has that product at +1.7 ps. The static timing
       before repair gives -205 in a gradient lane product
   * - tg_srcmon
     - 68,346
     - 9,731
     - +4
     - window sum ``acc_reg`` within itself
   * - tg_foe
     - 70,078
     - 10,157
     - +7
     - ``seq_fine_en`` (input) to the output ``out_suspect``, a path that crosses the unit
   * - tg_cpr
     - 306,170
     - 63,107
     - -5
     - the register ``out_valid_reg`` to the output ``out_valid`` (see "Paths between units")
   * - tg_frm
     - 14,852
     - 3,503
     - +4
     - the Y offset ``u_lock.offset_y_reg`` to the output ``pilot_lane_y``
   * - tg_demap
     - 29,995
     - 7,151
     - +24
     - the monitor's accumulator ``u_mon.acc_s1_reg`` within itself
   * - tg_seq
     - 644
     - 79
     - +2
     - ``los`` (input) to the output ``out_enable``, the output gate
   * - tg_csr
     - 14,713
     - 3,845
     - 0
     - ``s_apb_pwdata`` to the output ``cdc_coef_wr_data``, a wire through the unit

Paths between units
-------------------

Each unit run times its own part of every path between units against the budgets above. The
paths that miss their budget at ``NS = 8`` are listed below, each in the unit that holds it. The
paths that cross a unit on purpose meet their shares: tg_csr's coefficient write enable by
12 ps and its coefficient data from ``pwdata`` with 0 ps to spare, tg_seq's output gate by 2 ps
(``los`` to ``out_enable``), tg_demap's ``lock_down`` to ``m_axis_tuser`` by 190 ps and
tg_foe's ``seq_fine_en`` to ``out_suspect`` by 7 ps. The decoded commands of tg_seq meet the
output budget with 65 ps to spare.

.. list-table:: Unit ports that miss their budget at NS = 8 (``make synth-unit``)
   :header-rows: 1

   * - Unit
     - Path
     - Slack (ps)
     - Cause
   * - tg_mimo
     - ``centroid_out_reg`` to ``mimo_centroid``
     - -39.7
     - plain register outputs on the free-running clock, whose clock tree the estimate charges
       to the output budget. In the run before, ``mimo_lock``, ``out_suspect``, ``out_valid`` and
       ``tap_saturated`` missed by 34.5 to 35.5 ps in the same way
   * - tg_cpr
     - ``out_valid_reg``, ``lock_reg``, ``out_suspect_reg`` and the derotators' ``out_im_reg``
       to ``out_valid``, ``cpr_lock``, ``out_suspect`` and ``out_y_data``
     - -4.9, -4.3, -4.1, -2.8
     - plain register outputs on the free-running clock. The estimate charges that tree 49 ps
       for up to 35 registers and 40% more for each doubling, and it now carries the 192 output
       data registers. Behind the clock gate the same outputs missed by 39 ps
   * - tg_tr
     - ``u_repack.fill_reg`` to ``repack_fill``, ``lock_reg`` to ``tr_lock``, ``freq_reg`` to
       ``tr_freq``
     - -104, -46, -23
     - plain register outputs, whose clock tree the estimate charges more than the 600 ps allow.
       Synthesis also shares ``fill_reg`` with the re-packer's read base, so it drives 49 inputs
       inside the unit besides the port. Runs of nearly the same RTL gave -20 to -104 ps for
       ``repack_fill``

The pre-rotator missed by 90 ps on the same path as tg_foe, from ``in_valid`` to ``phase_reg``.
Its sum is now a kept net, so the enable only selects the register's next value, and the unit's
latest path is a lane product inside it (-21 ps, see its row above). tg_foe missed by 156 ps on
that path. Its loop registers, the phase among them, now sit behind a clock gate of their own
whose enable is ``in_valid`` or reset, so ``in_valid`` no longer enters their logic. The register
outputs of tg_tr and tg_cpr miss because the estimate charges their clock trees, 450 to 480 ps
deep behind the clock gates, to the output budget, which no change to the logic shortens. The
budgets of all other unit ports are met.

``make between-units`` times the same paths end to end in tg_top, synthesized flat at
``NS = 8``. On the present RTL the netlist has 2,044,508 cells, 311,321 of them registers, and
296,161 um2. By the estimate it misses the clock by 97 ps inside tg_mimo, from ``step_select_q``
to ``u_taps.sat_toggle_reg``. A clock that is out of reach makes synthesis aim at the period it
can reach for the whole netlist, so other paths are built slower than the SDC asks. The synthesis
and the reports took 20:18 of wall time with three threads and 7.5 GB. The table gives the worst
endpoint in each unit that starts at a register of another unit, and every one meets the clock.
These figures come from the static timing of the netlist, which buffers no large fan-out and is
therefore more pessimistic than the estimate.

.. list-table:: Worst path into each unit in the flat tg_top at NS = 8 (``make between-units``)
   :header-rows: 1

   * - Into
     - From
     - Slack (ps)
   * - tg_mimo (``metric_sum_reg``)
     - tg_csr, ``quiet_reg``
     - +20.6
   * - tg_tr (``u_determinant.smoothed_reg``)
     - tg_seq, ``state_reg``
     - +103.6
   * - tg_demap (``u_llr_x.metric_reg``)
     - tg_frm, ``u_pilot.out_x_reg``
     - +350.6
   * - tg_cpr (``u_unwrap_y.diff_reg``)
     - tg_csr, ``u_config.active_reg``
     - +525.9
   * - tg_frm (``u_lock.u_table_y.entry_count_reg``)
     - tg_seq, ``state_reg``
     - +540.2
   * - tg_seq (``units_reg``)
     - tg_ingress, ``los_reg``
     - +544.6
   * - tg_foe (``u_coarse.sum_pos_reg``)
     - tg_seq, ``state_reg``
     - +611.8
   * - tg_ingress (``u_gsop.mul_b_reg``)
     - tg_csr, ``quiet_reg``
     - +643.2
   * - tg_cdc (coefficient bank)
     - tg_csr, ``captured_reg`` through the coefficient write
     - +644.4
   * - tg_csr (``read_data_reg``)
     - tg_cdc, ``u_coef.pending_reg``
     - +650.4
   * - tg_srcmon (``wlog_reg``)
     - tg_csr, ``quiet_reg``
     - +942.8
   * - tg_prerotator (``phase_reg``)
     - tg_seq, ``state_reg``
     - +1,099.6

tg_ingress had missed by 407.7 ps on the path from the active DC shift in tg_csr. Bit 1 of the
shift selected the arithmetic shift of the DC step, ``(mean - dc) >>> cfg_dc_shift``, and the
shifted step was added to ``dc_reg`` in the same cycle through a 34-bit carry chain. tg_ingress
now registers ``cfg_dc_shift`` as it enters the unit, so tg_csr's active copy reaches only that
register, and its worst path from another unit ends in the GSOP multiplier input instead.

tg_foe registers ``cfg_fine_shift`` as it enters the unit, so tg_csr's active copy reaches only
that register and not the fine step's shifter.

The pre-rotator (``tg_foe_prerotator``) sits in tg_top between tg_ingress and tg_cdc and is
synthesized on its own, as its row above shows. At NS = 128 with the kept phase sum and the
present budgets (``make synth-block DESIGN=tg_foe_prerotator``, 1:26 of wall time with three
threads, 1.7 GB) it has 685,225 cells, 63,142 of them registers, and misses by 32 ps in a lane's
12 x 14 product (``g_lane[81].u_lane.y_im_reg`` to ``u_rotate_y.im_cos_reg``). An earlier
version missed there by 19 ps under the earlier budgets. Splitting each product into two partial products in separate stages, as
tg_cdc does, and registering ``in_valid`` ahead of the phase would give both paths room.

Synthesis at full size
----------------------

``make synth`` runs one synthesis stage for each unit at ``NS = 128`` and one for the top-level
logic of tg_top, in which the units are black boxes. The pre-rotator is a stage of its own. It
was synthesized alone with the present budgets (see Synthesis of the units), but not with the
rest of the table below, so the table has no row for it and the top-level figures are from
before it. Each stage writes its netlist, its reports
and a one-line result below ``build/synth_ns128/<block>/``, and make skips a stage whose result is
newer than its sources, the constraints, the list of repeated modules and the synthesis script. A
stage that was stopped therefore costs only that stage, and ``make synth`` can be called again on
another machine. A stage that fails or leaves no result makes the table fail. The stages run one
after the other, each under a memory limit (``SYNTH_MEMORY_KB``, 12 GB unless given) and with
``SYNTH_THREADS`` threads (4 unless given).

Repeated modules
~~~~~~~~~~~~~~~~

Modules listed in ``syn/repeated_modules.txt`` keep their ports and are built once, however many
places they have. The cell report of a stage (``cells.txt``) lists each of them once, with its
number of places in the module above it, so it shows directly that nothing was built twice. At
full size the large loops of the datapath are lane slices with the same parameters in every
place:

.. list-table:: Lane slices built once at NS = 128
   :header-rows: 1

   * - Unit
     - Module
     - Places
     - Contents
   * - tg_cdc
     - tg_cdc_pol
     - 2
     - the overlap-save datapath of one polarization
   * - tg_cdc
     - tg_cdc_scale
     - 256 in each polarization
     - coefficient product and saturation of one bin
   * - tg_cdc
     - tg_cdc_cross_lane
     - 256 in each cross-stage twiddle
     - twiddle multiply of one lane, the factor picked by block cycle
   * - tg_cdc
     - tg_cdc_acc
     - 768 in each polarization
     - accumulation, rounding and saturation of one kept output sample
   * - tg_cdc
     - tg_cdc_spec_term
     - 512
     - power and range masks of one bin
   * - tg_mimo
     - tg_mimo_fir_group
     - 16
     - four output symbols of the four-filter butterfly, X and Y, with their copies of the
       window and the taps
   * - tg_mimo
     - tg_mimo_grad_lane
     - 16
     - window delay line and gradient products of one gradient lane
   * - tg_cpr
     - tg_cpr_vv, tg_cpr_bps
     - 2 each
     - the fourth-power and blind phase search estimators of one polarization
   * - tg_cpr
     - tg_cpr_power, tg_cpr_bps_lane
     - 64 in each estimator
     - fourth power, or the 32 test-phase distances, of one symbol
   * - tg_tr
     - tg_tr_farrow
     - 65
     - one interpolator slot

The window sums, argmin trees, derotators and counters of the list are built once in the same way.
The butterfly and twiddle stages of the transforms and the spectrum sums of tg_cdc are in the
list as well, although each stage has only one place in a polarization. Built apart, no single
build holds a whole polarization, which is what ran tg_cdc out of memory at 11 GB in its first
full-size runs. A twiddle stage keeps its fixed factors inside it, because constants do not pass
into a module that is built apart. A multiplier by a constant is therefore never a lane slice.

Adder trees, the arctangent, the phase unwrap and the log2 units of tg_demap's monitor are not in
the list. Their ports sit in the middle of a path within one clock, and a module built apart gets
only a guessed share of that clock at its ports. In the first full-size runs such borders missed
by up to 40 ps in tg_cpr (arctangent and unwrap) and 15 ps in tg_mimo (adder tree outputs), and
the border between a log2 output register and the dB arithmetic behind it by 11 ps in tg_demap,
on paths that are short as a whole.

Results
~~~~~~~

The figures are the estimate of the layout at the slow corner. They were measured with the
earlier SDC, which gave every unit port the chip budgets of 500 ps, so a path between units could
use 1,325 ps on each side and was not timed as a whole. ``make synth`` has not been run with the
present budgets, which time each unit's part of such a path against a share that adds up to the
period. The whole is the sum of the unit stages and of the top-level stage. The units are black
boxes in the top-level stage, so every cell is counted exactly once. The slack of the whole is
the worst of the stages. Above 4 million cells (tg_cdc, tg_mimo and tg_cpr) synthesis times each module that is
built apart on its own, against its share of the period at its ports, and does not time paths
across those borders.

Wall time and peak memory are those of each stage, measured on a shared 8-core machine under a
load of about 20, with two threads (``SYNTH_THREADS=2``) and a limit of 11 GB
(``SYNTH_MEMORY_KB=11000000``). The wall time of the whole is the sum of the stages, which is what
``make synth`` takes when it runs every stage.

The rows of tg_demap, tg_srcmon and tg_foe are from ``make synth-block DESIGN=<unit>`` at
``NS = 128`` on the RTL with the fixes of the next section, with two threads and a limit of
9.9 GB, and the whole adds them in place of their earlier runs. Their wall times were taken with
the machine under a load of about 20 to 25.

.. list-table:: Stages at NS = 128 (``make synth``)
   :header-rows: 1

   * - Block
     - Cells
     - Registers
     - Area (um2)
     - Worst slack (ps)
     - Wall time
     - Peak memory
   * - tg_seq
     - 595
     - 72
     - 74
     - +235
     - 0:01
     - 0.1 GB
   * - tg_csr
     - 15,050
     - 3,936
     - 2,168
     - +2
     - 0:06
     - 0.1 GB
   * - tg_frm
     - 218,830
     - 43,047
     - 30,023
     - +8
     - 0:46
     - 0.6 GB
   * - tg_demap
     - 280,201
     - 40,470
     - 43,341
     - +41
     - 1:17
     - 0.6 GB
   * - tg_ingress
     - 474,052
     - 69,626
     - 68,024
     - -8
     - 3:46
     - 1.8 GB
   * - tg_srcmon
     - 708,133
     - 84,479
     - 103,255
     - +17
     - 6:29
     - 2.2 GB
   * - tg_foe
     - 778,863
     - 80,735
     - 105,409
     - +35
     - 3:36
     - 1.8 GB
   * - tg_cdc
     - 12,634,732
     - 1,924,545
     - 1,831,304
     - -30
     - 18:19
     - 6.0 GB
   * - tg_tr
     - 1,763,922
     - 322,081
     - 267,128
     - -8
     - 2:38
     - 1.6 GB
   * - tg_mimo
     - 7,678,108
     - 923,032
     - 1,161,541
     - +1
     - 13:08
     - 4.1 GB
   * - tg_cpr
     - 4,554,100
     - 886,386
     - 644,135
     - -40
     - 1:52
     - 3.3 GB
   * - top-level logic
     - 18
     - 1
     - 1
     - +11
     - 0:04
     - 0.2 GB
   * - whole
     - 29,079,612
     - 4,373,290
     - 4,253,370
     - -30
     - 51:46
     - 6.0 GB

The whole is the sum of the rows above, and its wall time is the sum of the stage times of
separate runs. tg_seq, tg_csr and tg_ingress come from the first call of ``make synth``, and every
other unit from its latest ``make synth-block DESIGN=<unit>`` run. tg_ingress (-8 ps from
``cfg_gsop_en`` into a GSOP product) was fixed after that call and met the clock by 30 ps when
synthesized again alone, so the worst path of the whole is tg_cdc's, at -30 ps. tg_frm's row is
from the RTL of commit ae200df (the alignment check), with two threads. Its worst path runs from
a lane offset through the lane rotator and the swap into the aligned block register. The stages of tg_cdc and tg_mimo were run again alone
(``make synth-block DESIGN=tg_cdc`` and ``DESIGN=tg_mimo``, ``NS = 128``) after the slice borders
described below were registered, with limits of 10.9 GB and 9.9 GB.

All stages together took 43 minutes (2,578 s) in the one call of ``make synth`` that gave the
first rows, and the largest stage, tg_cdc, took 17 minutes at a peak of 8.5 GB. The later stages
of tg_cdc and tg_mimo peaked at 6.0 and 4.1 GB. The earlier runs of tg_cdc, with only the
polarization and a few lane modules built once, ran out of memory at 11 GB after 6 and 19
minutes.

Full size under the present budgets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units that the paths crossing a unit on purpose run through, and the pre-rotator, were
synthesized again alone at ``NS = 128`` with the present port budgets
(``make synth-block DESIGN=<unit>``, three threads, four for tg_demap and tg_seq). The others were not.

.. list-table:: Stages at NS = 128 under the present budgets
   :header-rows: 1

   * - Block
     - Cells
     - Registers
     - Worst slack (ps)
     - Latest path, or the port path that misses
     - Wall time
     - Peak memory
   * - tg_seq
     - 644
     - 79
     - +2
     - ``los`` (input) to the output ``out_enable``, the output gate
     - 0:02
     - 0.1 GB
   * - tg_csr
     - 15,348
     - 3,937
     - 0
     - ``cdc_swap_pending`` to the output ``cdc_coef_wr_en``
     - 0:02
     - 0.1 GB
   * - tg_demap
     - 285,957
     - 40,568
     - +22
     - the monitor's ``u_mon.second_3_reg`` to the log2 of the variance
       (``u_mon.u_log_var.fraction_reg``)
     - 0:34
     - 0.7 GB
   * - tg_foe_prerotator
     - 685,225
     - 63,142
     - -32
     - a lane's 12 x 14 product, inside the unit
     - 1:26
     - 1.7 GB
   * - tg_cdc
     - 12,679,749
     - 1,924,545
     - -30
     - the inverse butterfly's combination add, inside the unit, as before. The coefficient
       write and read meet their budgets, and the register output ``active_bank`` misses by
       1.8 ps
     - 6:19
     - 6.2 GB

The output gate's path into tg_demap starts at registers. tg_seq takes tg_foe's lock register
without its gate (``fine_loop_lock``) and gates it with its own ``fine_on_reg``, the register
behind ``seq_fine_en``, so ``out_enable`` reaches tg_demap at 970 ps, where it came at 1,170 ps
through tg_foe's gate and missed by 80 ps. tg_demap's bit error counts then missed by 54 ps from
``in_x_data`` to ``header_errors_reg``, and their group sums now take a register stage of their
own.

Paths that miss at full size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every miss is listed with its slack by the estimate. A path that is called a border runs between
two modules that are built apart, and its slack is that of the share of the period that synthesis
gave one side. Such a path holds a clock-to-output, a wire and one multiplier stage as a whole.

.. list-table:: Paths that miss at NS = 128 (``make synth``)
   :header-rows: 1

   * - Unit
     - Start and end
     - Slack (ps)
     - Cause
   * - tg_tr
     - ``g_slot[0].u_farrow/mu_sq4_reg[12]`` to ``g_slot[0].u_farrow/c85_5_reg[26]``
     - -8
     - the product of ``mu^2 >> 10`` by ``85 mu`` (10 x 17 bits) in the Farrow's stage 5, not fixed
       yet. Before the taps times 85 moved ahead, the product by 85 of stage 7 missed by 69 ps, and
       the detector select (-73 ps) no longer shows (``make synth-block DESIGN=tg_tr``)
   * - tg_cdc
     - ``u_ifft`` butterfly, ``g_radix4.d02_re_reg`` to its output towards the next twiddle's
       input register (``tg_cdc_bfly``)
     - -30
     - the combination add of an inverse butterfly (28 bits) as one ripple chain, with about
       100 ps left to the twiddle's side of the border, not fixed yet
   * - tg_cdc
     - ``tag_reg[38]`` to the ``acc_cyc`` port of ``u_pol_x``
     - -12
     - a border: the block cycle of the accumulators drives 1,536 of them, not fixed yet
   * - tg_cdc
     - a bin power ``u_term/pos_term`` to the first node of the spectrum tree
       (``g_level[1]...pos_carry_reg``)
     - -10
     - a border in front of a 32-bit carry-select add, not fixed yet
   * - tg_cdc
     - ``bins_reg`` to the spectrum terms, the cross twiddle's output to the first butterfly,
       ``merge_cyc`` to the cross twiddle's input register, a fixed-twiddle sum
     - -8 to -5
     - borders without logic on the sending side, and one carry-select sum, not fixed yet
   * - tg_cpr
     - ``u_unwrap_y.unwrapped_reg[654]`` to the phase port of ``g_lane[40].u_derotate_y``
     - -12
     - a border in front of the sine table of ``tg_derotate``, which is built apart and shared
       with tg_foe, not fixed yet. It is the worst path of ``make synth-block DESIGN=tg_cpr``
       after the fix below (4,527,108 cells, 881,266 registers, 641,102 um2, 1:36 and 1.9 GB)

These were fixed in the RTL after the runs above, without a change of cycle behaviour. In tg_mimo
a FIR output register drove both the unit output and the MUCMA products of the gradient path
(-54 ps to ``u_grad.mucma_re_reg``, and -17 ps to ``out_y_data``). The gradient path now has its
own copy of the outputs. The one fresh flag of the step adaptation
selected every step level ahead of the step products (-49 ps from ``u_step.fresh_reg`` to
``u_step.part_reg``). Each of the 120 step components now has its own kept copy of the flag. In
tg_cpr the arctangent's output (-17 ps) and the unwrap's input (-40 ps) were borders of modules
built apart, and in tg_mimo the adder tree outputs (-15 ps). These modules are now built with their
callers. tg_cpr then missed by 20 ps from the first register of its symbol delay line into the
first products of ``tg_cpr_power``. Every ``tg_cpr_power`` now registers its own symbol beside its
products.

tg_foe, tg_srcmon and tg_demap were fixed in the RTL in the same way and synthesized again with
``make synth-block DESIGN=<unit>`` at ``NS = 128``. All three now meet the clock, with the figures
of the table above. In tg_foe the late input ``seq_coarse_run`` chose the operand of the word
sum and missed by 282 ps into ``word_reg``. Both clamped sums, the load and the transfer, are now
formed from registers, and the load only picks one of them. Both are kept nets, because
synthesis otherwise shares one adder between them and puts the choice of operand back in front of
it, as it did at NS = 8. The rotator's lane phases drove two
``tg_derotate`` per lane, each with its own sine table and rounding adder behind a module border
(-42 ps). Each lane now has one table for both polarizations and takes an index that is already
rounded, as the pre-rotator's lanes do. tg_foe then meets with 35 ps to spare, on the path from
the rotator's output registers into the fine detector's first products (``u_fine.ab_reg``).
Without the kept nets it met with 5 ps to spare.

In tg_srcmon each input register drove about fifteen multipliers and missed by 68 ps. Four kept
copies, one per pair of lags, still missed by 44 ps at one bit. Seven copies, one per lag, with
the three symbols kept from the vector before copied per lag as well, meet with 17 ps to spare.

In tg_demap the monitor added eight squares per stage and missed by 19 ps. Groups of four then
missed by 48 ps in the block sums, because synthesis built each stage as one chain of full adders
about 28 bits long. The squares are now summed as 12-bit low and high halves in two trees that
meet only in the window accumulator, so no tree stage carries more than 19 bits. That left an
11 ps miss on the border between a log2 output register and the dB arithmetic, and with the log2
units built with their caller tg_demap meets with 41 ps to spare.

A multiplier behind a border was the other kind of miss. Where a register in one module that is
built apart fed a multiplier in another, synthesis gave the register's side 100 to 140 ps, less
than a clock-to-output with its fan-out. tg_mimo missed by 43 ps from its window and tap
registers into the FIR symbols and by 29 ps from the symbols' gradient copies into the MUCMA
products (a run of ``make synth-block DESIGN=tg_mimo`` on the RTL above). So every multiplier in a
module that is built apart now starts at a register of that module, which loads the same next
value as the register it follows, on the same clock. tg_mimo's filter slice is now four output
symbols (``tg_mimo_fir_group``) with copies of their 21 window samples and of the taps, the
gradient copies of the outputs sit outside the slices, and each gradient lane registers its own
error terms, once per filter. In tg_cdc a butterfly or the cross merge hands its last register to
the twiddle behind it, and each coefficient product registers its rounded bin and its
coefficient, which the store now hands over unregistered. tg_mimo then met the clock with 1 ps
to spare, its latest path being the first adder stage of a FIR symbol.

The same run of tg_cdc missed by 34 ps on paths that are whole inside its slices. Synthesis built
every plain add of those slices as one ripple chain of full adders at about 53 ps a bit, so an
add of 32 bits took 1.7 ns. The sums of the fixed-twiddle products (-34 ps), the products by a
fixed twiddle themselves (-29 ps) and the 32-bit low words of the spectrum tree (-30 ps) missed
that way, and the inverse butterfly's rounding behind its combination (-14 ps) and the bin power
(-3 ps) as well. A product by a fixed twiddle is now registered as two carry-save rows per real
product, every such sum ends in a carry-select add (``tg_cdc_add``), and the inverse butterfly
adds its rounding constant in its first level. The second run of tg_cdc, whose figures are in
the table of stages, then missed by 30 ps. Those misses were gone, apart from a fixed-twiddle
sum at -5 ps and the spectrum tree's first node at -10 ps, but an inverse butterfly whose 28-bit
combination add had met by 8 ps missed by 30 ps in front of its twiddle, and the borders above
remained. The area grew by 8% between the two runs, from 1,698,397 to 1,831,304 um2, most of it
in the carry-save rows of the fixed twiddles. The first run of tg_cdc had 11,586,306 cells,
1,873,841 of them registers.

Layout of the units
-------------------

Each line comes from ``make pnr DESIGN=<unit> NS=8``. Slacks are in ps, after routing, from
extracted parasitics. Open nets are signal nets of two or more pins without a wire. The wall time
is that of layout and of the equivalence check, on a shared machine with four threads each. The
rows of tg_srcmon, tg_demap and tg_foe come from runs on the RTL of their full-size fixes, with
two threads (``IMPL_THREADS=2``) under a load of about 30. The row of tg_cpr comes from a run on
the RTL of commit 9747749, with three threads (``IMPL_THREADS=3``) under a load of 25 to 40, and
that of tg_ingress from the RTL of commit fee918b (the registered DC shift and the GSOP statistics
over all eight lane positions), with four threads under a load of about 35. The row of tg_tr is
from the RTL of commit fee918b, synthesized with every register kept under its source name, with
four threads for the layout and three for the check under a load of 11 to 16, and that of tg_frm
from the RTL of commit ae200df (the alignment check), with two threads, under the earlier SDC. The rows of tg_seq and tg_csr are from
runs with the present port budgets, three threads (``IMPL_THREADS=3``) at a load of about 20, in
which ``make pnr`` checked the figures and passed, and so is the first layout of the pre-rotator,
with its kept phase sum. tg_frm, tg_demap and tg_cpr were laid out on their present RTL and
budgets in the same way, and tg_frm and tg_demap pass. tg_cpr first missed setup at the slow
corner by 64.2 ps from its input ``cfg_mode`` into the unwrap's ``diff_reg``, a path that starts
at the 700 ps input budget and carried about 35 hold buffers against 389 ps of clock tree, as in
tg_tr. With the minimum input delay described below it passes (setup +54.5 and +306.1 ps, hold
+62.2 and +8.6 ps, 453,371 nets routed, routed netlist proved equal to the RTL). Every other row is from the earlier SDC, which gave each unit port the
chip budgets, and none of those units has been laid out again with the present ones. tg_seq's
worst setup path at both corners is now the output gate from ``fine_lock`` to ``out_enable``
under its share of the period, which is why its setup slack fell from +484.6 and +740.5 ps.
tg_csr's fell from +282.0 and +561.1 ps in the same way, its worst path now being the
coefficient data from ``s_apb_pwdata`` to ``cdc_coef_wr_data``, a wire through the unit.

tg_tr on the determinant detector misses hold at the fast corner by 0.2 ps, from a Farrow output
(``g_slot[1].u_farrow.g_real[0].g_point[0].y11_reg[2]``) through two buffers to a tone register
(``u_tones.now12_reg[1][0][2]``). Its repair after clock tree synthesis stopped at the buffer limit
with 42,916 hold buffers, the repair after global routing met the 5 ps margin with 6,897 more, and
detailed routing took 5.8 ps from that, as it took 11 ps from tg_cpr. The configuration now gives
tg_tr the 15 ps margin of tg_cpr. The equivalence check of the 5 ps layout was stopped after 1,050
s, with no verdict, to keep the memory of the runs in bounds while the tg_mimo layout held 10.7 GB.
The run with 15 ps, from clock tree synthesis on the same placement (``make pnr-from-cts pnr-report
DESIGN=tg_tr NS=8``), had not finished when this was written, and its equivalence check (the one-step
target of tools/) is still to be run. The earlier tg_tr on the summed detector (RTL
of commit 9747749, 144,866 cells) met every corner with 5 ps (setup +117.1 and +792.8 ps, hold
+51.0 and +3.8 ps).

A later tg_tr layout, with its register outputs on registers of their own and the minimum input
delay below, passes every timing and routing check (297,924 nets routed, no router violation,
setup +42.2 and +323.4 ps, hold +52.1 and +8.7 ps at the slow and fast corners), but its one-step
equivalence check ran out of its 1,800 s budget with 659 points undecided at 7.2 GB, and it was
made with a holdover rule since taken back (one select in front of the frequency register).
The present tg_tr, with the sum tone's power in the detector's reference and the mean frequency
in every holdover, was synthesized with every register kept, as tg_cdc is, so that the check can
find them by name. Its layout routes 314,340 nets with no router violation and meets both corners
(setup +32.8 and +321.6 ps, hold +61.9 and +8.8 ps). The repair after clock tree synthesis adds
45,431 hold buffers and the repair after global routing 6,951 more. The equivalence step of
``make pnr`` (a search from the kept names, without a reset) proves the routed netlist equal to the RTL in 626 s at a
peak of 5.1 GB. An earlier layout of the same RTL, from a synthesis that kept 156 more register
bits, was proved equal by the same job in 772 s. On that netlist a check that pairs the registers
one to one with the RTL's was refused, with or without leave for cloned clock gates, because some
register had no partner. The setup miss of the layouts before came from the minimum input
delay of 50 ps against an ideal launch clock, which padded ``rst_n`` and ``seq_freewheel`` with 8
to 30 hold buffers, and tg_cpr's ``cfg_mode`` misses the same way. Every unit input comes from a
register on the one balanced clock tree of tg_top, so its minimum input delay now counts 250 ps
of the sender's tree, and the chip ports keep 50 ps. tg_seq on its present RTL passes (setup
+42.2 and +107.8 ps, hold +55.6 and +7.6 ps) with the routed netlist proved equal to the RTL.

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
     - 0 of 1,182
     - 0
     - +48.8
     - +54.5
     - +86.1
     - +7.9
     - equivalent
     - 48 s and 4 s
   * - tg_frm
     - 0 of 21,550
     - 0
     - +271.6
     - +64.7
     - +426.0
     - +3.4
     - equivalent
     - 57 s and 5 s
   * - tg_csr
     - 0 of 22,451
     - 0
     - +51.1
     - +66.6
     - +75.5
     - +4.0
     - equivalent
     - 50 s and 16 s
   * - tg_foe_prerotator
     - 0 of 57,763
     - 0
     - +159.6
     - +63.4
     - +433.4
     - +4.4
     - equivalent
     - 325 s and 165 s
   * - tg_srcmon
     - 0 of 94,788
     - 0
     - +70.8
     - +59.1
     - +807.9
     - +4.8
     - equivalent
     - 548 s and 140 s
   * - tg_demap
     - 0 of 47,746
     - 0
     - +117.4
     - +58.8
     - +259.4
     - +4.5
     - equivalent
     - 124 s and 38 s
   * - tg_ingress
     - 0 of 55,742
     - 0
     - +130.4
     - +68.3
     - +423.6
     - +5.8
     - equivalent
     - 473 s and 349 s
   * - tg_foe
     - 0 of 92,122
     - 0
     - +18.4
     - +58.9
     - +623.8
     - +2.4
     - equivalent
     - 428 s and 229 s
   * - tg_cpr
     - 0 of 465,998
     - 0
     - -64.2
     - +58.5
     - +306.6
     - +7.9
     - not run, the layout check failed
     - 771 s
   * - tg_tr
     - 0 of 314,340
     - 0
     - +32.8
     - +61.9
     - +321.6
     - +8.8
     - equivalent
     - 574 s and 626 s

tg_cdc is now synthesized with every register that something reads kept under its source name,
so that the equivalence check can find each register by name. On its present RTL and budgets
``make synth-unit DESIGN=tg_cdc NS=8`` gives 455,134 cells, 78,229 of them registers (4:48 of wall
time with four threads, 3.0 GB), and the layout of that netlist (the flow step of ``make pnr``,
four threads at a load of 25 to 35) took 30:54 at a peak of 6.4 GB in detailed routing. The
routed unit has 531,797 cells besides fill and tap cells, 52,047 of them hold buffers from the
repair after clock tree synthesis, in 74,395 um2 at 55% utilization. All 621,181 signal nets are
routed with no router violation, and the per-corner report passes: setup +24.3 ps and hold
+65.1 ps at the slow corner, setup +267.3 ps and hold +5.1 ps at the fast corner. The worst
setup path runs from the coefficient read register ``u_coef.coef_rd_data`` behind 377 ps of clock
tree to the output ``coef_rd_data``. The repair after global routing still saw it 58.6 ps short
by its estimate of the wires, and the extracted parasitics meet it. The equivalence step of
``make pnr`` proves the routed netlist equal to the RTL. Its job matches registers by a search
that starts from the kept names, without a reset. That step for tg_cdc at NS = 8 (``make pnr``)
with three threads and an 8 GB memory budget took 3,825 s of wall time and 2,533 s of CPU at a
peak of 6.1 GB, at a load of 20 to 35. A job that pairs the registers one to one is refused on
this netlist, because synthesis drops 1,676 low bits of the fixed twiddle products that no output
needs, and the reference wires them into the logic of kept registers. The earlier layout below is
kept for its stage times.

tg_cdc was laid out by ``make pnr DESIGN=tg_cdc NS=8`` with three threads on the RTL of commit
ba47a2d, whose tg_cdc and tg_mimo are those of commit a23ad61, at a load of 30 to 40 on the
shared 8-core machine. Its synthesis step gave the 439,920 cells above, and the routed unit has
542,482 cells besides fill, tap and decap cells, in 72,865 um2 at 57% utilization. The layout took
7,111 s of wall time at a peak of 6.5 GB (detailed routing). Its per-corner report and its
equivalence check were started by hand after the layout, side by side, because the make run had
been stopped during the layout to give the check a longer budget (``EQ_WALL=4000``). The RTL of
tg_cdc has not changed since, and the reference written from the RTL of commit 7981f20 is the
same as that of the layout run, so the checks below take that routed netlist.

.. list-table:: tg_cdc at NS = 8
   :header-rows: 1

   * - Open nets
     - Router violations
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Equivalence
   * - 0 of 627,177
     - 0
     - +79.6
     - +40.2
     - +765.6
     - +5.8
     - see below

The latest path at the slow corner runs from the input ``coef_addr[0]`` to the coefficient read
register ``u_coef.coef_rd_data[19]``. The stages took these times.

.. list-table:: tg_cdc at NS = 8, stages of the layout
   :header-rows: 1

   * - Stage
     - Wall time
     - Peak memory
     - Result
   * - floorplan and I/O placement
     - 6 min
     - 0.8 GB
     -
   * - global placement
     - 30 min
     - 3.5 GB
     -
   * - resizing and detailed placement
     - 17 min
     - 2.5 GB
     -
   * - clock tree and its repair
     - 44 min
     - 4.2 GB
     - setup +52.7 ps, hold +6.8 ps (``u_pol_x.bins_reg[467]``) with 68,963 hold buffers, by
       placement parasitics
   * - global routing and its repair
     - 13 min
     - 4.5 GB
     - setup +120.0 ps after its repair
   * - detailed routing
     - 3 min
     - 6.5 GB
     - 0 violations

The check of the routed netlist against the RTL in one step (the one-step target of tools/
with ``EQ_WALL=4000 IMPL_THREADS=3``) ran out of its wall budget with no verdict: 4,001 s of wall time,
975 s of CPU on three threads at a load of 33 to 40, and a peak of 9.7 GB. It wrote no step into
its certificate folder, where the earlier run, on a machine less loaded, had written its first step
after 19 minutes and 5,749 steps when it was stopped at 23 minutes. So on the loaded machine the
check did not get past its set-up, which has much to map. The reference holds 79,901 register bits
and the routed netlist 69,583. The synthesis ladder lists 69,584 registers as kept, 5,437 as merged
with an equal register, 3,980 as constants, 616 as unread and 288 as twins. The ladder ends at the
synthesized netlist, while the routed one adds 68,963 hold buffers and resizes cells, so its last
step has no hint. The router also removed one register whose output nothing reads
(``u_pol_x.u_inverse_twiddle.g_lane[2].g_cross.u_lane.u_mul.rr_low_reg[0]``).

The check is therefore split at the synthesized netlist (the split target of
tools/). Its first step proves the routed netlist equal to the synthesized one register by
register, which needs no hints because the router renames no register. Its second step proves
the synthesized netlist equal to the RTL, with a ladder that ends exactly at that netlist.

.. list-table:: tg_cdc at NS = 8, the split equivalence check
   :header-rows: 1

   * - Step
     - Result
     - Wall time, CPU, peak memory
   * - routed netlist against synthesized netlist
     - equivalent, register by register (69,584 and 69,583 registers, the one without a reader
       is a compare point of the synthesized netlist alone)
     - 109 s, 67 s, 1.6 GB (and 157 s in the make run)
   * - synthesized netlist against RTL (``EQ_NETLIST``, ``EQ_WALL=4000``)
     - no verdict, the wall budget ran out
     - 4,001 s, 997 s on three threads, 4.8 GB

The second step needs half the memory of the check in one step, and its certificate folder held
nine files when the budget ran out, against two. But it got the same 1,000 s of CPU in 4,000 s of
wall time, at a load of 17 to 27. So that routed netlist was proved equal to the synthesized one,
and the synthesized netlist was not proved equal to the RTL.

The second step was run again on the present RTL with both resets named (``rst_n`` and
``csr_rst_n`` held low for two cycles), on a netlist of 442,217 cells that meets the clock by
28 ps by the estimate, with ``EQ_WALL=4200``, ``EQ_RSS=7`` and three threads. It gave no verdict
either. The walk of the synthesis stages passed its share of the budget after about 1,700 s, the
check started again on the flat netlists without it, and the memory budget ran out after 3,603 s
of wall time at a peak of 6.2 GB. So naming the resets did not bring the proof within an hour and
7 GB, and that synthesized netlist was not proved equal to the RTL. Keeping every register under
its source name, as above, is what brought the check within its budget.

The hold repair after the clock tree found 26,553 endpoints below the margin. The worst,
-392.6 ps, was ``u_pol_x.history_reg[0][26]``, the first history register of the input vector,
whose D input depends only on unit inputs (``in_x_data`` and the enable ``in_accept``, which is
``rst_n && in_valid`` and fans out to every history and block register of both polarizations).
It stayed there for 18 passes, while repair reported rows packed too tightly for the padding
that it wanted, and was met in the three passes after that. The 5 ps margin was enough for
tg_cdc, so the configuration gives it no margin of its own.

tg_mimo was laid out by ``make pnr DESIGN=tg_mimo NS=8`` with four threads on the RTL of commit
7981f20, at a load of 17 to 40. Its synthesis step gave 784,855 cells, 97,113 of them registers,
and misses the clock by 218 ps by the estimate (see "Failing paths"). The layout was still
running when this was written. Its floorplan and global placement took 45 minutes at a peak of
6.6 GB (global placement), and resizing and detailed placement 20 minutes at 4.8 GB.

Failing paths
-------------

These paths miss the clock and must be fixed in the RTL. The clock is never relaxed for them.

Each case gives the unit, the path, its slack by synthesis's estimate (or after layout, where
stated) and the logic in between. The table was measured under the earlier SDC, with 500 ps on
every unit input. The figures under the present budgets are in "Synthesis of the units" and
"Paths between units" above.

.. list-table:: Failing paths at NS = 8
   :header-rows: 1

   * - Unit
     - Start and end
     - Slack (ps)
     - Logic on the path
   * - tg_tr
     - ``u_determinant.smooth_prev_reg[0][10]`` to ``u_determinant.high20_reg[3][22]``
     - -144
     - the upper partial product of the split multiply, a tone times the upper bits of a
       smoothed tone. Layout meets setup at the slow corner with 54.4 ps to spare, so only
       the estimate misses
   * - tg_mimo
     - ``u_fir.g_group[0].u_group.win_y_reg[61]`` to a tap product
       (``g_symbol[1].u_symbol.prod_re_reg[3118]``)
     - -159
     - a window sample through its fan-out into a 14 x 12 tap product. The estimate's own
       path list also missed in a FIR sum tree (``sum1_reg`` to ``sum2_reg``, -93 ps) and from
       ``count_reg`` to ``u_grad.block_sum_reg`` (-41 ps). The per-tap step product
       (``u_step.acquiring_reg`` to ``u_step.part_reg``) missed by up to 124 ps, depending on
       the run. These are now fixed (see "Synthesis of the units")

The path from ``seq_ted_select`` into the detector difference of tg_tr (-30 ps) did not miss in
the synthesis that followed the lock detector's energy contrast and the new division by 6 of the
Farrow taps (tg_tr at +27 ps, ``make synth-unit DESIGN=tg_tr NS=8``). The squares and energies of
the lock detector added 12% to the cells of tg_tr at NS = 8.

The paths that missed in the earlier measurement are fixed in the RTL: the freewheel mute and the
lock threshold products of tg_tr (registered inputs and two-stage products), the test-phase
products and the window compare of tg_cpr (an input register and shared running-sum windows with
a registered copy of the window size per column), the step shift, the saturation OR, the FIR
adder tree and the MUCMA weight product of tg_mimo (rounding folded into the multiplier stage,
grouped flags, carry-save trees and registered correlations), and the correlation product of
tg_srcmon (registered inputs), which now meets setup by 67.9 ps after layout.

The common fix is a register on the unit input before a product, a wide compare or a long sum,
and a registered per-leaf decode of configuration inputs.

The whole of tg_top at NS = 8, synthesized flat on the present RTL by ``make gate-synth`` (as
part of ``make between-units``), misses by 73 ps by the estimate, in tg_mimo from
``u_centroid.step_reg`` to ``u_grad.block_sum_reg``. An earlier flat run missed by 17 ps in
tg_mimo's FIR adder tree (``sum2_reg`` to ``sum3_reg`` of a symbol's real tree), and one on the
RTL before the FIR and border fixes by 110 ps in the same tree.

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
proved equivalent to the RTL (layout 702 s, equivalence check 189 s, with two threads each).
tg_cpr, tg_frm, tg_ingress and tg_tr were laid out with 5 ps or more as well. tg_seq, tg_srcmon, tg_demap
and tg_foe were laid out with 20 ps and have not been run again.

tg_cpr has 307,183 cells after synthesis and needs far more hold buffers than the smaller units.
With 5 ps the repair after clock tree synthesis found 44,189 endpoints below the margin and stopped
at its limit of 65,277 buffers. The repair after global routing then met 5 ps on every endpoint
with 29,808 more, but routing took up to 11 ps from that, and the fast corner missed hold by
5.8 ps on a path of one inverter between two stages of a running-sum history
(``u_vv_y.u_window_im.running_reg[0][37]`` to ``running_reg[1][37]``). The configuration
therefore gives tg_cpr a margin of 15 ps. Its repair after clock tree synthesis still stops at
the buffer limit, and the one after global routing met 15 ps with 48,379 buffers, within its own
limit. The fast corner then holds with 1.1 ps to spare and the slow corner with 41.9 ps. The
routed unit has 431,881 cells besides fill, tap and decap cells, in 54,629 um2 at 63%
utilization.

.. list-table:: tg_cpr at NS = 8 and the hold margin
   :header-rows: 1

   * - Margin
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - 5 ps
     - +74.6
     - +26.0
     - +776.8
     - **-5.8**
   * - 15 ps
     - +73.5
     - +41.9
     - +773.2
     - +1.1

The margin acts only from clock tree synthesis on, so the run with 15 ps took the floorplan and
placement of the run with 5 ps and ran the flow again from clock tree synthesis (1,005 s). Its
wall time in the table of units adds the 408 s of floorplan and placement. Both routed netlists
were proved equivalent to the RTL.

Simulation of the netlist
-------------------------

``make gate-test`` synthesizes tg_top flat at ``NS = 8`` and runs two checks on the netlist, with
the PDK's cell models and their timing left out. The netlist is not laid out, so these checks say
nothing of timing. They find what the RTL simulation cannot see: registers without a reset that
the RTL's ``if`` statements hide, and differences between the RTL and the synthesized logic.

.. list-table:: Checks of the netlist (``make gate-test``)
   :header-rows: 1

   * - Make target
     - What it runs
     - Passes when
   * - ``make gate-reset``
     - ``dv/gate/tb_gate_reset.sv`` in four states. Every register starts at x. ``rst_n`` is held
       low for 8 cycles, an ID read is set up in the first cycle after it, and then the ADC sends
       random samples for 256 cycles
     - ``m_axis_tvalid``, ``m_axis_tlast``, ``m_axis_tuser``, ``s_apb_pready``,
       ``s_apb_pslverr`` and ``irq`` are never x or z from the last reset cycle on, they are low
       in reset, and the ID read returns its value with no wait state
   * - ``make gate-clean``
     - the ``clean`` top-level test with the C++ testbench of the RTL tests, on the netlist in the
       event-driven simulator. Every cell register starts from a random 0 or 1 and the nets are
       four-state
     - the test passes as it does on the RTL, no control output is unknown after the first reset
       ends, no presented beat holds an unknown bit, and the bit-true model gives every beat
       (``make gate-compare``)

.. list-table:: Results on the RTL of commit d5d5216 at NS = 8
   :header-rows: 1

   * - Make target
     - Result
   * - ``make gate-synth``
     - 2,100,817 cells, 327,673 of them registers, 303,068 um2, missing the clock by 69 ps by the
       estimate inside tg_cdc (``tag_reg`` to an accumulator's ``out_data`` in ``u_pol_y``). 11:17
       of wall time with three threads, peak 8.2 GB
   * - ``make gate-reset``
     - passes. Every control output is known from reset through 266 cycles. 17 s of wall time,
       3.6 GB
   * - ``make gate-clean``
     - passes with seeds 1, 2 and 3, every beat equal to the bit-true model (the figures are in
       the verification document, section "Netlist simulation"). 85 to 94 s of wall time for
       the 40,000 cycles, 3.3 GB

The netlist of the RTL of commit ff75113 (2,043,790 cells) passed the same checks with the same
beats.

An earlier netlist, from the RTL of commit 9747749, gave the results below. That was before
tg_demap drove ``m_axis_tlast`` and ``m_axis_tuser`` low between beats and before the tg_cpr change described
below.

.. list-table:: Results of the earlier netlist at NS = 8
   :header-rows: 1

   * - Make target
     - Result
   * - ``make gate-synth``
     - 1,975,722 cells, 300,371 of them registers, 286,406 um2, missing the clock by 17 ps by the
       estimate in tg_mimo's FIR adder tree (``sum2_reg`` to ``sum3_reg`` of a symbol's real
       tree). 31:42 of wall time with three threads at a load of about 30, peak 7.1 GB
   * - ``make gate-reset``
     - fails. ``m_axis_tlast`` and ``m_axis_tuser`` are x from reset through the end of the run,
       while ``m_axis_tvalid`` is low. The four other outputs are known and the ID read is right.
       51 s of wall time, 3.4 GB
   * - ``make gate-clean``
     - not run. The build of the netlist with the testbench in the translator ran out of memory
       twice, under limits of 8 GB and 12.5 GB of virtual memory (``ulimit -v``), the second time
       after 25 minutes at a peak of 9.6 GB. The test has not run on the netlist

``m_axis_tlast`` and ``m_axis_tuser`` came from the read register of the output FIFO's RAM
(``tg_demap_fifo``), which holds no value until the first beat is read. tg_demap now drives both
low between beats.

The C++ testbench of the top-level tests is written against the translated model's class, but
the translator cannot build the flat netlist in the memory that one build may take. A trial
build by hand of the 439,920-cell tg_cdc netlist of ``make synth-unit DESIGN=tg_cdc NS=8`` peaked
at 3.4 GB (about 7.8 KB a cell), which would be some 15 GB for tg_top. So ``make gate-clean``
runs the netlist in the event-driven simulator, which took the netlist of commit 9747749 through
``gate-reset`` in 3.4 GB. The testbench is compiled unchanged into
a DPI library together with a stand-in for the translated class (``dv/gate/shim/Vtg_top.h``)
and runs inside an imported task of ``tb_gate_clean``. Each ``eval()`` of the testbench calls an
exported task, which applies the inputs, lets the clock change half a step later and returns the
outputs after another half step. The data inputs never change in the step that raises the
clock, so no register samples a changing input. The testbench first ran on a thread of its own,
which kept the simulator in a slower form for the whole run. The netlist then ran 2.7 to 13
cycles a second and a run of the clean case was stopped at cycle 14,000, where the bench without
the thread runs at 250 to 500 cycles a second, depending on the load.

``make gate-clean-rtl`` runs the same bench on the RTL, so that a failure of ``gate-clean`` can be
put on the netlist. The bench failed ``clean`` on the RTL at first because the simulator's ``-G``
sets parameters of the top module only. tg_top was therefore built at its default ``NS = 128`` and
fed the ``NS = 8`` stimulus, and it stayed in SETTLE. The benches now give tg_top their own ``NS``
when ``GATE_RTL`` is defined, which only the RTL run does, because the flat netlist has no
parameter. With that change the RTL passes ``clean`` through the bench.

.. list-table:: The clean bench on the RTL at NS = 8, seed 1 (``make gate-clean-rtl``)
   :header-rows: 1

   * - Start of the registers
     - Result
     - Wall time, peak
   * - random two-state values in tg_top (the default, as in the RTL tests)
     - passes. First beat at cycle 11,920, 27,614 beats, 438 complete superframes, 331,128
       payload bits with no error, no suspect beat after lock
     - 414 s at a load of about 35, 17 s at a load of about 8, 0.8 GB
   * - every register at 0 (``GATE_RTL_START=--x-initial 0``)
     - passes with the same figures
     - 429 s, 0.7 GB
   * - x in four states (``GATE_RTL_START=``)
     - fails. No frame lock in 40,000 cycles. The sequencer goes round TIMING, SOURCE, FINE
       and EQUALIZE and never reaches PHASE
     - 363 s, 0.7 GB

The translated testbench (``make top-test NS=8 TEST=clean SEED=1``) gave the same first beat,
beat count and bit count on this RTL in the regression. From x in four states, the input data of
tg_cpr are known from cycle 8,500 on, but the lane-0 window sums of both polarizations
(``u_vv_x`` and ``u_vv_y``, the magnitude and the incoherent sum) stay x through cycle 14,000.
The lock decision is then x, the RTL's ``if`` takes the ``else`` branch, and the lock flips every
run length. Which register of ``tg_cpr_vv`` keeps the x was not traced. The netlist run starts
every cell register from a random value, so this does not reach ``gate-clean``.

An earlier probe of the tg_cpr netlist from x showed ``cpr_lock`` unknown. The cause is not a
register without reset but the running-sum base of ``tg_cpr_window``. The base is reset, but it
took the lane totals of the first valid vectors, which come from the term and prefix stages
before they hold data of this reset. In four states one unknown total leaves the base unknown
for good, and with it every window sum, the phase estimates and the derotated symbols. The RTL
still resolves the lock hysteresis, because an unknown ``if`` condition takes the ``else`` branch
there, but in the netlist the lock decision is unknown as well. In silicon the same vectors only offset the base, and the window sums, which are
differences of running sums, are exact once the fill has passed. We now hold the base until the
terms and the prefix stages carry data (``TERM_STAGES`` plus log2 of the lane count, 7 valid
vectors at ``NS = 8``), so the sums after the fill are the same as before. A four-state RTL run
by hand of tg_cpr from x with random symbols (``NS = 8``, 400 cycles) then shows the base, the
lock and the output symbols known from the fill on, where before the base stayed x. The totals
were seen to become known at valid vector 7, 8 and 9 at ``NS = 8``, 16 and 32, as the formula
gives. The tg_cpr netlist itself was not simulated again. The window checker compares sums only from
``TERM_STAGES`` vectors later than before, because the running sums leave out the terms that
precede them. ``make unit-cpr NS=8 SEED=1`` (39 of 39) and ``make mcheck-cpr NS=8 SEED=1``
(12 of 12, no mismatch) pass on the changed RTL.

Simulation at full size
-----------------------

The testbench is built in two steps. Verilator translates tg_top with the bound checkers and the
C++ testbench, and then the model is compiled by its own make, so the 4.3 GB of the translator are
freed before the compilers start. At ``NS = 128`` the design is built flat. The C++ is split into
files of at most 20,000 statements, each compiled on its own, with the evaluation code at -O1 and
the one-time set-up and settle code at -O0. At most six compilers run at a time (``TOP_JOBS``,
fewer where ``nproc`` gives fewer), and every process runs under a limit of 10 GB of virtual
memory (``TOP_MEMORY_KB``). make prints the wall time and the peak memory of the largest process.

Two earlier forms of the build did not fit. With the units and the polarization slices as
hierarchical blocks, Verilator 5.052 translated and compiled each block, but the translation of
the top level still inlined every unit, so each unit was built twice. At ``NS = 8`` that top
level alone came to 44 MB of C++, more than the 32 MB of the whole flat model. Its makefile also
writes the rule that translates a nested block with two targets, so a parallel make translated
tg_cdc_pol, tg_cpr_vv and tg_cpr_bps twice at the same time. The flat build with Verilator's own
grouping joined the C++ into one file per job, six files of 41 to 65 MB at -O1 and six of 21 to
34 MB at -O0. After 11 minutes of compiling, those compilers and the translator held 13.6 GB
together, so that build was stopped.

.. list-table:: Testbench builds and runs at NS = 128
   :header-rows: 1

   * - Make target
     - Result
   * - ``make top-build NS=128``
     - 66 minutes of wall time and 76 minutes of CPU. Translation 599 s (520 s of CPU, 4.4 GB,
       480 MB of C++ in 377 files), then the compile, with at most 5.8 GB held by the six
       compilers together
   * - ``make top-build NS=128 JOBS=3`` on the RTL with the determinant timing detector and the
       best-count header hunt
     - not finished. The kernel stopped the translation four times when the shared machine ran
       out of memory, 5 to 15 minutes in, with the translator holding 6.82 to 6.92 GB (the
       attempts are in the verification document)
   * - ``make full-rate``
     - passed, 8,192 cycles in 72 s, 114 cycles per second on 97% of one core
   * - ``make full-top``
     - failed, no frame lock in 70,000 cycles (the sequence of states is in the verification
       document), 682 s at 103 cycles per second
   * - ``make unit-cdc NS=128``
     - all 17 checks passed, among them ``fft_bins`` (max 3.17 LSB of the 20-bit bins),
       ``unit_reproduce`` (178,688 samples within 1 LSB, 178,075 exact), ``cd_filter`` (max
       1.24 LSB) and ``bank_swap`` under traffic, in 17 minutes of CPU for build and run
       together (49 minutes of wall time), with a peak of 1.2 GB. After the slice borders of
       tg_cdc were registered it passed again with the same figures, in 36 minutes of wall time
       with ``JOBS=2``

``make full-top`` builds the testbench at ``NS = 128`` and runs the clean DP-QPSK channel at
20 dB with 10,000 ps/nm of CD (case ``clean_cd``) through the product framing. It checks frame
lock, every payload bit, ``m_axis_tlast`` on every 63rd beat and no suspect beat after lock, and
prints the cycle of the first beat. ``make full-rate`` runs the 8,192-cycle smoke test at
``NS = 128`` and prints the simulation rate.

``make unit-cdc NS=128`` builds the tg_cdc unit testbench at full size and runs all of its
checks, against numpy.fft on the 1,024-point transforms. It is not in the regression list,
because its build and run take 17 minutes of CPU, more than CI can spare.

The full-size build was measured on the shared machine at a load of 12 to 40 on 8 cores, and it
got 1.15 cores on average. The figure that carries over to a quiet machine is its CPU time. With
six compilers on 8 free cores the 4,060 s of compile would take about 11 minutes after the
9 minutes of translation, about 20 minutes in all, but no build has been timed on a quiet
machine. On 2 cores make runs two compilers, and the build then needs about 43 minutes. At 114 cycles per second the 4.6 million cycles of the acceptance targets take about
11 core-hours of simulation.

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
suggests, and tg_cdc costs Verilator most of all. tg_mimo and tg_cpr were not measured alone.

``make lint`` as a whole was then timed once at ``NS = 128``, again at a load of about 25.

.. list-table:: make lint on tg_top, measured on the shared machine
   :header-rows: 1

   * - Run
     - Wall (s)
     - CPU (s)
     - Peak memory
   * - Verilator, ``NS = 128``
     - 775
     - 402
     - 4.2 GB
   * - Verilator, ``NS = 8``
     - 82
     - 33
     - 0.4 GB
   * - slang, ``NS = 128``
     - 14
     - 3
     - 0.6 GB
   * - slang, ``NS = 8``
     - 4
     - 1
     - 0.1 GB
   * - ``make lint`` (the four side by side)
     - 776
     -
     -

The target took 12.9 minutes, over its budget of 10, and all of it waits on the Verilator run at
full size. That run is one thread and got about half a core under the load, so on a quiet machine
the target takes about its CPU time, 6.7 minutes. The cost comes from Verilator itself. With
``--lint-only`` Verilator 5.052 still runs its optimization and scheduling passes, because the
loop warning (UNOPTFLAT) is found there, so a lint costs about as much as translating the model
for simulation (the ``NS = 8`` lint spends its time in the DFG, scheduling and emit stages, as
``--stats`` shows). No option shortens it without weakening it. ``-fno-dfg`` saves 14% at
``NS = 8`` but leaves eight lane-rotator and adder-tree vectors that it no longer splits, which
then fail as UNOPTFLAT. Hierarchical blocks do not help either (the ``NS = 8`` lint took the same
37 s of CPU with them). The lint budget therefore holds only on a machine with a free core for
the full-size run.

``make lint`` therefore splits the Verilator run at ``NS = 128``. Each unit is linted as the top
module at the NS that tg_top gives it (``make lint-verilator-128-tg_cdc``), and tg_top is linted
against copies of the units that hold only their port lists (``make lint-verilator-128-top``).
dv/lint/unit_stubs.py writes these copies from the unit sources into the build folder. A unit
reports the same warnings alone as inside tg_top, because it takes nothing from tg_top but NS.
The copies keep every width and direction that tg_top connects, so a connection of the wrong
width still fails (a 1-bit signal on ``in_y_data`` of tg_cdc gave WIDTHEXPAND in both the
split and the whole run). The runs go side by side on at most four cores (``LINT_JOBS``),
largest unit first, and slang still reads the whole of tg_top at both sizes.

In a CI run on a clean clone pinned to two otherwise idle cores, ``make lint`` took 329 s.
All of it waits on tg_cdc, whose Verilator run took 314 s of CPU and 3.9 GB at ``NS = 128``.

.. list-table:: make lint in CI on two cores, the largest runs
   :header-rows: 1

   * - Run
     - Wall (s)
     - CPU (s)
     - Peak memory
   * - Verilator, tg_cdc, ``NS = 128``
     - 327
     - 314
     - 3.9 GB
   * - Verilator, tg_cpr, ``NS = 128``
     - 142
     - 139
     - 1.6 GB
   * - Verilator, tg_mimo, ``NS = 128``
     - 76
     - 73
     - 1.2 GB
   * - Verilator, tg_top, ``NS = 8``
     - 42
     - 41
     - 0.5 GB
   * - Verilator, tg_top on unit ports, ``NS = 128``
     - 0.2
     - 0.2
     - 0.02 GB
   * - slang, tg_top, ``NS = 128``
     - 6
     - 6
     - 0.7 GB

The other nine units took 1 to 18 s each (tg_foe 7 s).

One check differs. Verilator finds UNOPTFLAT after it has flattened the design, so a loop of
variables that runs through two units at ``NS = 128`` is no longer seen by the split lint. Such a
loop needs a path from input to output in both units, and tg_top connects the units the same
way at every NS (only its widths follow NS). At ``NS = 8`` the whole of tg_top is still linted in one run, and ``make elab`` refuses
combinational loops in the whole design at both sizes. The single full-size run stays available
outside CI as ``make lint-verilator-128``.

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
       now counts the first ``min(NSYM, 16)`` differences of the header, with the window decoded
       once into one-hot quadrants shared by every offset, so it takes ``4 NSYM min(NSYM, 16)``
       selected bits (4,096 at ``NS = 128``) and grows linearly with ``NS``. Up to ``NS = 32`` its
       behaviour is unchanged. The tg_frm specification gives the scaled threshold.
   * - tg_srcmon
     - lag products, lane sums, window sums, loss test
     - The lag products are seven per lane and polarization pair, with the three symbols of the
       vector before carried in registers, and the lane sums are trees of ``2 NSYM`` terms. The
       window sums and the loss test do not depend on ``NS``. Nothing grows as ``NS^2``.
     - none
   * - tg_demap
     - pilot strip, beat packing, error counts, monitor sums
     - tg_frm delivers lane 0 as the pilot, so the strip and the packing are fixed wiring. The
       error counts and monitor sums are linear in ``NS``.
     - none
   * - tg_csr
     - register and counter read multiplexers
     - No part depends on ``NS``. The counter read indexed 9 counters with a 4-bit index.
     - Counter read padded to 16 entries, same behaviour

With the tg_frm hunt rebuilt, no structure of these units grows as ``NS^2``. tg_tr, tg_mimo,
tg_cpr and tg_seq were not read for this table. At ``NS = 8`` the hunt is unchanged, and the
figures of every unit after these changes are those of Synthesis of the units above.

What was not run
----------------

With the present port budgets, every unit was synthesized at ``NS = 8`` (``make synth-unit``),
tg_top was synthesized flat and timed between units at ``NS = 8`` (``make between-units``), and
only tg_seq was laid out (``make pnr DESIGN=tg_seq NS=8``). ``make synth`` at ``NS = 128`` and
the layout of every other unit have not been run with them, and the failing unit ports listed
under "Paths between units" have not been fixed.

Layout was run on every unit. The tg_mimo layout (784,855 cells) had not finished when this was
written (see Layout of the units). tg_cpr (307,183 cells) took
24 minutes of layout and 15 of equivalence check at a load of 25 to 40. Layout time followed the
load of the shared machine more than the size: tg_srcmon (63,313 cells) took 20 minutes while the
machine was busy, and tg_ingress (38,930) under 6 minutes at a load of about 30. The tg_cpr row
of the layout table is from the RTL before its window base change, which adds one small counter
to each of the 70 window instances and was not laid out.

At full size, ``make synth`` has run every stage, and every unit changed since was run again
alone (``make synth-block DESIGN=<unit>``), so the rows above are of today's RTL except where
the text says otherwise. The testbench at ``NS = 128`` was built (66 minutes
under load) and the rate and the clean full-size run were measured, as given above. The clean
run does not lock, and no other top-level test has been run at ``NS = 128``. ``make lint`` was
timed as a whole once, under load, and tg_mimo was not linted alone. tg_cpr was linted alone by
both linters at ``NS = 8`` and ``NS = 128``.

Synthesis of every unit was run at NS = 8. tg_cdc took 6 minutes, tg_mimo 12 and tg_cpr 18, with
four threads, and tg_cdc 5 minutes of CPU in the synthesis step of its latest layout run. tg_top
at NS = 8 was synthesized flat in 32 minutes on the RTL of commit 9747749, and a later run on
today's RTL was stopped unfinished (see Simulation of the netlist).

The equivalence checks of tg_cdc, tg_csr, tg_demap, tg_frm, tg_ingress and tg_tr let an x in the
reference take any value. The tg_csr x came from a read past the end of ``counts``, which is now
bounded, and its check has not been run again since. The tg_demap reference holds x in the
``fraction`` of its log2 units (``u_mon``). The references of tg_cdc, tg_frm, tg_ingress and tg_tr
hold an x constant, which the synthesis notes do not place.

