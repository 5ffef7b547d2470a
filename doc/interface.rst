Interface specification
=======================

Tongatapu-DSP is seen from outside through four ports on one clock: the ADC input, the
AXI4-Stream output to the FEC, the APB4 register port and one interrupt. This document gives
what a testbench can observe at those ports and in the register map. The behaviour of each unit
behind the registers is in its own specification.

Ports
-----

Every port is synchronous to ``clk``. ``NS`` is the number of samples per lane per cycle (128 in
the product, 8 for layout runs) and ``NSYM = NS/2``.

.. list-table:: Ports of tg_top
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - core clock, 533.33 MHz, shared by every port including APB
   * - ``rst_n``
     - in
     - 1
     - synchronous active-low hard reset
   * - ``s_adc_valid``
     - in
     - 1
     - ADC vector valid, low one cycle in every 1,024
   * - ``s_adc_xi_data``, ``s_adc_xq_data``, ``s_adc_yi_data``, ``s_adc_yq_data``
     - in
     - NS x 8
     - two's complement ADC samples, sample 0 (oldest) in bits [7:0]
   * - ``m_axis_tvalid``
     - out
     - 1
     - output beat valid
   * - ``m_axis_tready``
     - in
     - 1
     - FEC ready
   * - ``m_axis_tdata``
     - out
     - (NSYM-1) x 32
     - LLRs of NSYM-1 data symbols per polarization (2,016 bits at NS = 128)
   * - ``m_axis_tkeep``
     - out
     - (NSYM-1) x 4
     - byte enables, one per 8 bits of ``tdata``
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a superframe, low while ``m_axis_tvalid`` is low
   * - ``m_axis_tuser``
     - out
     - 1
     - suspect flag of the beat, low while ``m_axis_tvalid`` is low
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 transfer control
   * - ``s_apb_paddr``
     - in
     - 16
     - byte address, bits [1:0] ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data, valid in the access phase
   * - ``s_apb_pready``
     - out
     - 1
     - transfer complete
   * - ``s_apb_pslverr``
     - out
     - 1
     - transfer refused
   * - ``irq``
     - out
     - 1
     - level interrupt

Resets
------

``rst_n`` is synchronous and active low and must be held low for at least 4 cycles. It resets
the whole block. While it is low the ADC input is ignored, ``m_axis_tvalid`` and ``irq`` are low
and ``s_apb_pready`` and ``s_apb_pslverr`` are low, so no APB transfer completes and a transfer
in its access phase waits. A transfer whose setup phase is the first cycle with ``rst_n`` high
completes with zero wait states and sees the reset values. A transfer whose setup phase fell
while ``rst_n`` was low gets one wait state: it completes in the second cycle with ``rst_n`` high,
and a read then returns the reset value. A transfer in its access phase when ``rst_n`` falls
waits and completes like one whose setup phase fell in reset.

The soft datapath reset is the ``SOFT_RST`` bit of ``CTRL``. Software sets it and clears it with
two register writes, and the datapath stays in reset for as long as the bit is set. The bit is
registered once in tg_top, so the datapath units see the reset from the second cycle after the
write that sets it until the second cycle after the write that clears it. While it is set the
ADC input is ignored and no new beat is produced, but a beat already presented on ``m_axis``
stays there, unchanged, until it is accepted. APB is served normally throughout.

.. list-table:: What each reset clears
   :header-rows: 1

   * - State
     - ``rst_n``
     - ``SOFT_RST``
   * - control state of tg_ingress, tg_cdc (datapath side), tg_tr, tg_mimo, tg_srcmon, tg_foe,
       tg_cpr, tg_frm (locks, loops, taps, counts, the hunt)
     - cleared
     - cleared
   * - tg_seq (state IDLE, fallback counters, conjugation hypothesis)
     - cleared
     - cleared
   * - tg_demap pipeline, output FIFO, superframe state and monitor accumulators
     - cleared
     - cleared, except a beat already presented on ``m_axis``
   * - monitor values held in ``MON_*``
     - cleared
     - kept
   * - registers, shadow and active configuration, sticky flags, irq enables
     - reset values
     - kept
   * - counters, event FIFO, cycle counter
     - cleared
     - kept
   * - CD bank selection (``active_bank``, swap pending)
     - cleared
     - kept
   * - CD coefficient contents
     - not initialized
     - kept

The coefficient banks are data and hold no defined value after power-up, so software loads them
before setting ``ENABLE`` (see the coefficient window below). A datapath unit reset by
``SOFT_RST`` drops its locks. To keep such expected changes out of the log, tg_csr ignores the
unit status inputs for sticky flags, counters and events while ``SOFT_RST`` is set, for 3 cycles
after it clears and for the first 3 cycles after ``rst_n`` rises. ``STATUS`` keeps following the
unit outputs throughout, one cycle late.

ADC input
---------

``s_adc_valid`` is low for exactly one cycle in every 1,024 consecutive cycles, and the data on
that cycle is ignored. The timing loop uses the idle cycle as headroom for a symbol clock up to
200 ppm away from the sample clock. Each of the four lanes carries NS 8-bit two's complement
samples per cycle, sample 0 being the oldest.

Output stream
-------------

A beat carries the LLRs of one frame block: NSYM-1 data symbols per polarization (63 at
NS = 128), each with four 4-bit LLRs. Data symbol ``s`` of X sits in ``tdata[s*32 +: 16]`` and
that of Y in ``tdata[s*32+16 +: 16]``, with LLR ``b0`` to ``b3`` in bits [3:0] to [15:12]. The
framing specification (section Output beat) gives the meaning of each LLR. In QPSK only ``b0`` and
``b1`` carry information, bytes ``4s+1`` and ``4s+3`` are zero and their ``tkeep`` bits are low.
In 16QAM ``tkeep`` is all ones. A superframe is 64 blocks: the header block carries no data, so a
complete superframe is 63 beats and the 63rd has ``tlast`` high. ``tuser`` is high on a beat that
holds any symbol processed while a lock of the chain was down or in error, and on every beat first
presented in a cycle in which any lock is down (``STATUS.LOCK_DOWN``), the cycle in which the lock
falls included. A beat that waits for ``tready`` keeps the ``tuser`` of its first cycle, so a lock
that falls while it waits flags the next beat instead. ``tuser`` is also high on a beat with a
symbol whose carrier phase estimate is in doubt, although every lock holds. The phase recovery
marks a symbol vector when the window of its estimate, or of a neighbouring vector's, does not
agree on one phase (the ratio test of ``CPR_CFG.cpr_cfg_lock_thresh`` fails for that vector
alone, in QPSK at three quarters of that ratio), and the frame unit flags every block that takes
a symbol from a marked vector. An
unflagged beat carries the decision errors of the link's pre-FEC error rate,
which the Q-factor figures bound.

No beat leaves before the sequencer reaches TRACK (frame lock). When a superframe is cut short
by an output FIFO overflow or a frame loss, its remaining beats are dropped and counted in
``CNT_DROP``. Beats cut by ``SOFT_RST`` are dropped without a count. Either way the superframe is
closed by one beat with ``tlast`` and ``tuser`` high and zero ``tdata``, which must be discarded.
A superframe of which no beat was sent is not closed. Every superframe the FEC sees therefore
ends with ``tlast``. After ``SOFT_RST`` the closing beat is
presented after the held beat, once the bit is cleared.

The stream follows AXI4-Stream: a beat transfers when ``tvalid`` and ``tready`` are both high,
and once ``tvalid`` is high it stays high with the beat unchanged until it transfers, including
across ``SOFT_RST``. The block produces about 0.984 beats per cycle (63/64 x 1023/1024), so the
FEC must keep up with this contract:

* over the long run ``tready`` is high on at least 63 of every 64 cycles, and
* ``tready`` is low for at most 8 cycles in any 512 consecutive cycles.

Inside the contract no beat is dropped. Outside it the output FIFO overflows, and the lost beats
are counted in ``CNT_DROP`` and flagged by ``STICKY.DROP``.

APB register port
-----------------

The port is an APB4 slave with 32-bit data and a 16-bit byte address. Every access completes
with zero wait states, including the coefficient window, so ``pready`` is high in every access
phase and low in every other cycle (the one exception follows a reset, see above). The decision
to refuse and the read data are taken at the end of the setup phase. A read therefore returns the
register as it is in its setup-phase cycle, and a change on the edge that ends the setup phase
shows only in the next read. Writes take effect on the edge that ends the access phase.
``pslverr`` is high in the access phase of a refused transfer, and a refused write changes
nothing. A transfer is refused when:

* the address is not mapped (the gaps in the map and the window beyond 8·NS words),
* it writes a read-only register,
* it writes the coefficient window while a bank swap is pending (``STATUS.SWAP_PENDING``, high
  from the cycle after the ``CD_SWAP`` access until tg_cdc takes the swap),
* it writes the coefficient window with ``pstrb`` other than ``4'hF``.

On writable registers ``pstrb`` is honoured per byte, so a byte whose strobe is low keeps its
value (for W1C bits, is not cleared). Reserved bits read as 0 and ignore writes. ``prdata`` is 0
on a write and on a refused read. ``pprot`` is ignored.

Access types used below: RW read and write, RO read only (writes refused), W1C write 1 to clear,
WP write 1 to trigger (self-clearing, reads 0), RP read has a side effect.

Register map
~~~~~~~~~~~~

.. list-table:: Global, sequencer and status registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Shadowed
     - Description
   * - 0x000
     - ``ID``
     - RO
     - no
     - block identifier and NS
   * - 0x004
     - ``CTRL``
     - RW
     - no
     - enable and soft reset
   * - 0x008
     - ``STATUS``
     - RO
     - no
     - locks, sequencer state, CD bank state
   * - 0x00C
     - ``COMMIT``
     - WP
     - no
     - copies the shadow configuration to the units
   * - 0x010
     - ``STICKY``
     - W1C
     - no
     - sticky event and saturation flags
   * - 0x014
     - ``IRQ_EN``
     - RW
     - no
     - interrupt enable per sticky flag
   * - 0x018
     - ``IRQ_PEND``
     - RO
     - no
     - ``STICKY & IRQ_EN``
   * - 0x01C
     - ``CNT_CLEAR``
     - WP
     - no
     - clears counters, one bit per counter
   * - 0x020
     - ``MODE``
     - RW
     - yes
     - modulation and polarization provisioning
   * - 0x024
     - ``SEQ_CFG``
     - RW
     - yes
     - sequencer fallback limit
   * - 0x040 to 0x05C
     - ``SEQ_TIMEOUT0`` to ``SEQ_TIMEOUT7``
     - RW
     - yes
     - per-state timeouts, two states per word
   * - 0x100 to 0x190
     - unit configuration
     - RW
     - yes
     - see the unit configuration table (``CD_SWAP`` at 0x114 is WP and ``CD_INJECT`` at 0x11C
       is RW, neither shadowed)
   * - 0x200 to 0x220
     - counters
     - RO
     - no
     - 32-bit saturating counters
   * - 0x280 to 0x294
     - monitors
     - RO
     - no
     - measurements and loop state
   * - 0x300 to 0x314
     - event FIFO and cycle counter
     - RO, RP
     - no
     - event log
   * - 0x1000 to 0x1000 + 32·NS - 4
     - ``COEF[0..8·NS-1]``
     - RW
     - no
     - CD coefficient window (inactive bank)

Fields of the global registers:

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Description
   * - ``ID``
     - 31:16
     - ``MAGIC``
     - 0x5447
     - "TG"
   * -
     - 15:8
     - ``VERSION``
     - 0x01
     - register map version
   * -
     - 7:0
     - ``NS``
     - NS
     - samples per lane per cycle (8'h80 in the product)
   * - ``CTRL``
     - 0
     - ``ENABLE``
     - 0
     - starts acquisition (``seq_cfg_enable``), clearing it returns the sequencer to IDLE
   * -
     - 1
     - ``SOFT_RST``
     - 0
     - soft datapath reset while set
   * - ``STATUS``
     - 3:0
     - ``SEQ_STATE``
     - 0
     - sequencer state (table in the tg_seq specification)
   * -
     - 4
     - ``TR_LOCK``
     - 0
     - timing lock
   * -
     - 5
     - ``MIMO_LOCK``
     - 0
     - equalizer lock
   * -
     - 6
     - ``SRC_OK``
     - 0
     - sources separated
   * -
     - 7
     - ``COARSE_DONE``
     - 0
     - coarse frequency estimate available
   * -
     - 8
     - ``FINE_LOCK``
     - 0
     - fine frequency lock
   * -
     - 9
     - ``CPR_LOCK``
     - 0
     - carrier phase lock
   * -
     - 10
     - ``FRM_LOCK``
     - 0
     - frame lock
   * -
     - 11
     - ``LOS``
     - 0
     - loss of signal
   * -
     - 12
     - ``GSOP_SETTLED``
     - 0
     - GSOP estimates settled
   * -
     - 13
     - ``ACTIVE_BANK``
     - 0
     - CD coefficient bank in use
   * -
     - 14
     - ``SWAP_PENDING``
     - 0
     - CD bank swap requested and not yet taken
   * -
     - 15
     - ``DISAGREE``
     - 0
     - coarse and fine frequency disagree
   * -
     - 17:16
     - ``FRM_HYPOTHESIS``
     - 0
     - swap and conjugation found by the frame hunt
   * -
     - 18
     - ``LOCK_DOWN``
     - 1
     - output is flagged suspect (any lock down or not tracking)
   * - ``COMMIT``
     - 0
     - ``COMMIT``
     - 0
     - write 1 to copy every shadowed register to the units
   * - ``MODE``
     - 0
     - ``MODE``
     - 0
     - 0 DP-QPSK, 1 DP-16QAM (``cfg_mode``)
   * -
     - 1
     - ``CONJ``
     - 0
     - provisioned ingress conjugation, XORed with the sequencer's hypothesis
   * -
     - 2
     - ``SWAP``
     - 0
     - provisioned X/Y swap at ingress
   * - ``SEQ_CFG``
     - 3:0
     - ``FALLBACK_LIMIT``
     - 3
     - consecutive uses of one fallback before it escalates
   * - ``SEQ_TIMEOUTn``
     - 15:0
     - ``TIMEOUT[2n]``
     - see below
     - timeout of state 2n, in units of 64 cycles
   * -
     - 31:16
     - ``TIMEOUT[2n+1]``
     - see below
     - timeout of state 2n+1 (reserved in ``SEQ_TIMEOUT7``)

The reset values of ``STATUS`` hold in the first cycle after ``rst_n``. From then on every
field follows its unit output one cycle late, so ``SRC_OK``, for example, rises as soon as
tg_srcmon leaves reset. ``SWAP_PENDING`` is the exception: it is high from the cycle after a
``CD_SWAP`` request and follows ``cdc_swap_pending`` without delay.

The timeout of a state is the field times 64 cycles, and a field of 0 counts as 1. Its use in
each state is given in the tg_seq specification.

.. list-table:: Timeout reset values
   :header-rows: 1

   * - State
     - Code
     - Field
     - Reset
     - Cycles
   * - IDLE
     - 0
     - ``SEQ_TIMEOUT0[15:0]``
     - 1
     - not used
   * - COLD
     - 1
     - ``SEQ_TIMEOUT0[31:16]``
     - 1
     - 64 (restart commands held)
   * - SETTLE
     - 2
     - ``SEQ_TIMEOUT1[15:0]``
     - 256
     - 16,384
   * - TIMING
     - 3
     - ``SEQ_TIMEOUT1[31:16]``
     - 256
     - 16,384
   * - EQUALIZE
     - 4
     - ``SEQ_TIMEOUT2[15:0]``
     - 512
     - 32,768
   * - SOURCE
     - 5
     - ``SEQ_TIMEOUT2[31:16]``
     - 32
     - 2,048 (source check time, not a failure)
   * - COARSE
     - 6
     - ``SEQ_TIMEOUT3[15:0]``
     - 64
     - 4,096
   * - FINE
     - 7
     - ``SEQ_TIMEOUT3[31:16]``
     - 256
     - 16,384
   * - PHASE
     - 8
     - ``SEQ_TIMEOUT4[15:0]``
     - 64
     - 4,096
   * - HUNT
     - 9
     - ``SEQ_TIMEOUT4[31:16]``
     - 64
     - 4,096
   * - TRACK
     - 10
     - ``SEQ_TIMEOUT5[15:0]``
     - 256
     - 16,384 (time in TRACK that clears the fallback counts)
   * - HOLDOVER
     - 11
     - ``SEQ_TIMEOUT5[31:16]``
     - 32
     - 2,048
   * - LOS_HOLD
     - 12
     - ``SEQ_TIMEOUT6[15:0]``
     - 1024
     - 65,536
   * - Y_RESTART
     - 13
     - ``SEQ_TIMEOUT6[31:16]``
     - 256
     - 16,384
   * - REHUNT
     - 14
     - ``SEQ_TIMEOUT7[15:0]``
     - 64
     - 4,096

Sticky flags, interrupt
~~~~~~~~~~~~~~~~~~~~~~~

A sticky bit is set by its source (a pulse, a level that is high, or the edge named below) and
stays set until software writes 1 to it. Status inputs are registered once, so a source seen at
the port in cycle ``t`` sets its bit at the end of cycle ``t+1``, and the bit reads as set from
cycle ``t+2``. A W1C write clears at the end of its access phase. If a clear and a set fall on the
same clock edge (the source at the port in the cycle before the access phase), the set wins and
the bit stays set. ``IRQ_EN`` has the same layout and resets to
0. ``irq`` is high whenever ``STICKY & IRQ_EN`` is not zero, and it follows a write to either
register in the next cycle.

.. list-table:: ``STICKY`` (0x010), ``IRQ_EN`` (0x014), ``IRQ_PEND`` (0x018)
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``REPACK_OVF``
     - tg_tr re-packer overflow
   * - 1
     - ``REPACK_UNF``
     - tg_tr re-packer underflow
   * - 2
     - ``PARITY``
     - CD coefficient parity error
   * - 3
     - ``DROP``
     - a beat dropped at the output
   * - 4
     - ``CLIP``
     - any ADC sample at either limit
   * - 5
     - ``LOS``
     - loss of signal (while it is high)
   * - 6
     - ``SLIP``
     - cycle slip corrected by tg_frm
   * - 7
     - ``TIMEOUT``
     - sequencer state timeout
   * - 8
     - ``SRC_LOSS``
     - source loss from tg_srcmon
   * - 9
     - ``DISAGREE``
     - coarse and fine frequency disagreement (while it is high)
   * - 10
     - ``TAP_SAT``
     - equalizer tap saturation
   * - 11
     - ``EV_OVF``
     - an event was lost (event FIFO full or two events of one source queued)
   * - 12
     - ``CNT_SAT``
     - a counter reached 0xFFFFFFFF
   * - 13
     - ``TIMING_LOSS``
     - falling edge of timing lock
   * - 14
     - ``FRAME_LOSS``
     - falling edge of frame lock
   * - 15
     - ``FRAME_LOCK``
     - rising edge of frame lock

Shadowed configuration and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every register marked shadowed holds two copies. APB reads and writes the shadow copy, and the
units see the active copy. A write of 1 to ``COMMIT`` copies every shadow register into its
active copy at the end of that access, all in the same clock edge, so the units see the whole
new configuration from the next cycle on. Both copies reset to the same values, so nothing needs
a commit after reset. ``CTRL`` and ``IRQ_EN`` act at once.

A unit samples its configuration inputs as its own specification states. Every cycle carries
one vector or one bubble, so a commit never lands in the middle of a vector. A unit that holds a
setting across several vectors (a CD block of six vectors, a monitor window, a moving average)
keeps the old value until its own next boundary, and a setting that its specification says must
only change while the unit is idle (for example ``cfg_coarse_avg_log2`` of tg_foe) should be
committed while ``ENABLE`` is 0.

A commit that changes ``MODE`` on a running link drops the output for 2,047 cycles, because the
blocks in the chain at that moment were sent in the old format. The superframe open at the commit
is closed with ``tlast`` and ``tuser``, and the beats that follow belong to the new format. The
transmitter should change format at the same symbol, within a few superframes, because any
superframe that still arrives in the old format after the flush is decided in the new one.

Unit configuration registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

All are RW and shadowed. The field meanings are in each unit's specification under the port
name given. ``mimo_cfg_step_min`` and ``mimo_cfg_step_max`` bound tg_mimo's per-tap steps, which
are on with the reset values (2 below 12 at NS = 8). From NS = 32 tg_mimo also keeps every
per-tap step exponent at or above ``4 + log2(NS/8)`` (8 at NS = 128), so a smaller
``mimo_cfg_step_min`` acts as that value.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Port
     - Reset
   * - 0x100
     - ``ING_DESKEW``
     - 15:0
     - ``ingress_cfg_deskew``
     - 0
   * - 0x104
     - ``ING_CFG``
     - 3:0
     - ``ingress_cfg_dc_shift``
     - 10
   * -
     -
     - 4
     - ``ingress_cfg_gsop_en``
     - 1
   * -
     -
     - 11:8
     - ``ingress_cfg_gsop_period``
     - 4
   * - 0x108
     - ``ING_LOS``
     - 15:0
     - ``ingress_cfg_los_threshold``
     - 0x1000
   * -
     -
     - 20:16
     - ``ingress_cfg_los_window``
     - 16
   * - 0x110
     - ``CD_SPEC``
     - log2(8·NS)-1:0
     - ``cdc_cfg_spec_lo``
     - NS/2
   * -
     -
     - 16+log2(8·NS)-1:16
     - ``cdc_cfg_spec_hi``
     - 3·NS
   * - 0x114
     - ``CD_SWAP``
     - 0
     - ``cdc_swap_req``
     - 0 (WP, not shadowed)
   * - 0x11C
     - ``CD_INJECT``
     - 0
     - ``PARITY_INV`` (no unit port)
     - 0 (RW, not shadowed, cleared by use)
   * - 0x120
     - ``TR_LOOP``
     - 4:0
     - ``tr_cfg_kp_shift``
     - 6
   * -
     -
     - 12:8
     - ``tr_cfg_ki_shift``
     - 3 + floor(log2(NS/8)/2) (3 at NS = 8, 5 at NS = 128)
   * -
     -
     - 23:16
     - ``tr_cfg_centroid_weight``
     - 16
   * - 0x124
     - ``TR_LOCK``
     - 15:0
     - ``tr_cfg_lock_on``
     - 0x8000
   * -
     -
     - 31:16
     - ``tr_cfg_lock_off``
     - 0x4000
   * - 0x130
     - ``MIMO_STEP``
     - 4:0
     - ``mimo_cfg_mu_shift``
     - 12 + log2(NS/8) (12 at NS = 8, 16 at NS = 128)
   * -
     -
     - 12:8
     - ``mimo_cfg_step_min``
     - 2 + log2(NS/8) (2 at NS = 8, 6 at NS = 128)
   * -
     -
     - 20:16
     - ``mimo_cfg_step_max``
     - 12 + log2(NS/8) (12 at NS = 8, 16 at NS = 128)
   * - 0x134
     - ``MIMO_CMA``
     - 15:0
     - ``mimo_cfg_cma_r2``
     - 0x8000 (32768, QPSK)
   * - 0x138
     - ``MIMO_RDE01``
     - 31:0
     - ``mimo_cfg_rde_r2[31:0]``
     - 0x8008_199B (rings 6555 and 32776)
   * - 0x13C
     - ``MIMO_RDE2``
     - 15:0
     - ``mimo_cfg_rde_r2[47:32]``
     - 0xE674 (ring 58996)
   * - 0x140
     - ``MIMO_CTRL``
     - 7:0
     - ``mimo_cfg_center_thresh``
     - 24
   * -
     -
     - 15:8
     - ``mimo_cfg_mucma_gamma``
     - 64
   * -
     -
     - 31:16
     - ``mimo_cfg_lock_thresh``
     - 0x0C00
   * - 0x150
     - ``SRC_CFG``
     - 3:0
     - ``srcmon_cfg_win_log2``
     - 8
   * -
     -
     - 15:8
     - ``srcmon_cfg_src_thresh``
     - 128
   * -
     -
     - 19:16
     - ``srcmon_cfg_src_count``
     - 4
   * - 0x160
     - ``FOE_KAPPA``
     - 15:0
     - ``foe_cfg_kappa``
     - 16763
   * - 0x164
     - ``FOE_CFG``
     - 3:0
     - ``foe_cfg_coarse_avg_log2``
     - 6
   * -
     -
     - 12:8
     - ``foe_cfg_fine_shift``
     - 8
   * - 0x168
     - ``FOE_DISAGREE``
     - 15:0
     - ``foe_cfg_disagree_bound``
     - 4096
   * - 0x170
     - ``CPR_CFG``
     - 3:0
     - ``cpr_cfg_window``
     - 8
   * -
     -
     - 31:16
     - ``cpr_cfg_lock_thresh``
     - 13491
   * - 0x180
     - ``FRM_CFG``
     - 7:0
     - ``frm_cfg_hunt_thresh``
     - NSYM-floor(NSYM/8) (56 at NS = 128, 4 at NS = 8)
   * -
     -
     - 11:8
     - ``frm_cfg_lock_hits``
     - 3
   * -
     -
     - 15:12
     - ``frm_cfg_loss_misses``
     - 4
   * - 0x190
     - ``DEMAP_CFG``
     - 7:0
     - ``demap_cfg_llr_scale``
     - 32
   * -
     -
     - 12:8
     - ``demap_cfg_mon_win_log2``
     - 8

``CD_SWAP`` is not shadowed: a write of 1 to bit 0 sends a one-cycle ``cdc_swap_req`` at the end
of the access, and tg_cdc swaps banks at its next block boundary. A read returns
``{ACTIVE_BANK, SWAP_PENDING}`` in bits 1:0. A request while a swap is already pending is
ignored by tg_cdc. Requests are accepted during ``SOFT_RST`` and wait for the next block.

``CD_INJECT`` lets a test corrupt the parity of one stored coefficient, so that the parity check
of tg_cdc can be exercised from the ports. It is described with the coefficient window below.

Counters
~~~~~~~~

Counters are 32-bit, count up and stop at 0xFFFFFFFF, which also sets ``STICKY.CNT_SAT``. They
are read-only and reset by ``rst_n``. A write of 1 to bit ``n`` of ``CNT_CLEAR`` clears counter
``n`` (offset 0x200 + 4n) at the end of the access. If an increment meets the clear on the same
edge, the counter holds that increment afterwards, so no event is lost. A read returns the value
of its setup-phase cycle, and an increment on a later edge shows in the next read. An event at a
port in cycle ``t`` is counted on the edge that ends cycle ``t+1``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Bit in ``CNT_CLEAR``
     - Name
     - Counts
   * - 0x200
     - 0
     - ``CNT_CLIP``
     - ADC samples at either limit (``ingress_clip_samples`` summed)
   * - 0x204
     - 1
     - ``CNT_DROP``
     - dropped beats (cycles with ``demap_drop``)
   * - 0x208
     - 2
     - ``CNT_SLIP``
     - corrected slips (cycles with ``frm_slip``)
   * - 0x20C
     - 3
     - ``CNT_PILOT_ERR``
     - pilot bit errors, each pilot against the quadrant its two neighbors agree on
       (``demap_pilot_bit_errors`` summed)
   * - 0x210
     - 4
     - ``CNT_HEADER_ERR``
     - header bit errors (``demap_header_bit_errors`` summed)
   * - 0x214
     - 5
     - ``CNT_PARITY``
     - CD blocks with a coefficient parity error
   * - 0x218
     - 6
     - ``CNT_COLD``
     - entries into COLD (cold acquisition attempts)
   * - 0x21C
     - 7
     - ``CNT_TIMEOUT``
     - sequencer timeouts
   * - 0x220
     - 8
     - ``CNT_EV_LOST``
     - events lost to a full FIFO or to a pending event of the same source

Monitors
~~~~~~~~

All monitors are RO and reset to 0. ``MON_SNR_Q`` and ``MON_EVM`` take tg_demap's values in the
cycle after ``demap_mon_valid`` and hold them until the next window. The others are live.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Bits
     - Contents
   * - 0x280
     - ``MON_SNR_Q``
     - 15:0, 31:16
     - ``demap_mon_snr_db``, ``demap_mon_q_db``
   * - 0x284
     - ``MON_EVM``
     - 15:0
     - ``demap_mon_evm``
   * - 0x288
     - ``MON_TR_FREQ``
     - 31:0
     - ``tr_freq``
   * - 0x28C
     - ``MON_FOE_FREQ``
     - 31:0
     - ``foe_freq``
   * - 0x290
     - ``MON_TR``
     - 8:0, 23:16
     - ``tr_repack_fill``, ``mimo_centroid`` (signed)
   * - 0x294
     - ``MON_PARITY``
     - log2(8·NS)-1:0
     - ``cdc_parity_index``

Event FIFO
~~~~~~~~~~

The event FIFO holds 32 entries. Each entry has an 8-bit event code, a 16-bit argument and a
48-bit stamp. The stamp is the value of the free-running cycle counter in the cycle the entry is
written. That counter is cleared by ``rst_n`` only and counts every cycle.

Each event source has one pending slot. A source event fills its slot in the cycle after the port
shows it, and each cycle the pending event with the lowest source number in the table below is
written to the FIFO. Events of one cycle are therefore logged in table order in consecutive
cycles. An event seen at the port in cycle ``t`` and meeting no other is written in cycle ``t+2``
and carries that cycle's count. A queued event is written up to 14 cycles later. An event is
lost, counted in ``CNT_EV_LOST`` and flagged by ``STICKY.EV_OVF`` when the FIFO is full at its
turn, or when its source fires again while its slot is still pending and not being written.

.. list-table:: Event sources
   :header-rows: 1

   * - Order
     - Code
     - Event
     - Argument
   * - 0
     - 0x0D
     - sequencer timeout
     - [3:0] state that timed out
   * - 1
     - 0x01
     - sequencer state change
     - [3:0] new state, [7:4] previous state
   * - 2
     - 0x02
     - loss of signal asserted
     - 0
   * - 3
     - 0x03
     - loss of signal cleared
     - 0
   * - 4
     - 0x04
     - timing lock lost
     - 0
   * - 5
     - 0x05
     - source loss
     - 0
   * - 6
     - 0x06
     - frequency disagreement (rising edge)
     - 0
   * - 7
     - 0x07
     - frame lock gained
     - [1:0] ``frm_hypothesis``
   * - 8
     - 0x08
     - frame lock lost
     - 0
   * - 9
     - 0x09
     - slip
     - 0
   * - 10
     - 0x0A
     - coefficient parity error
     - ``cdc_parity_index``
   * - 11
     - 0x0B
     - re-packer error
     - [0] overflow, [1] underflow
   * - 12
     - 0x0C
     - beat dropped
     - 0
   * - 13
     - 0x0E
     - CD bank swap taken
     - [0] new active bank
   * - 14
     - 0x0F
     - lock change of tg_mimo, tg_srcmon, tg_foe or tg_cpr
     - [0] ``mimo_lock``, [1] ``src_ok``, [2] ``fine_lock``, [3] ``cpr_lock`` after the change

An entry is read in this order:

#. ``EV_HEAD`` (0x304, RP). If the FIFO is not empty in the setup phase, it returns bit 31 set,
   the code in [7:0] and the argument in [23:8], pops the entry and copies its stamp to a holding
   register. Otherwise it returns 0 and changes nothing.
#. ``EV_STAMP_LO`` (0x308, RO) returns stamp bits [31:0] of the entry last popped.
#. ``EV_STAMP_HI`` (0x30C, RO) returns stamp bits [47:32] in [15:0].

The stamp registers keep their value until the next pop, so they can be read in either order or
skipped. ``EV_STATUS`` (0x300, RO) gives the number of entries in [5:0]. A pop and a new write in
the same cycle are both performed. ``CYCLE_LO`` (0x310, RP) returns bits [31:0] of the
cycle counter and copies bits [47:32] of the same count to a holding register, which
``CYCLE_HI`` (0x314, RO) returns, so the two reads give one consistent value.

Coefficient window
~~~~~~~~~~~~~~~~~~

Word ``K`` of the window (offset 0x1000 + 4K, ``K`` from 0 to 8·NS-1) is CD coefficient ``K`` in
natural bin order (0 is DC, 8·NS-1 the most negative frequency) of the inactive bank. Bits [13:0]
hold the real part and bits [27:14] the imaginary part, each 14-bit signed with 1.0 = 4096. Bits
[31:28] read as 0 and are ignored on write. A write must have all four strobes set. Reads and
writes complete in one access phase: tg_csr drives the coefficient address from ``paddr``
throughout the transfer, so tg_cdc's registered read data is ready in the access phase. A read
returns the inactive bank as it is in the setup phase.

To load and switch coefficients, software writes the 8·NS words, writes 1 to ``CD_SWAP`` and polls
``STATUS.SWAP_PENDING`` until it is 0. Writes to the window while the swap is pending are refused,
so a write never lands in the bank that has just become active. A read during a pending swap is
served and returns the bank that is still inactive.

Parity injection
^^^^^^^^^^^^^^^^

Every stored coefficient carries a parity bit that tg_cdc writes with the word and checks on
every datapath read. ``CD_INJECT.PARITY_INV`` (0x11C, bit 0) inverts the parity of the next
coefficient word written:

* A write of 1 to bit 0 (with ``pstrb[0]``) arms it and a write of 0 disarms it. It reads as 1
  while armed. ``rst_n`` clears it and ``SOFT_RST`` keeps it.
* The next accepted write to the window stores its word with odd parity and clears the bit on
  the edge that ends its access phase. A refused window write stores nothing and leaves the bit
  armed.
* The word keeps its value. Window reads return the 28 coefficient bits as written, never check
  parity and report nothing.
* The corruption stays until the word is written again without the bit armed, which is only
  possible while its bank is inactive. Neither reset repairs it.

While the corrupted word lies in the inactive bank nothing is reported. Once a swap makes that
bank active, every CD block reads every coefficient of the bank, so every block from the first
one that takes the swap onwards has a parity error, until another swap makes the bank inactive.
For each such block:

* ``CNT_PARITY`` counts one,
* ``STICKY.PARITY`` is set, and ``irq`` rises if ``IRQ_EN.PARITY`` is set (a W1C clear is
  followed by a new set at the next block),
* ``MON_PARITY`` takes the natural index ``K`` of the word,
* one coefficient parity event (0x0A) is logged with ``K`` as its argument. A block arrives every
  six valid ADC vectors, so the event FIFO fills unless it is read, and later events are lost
  and counted as usual.

The first report belongs to the block that takes the swap. Its parity event follows the bank
swap event (0x0E) by exactly 5 cycles of stamp when no other event delays either of them.
With more than one corrupted word in the bank, ``MON_PARITY`` and the argument give the word
that tg_cdc reads first, in the read order of its specification.

The datapath still uses the coefficient as written, so the payload is the same as with correct
parity. Every output vector of a block with a parity error is suspect, and ``tuser`` is high on
every beat that holds a symbol of such a block. Parity errors move no lock and no sequencer
state. While ``SOFT_RST`` is set no block runs, and nothing is reported.

To test the path, software arms ``PARITY_INV``, writes word ``K`` and the rest of the inactive
bank, requests a swap and waits for ``STICKY.PARITY``. To recover, it loads the other bank with
correct words and swaps again, after which word ``K`` can be rewritten.

Same-cycle and ordering rules
-----------------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - W1C clear of a sticky bit and a new set of the same bit in one cycle
     - the set wins, the bit stays set
   * - counter read and an increment on the edge that ends its setup or access phase
     - the read returns the value before the increment, the increment is kept
   * - counter clear and an increment on the same edge
     - the counter holds the increment
   * - coefficient write and a pending swap
     - refused with ``pslverr``, nothing written
   * - swap request and a block boundary in one cycle
     - tg_cdc takes the request at its next block boundary (a request while a swap is pending is
       ignored)
   * - ``COMMIT`` and a unit in the middle of a multi-vector block or window
     - all active copies change on one edge, each unit applies the value from its next boundary
   * - event FIFO pop and push in one cycle
     - both happen, order of entries is kept
   * - ``EV_HEAD`` read whose setup phase finds the FIFO empty while an entry is being written
     - returns 0 and pops nothing, the new entry is read by the next ``EV_HEAD`` read
   * - ``CD_SWAP`` write followed at once by a coefficient write
     - the coefficient write is refused (``SWAP_PENDING`` is already high in its setup phase)
   * - ``CD_INJECT.PARITY_INV`` armed and a refused coefficient write
     - nothing is written and the bit stays armed for the next accepted write
   * - ``ENABLE`` and ``SOFT_RST`` in one write
     - both act on the same edge
   * - several events in one cycle
     - logged in source order in consecutive cycles
   * - ``ENABLE`` cleared during acquisition
     - tg_seq returns to IDLE in the next cycle, the datapath commands fall back to restart

Interrupt
---------

``irq`` is a level, high while any bit of ``STICKY & IRQ_EN`` is set. It is cleared by writing 1 to
the sticky bits concerned or by clearing their enables.

Start-up
--------

The reset values let the block acquire DP-QPSK once the coefficients are loaded. A minimal
start is:

#. release ``rst_n``,
#. write the 8·NS coefficient words (for zero dispersion, 0x0000_1000 at every ``K``), request a
   swap with ``CD_SWAP`` and wait for ``SWAP_PENDING`` to clear,
#. set ``CTRL.ENABLE``,
#. wait for ``STATUS.SEQ_STATE`` to reach TRACK (10), or enable ``STICKY.FRAME_LOCK`` in
   ``IRQ_EN`` and wait for ``irq``.
