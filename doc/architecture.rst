Architecture
============

The receiver is a straight chain of nine datapath units with two control units beside it. tg_foe
has a second datapath, the pre-rotator, which sits between tg_ingress and tg_cdc. There
is one clock, ``clk``, and no backpressure anywhere inside the chain. Each unit hands the next one
vector per cycle together with a ``valid`` bit and an in-band ``suspect`` bit, and a cycle without
``valid`` is a bubble. The only flow control is at the output, where a FIFO in tg_demap absorbs
gaps in ``m_axis_tready``.

.. code-block:: text

   ADC lanes                                                                                  FEC
   XI XQ YI YQ                                                                                AXI4-Stream
     |                                                                                          ^
     v                                                                                          |
   tg_ingress -> pre-rotator -> tg_cdc -> tg_tr -> tg_mimo -> tg_foe -> tg_cpr -> tg_frm -> tg_demap
   deskew, DC    coarse FO      overlap-  Gardner  2x2 CMA    fine FO    4th power  header   LLRs,
   GSOP, LOS     (tg_foe's)     save CD   Farrow   15 taps    loop       unwrap     pilots   FIFO
                     ^             |                 ^  |        ^ |                     |
                     |             |                 |  v        | |                     |
                     |             |             tg_srcmon       | +---- pilot lanes ----+
                     |             +-- spectrum sums ----------->+
                     +---------------- word W -------------------+

   tg_seq  <--- one lock signal per stage, commands back to every unit
   tg_csr  <--- APB4, registers, counters, event log, irq

Datapath formats
----------------

Inside the chain a complex sample is 24 bits, with 12-bit signed I in the low half and Q in the
high half. Lane k of a vector sits at bits ``[k*24 +: 24]`` and lane 0 is the oldest sample. The
top level and every unit take ``NS``, the samples per lane per cycle. The product uses 128 and the
layout runs use 8. From tg_tr on, the vector holds ``NSYM = NS/2`` symbol and midpoint pairs, and
from tg_mimo on it holds ``NSYM`` symbols per polarization.

.. list-table:: Vectors between units
   :header-rows: 1

   * - From
     - To
     - Contents per valid cycle
   * - ADC
     - tg_ingress
     - 4 lanes x NS x 8 bits
   * - tg_ingress
     - pre-rotator
     - 2 polarizations x NS samples, RMS 512 LSB per component
   * - pre-rotator
     - tg_cdc
     - 2 x NS samples, coarse frequency offset removed
   * - tg_cdc
     - tg_tr
     - 2 x NS samples, same scale
   * - tg_tr
     - tg_mimo
     - 2 x NS samples, lanes 2m and 2m+1 are symbol m and the midpoint after it
   * - tg_mimo
     - tg_foe, tg_srcmon
     - 2 x NSYM symbols, QPSK points at +-512 per component
   * - tg_foe
     - tg_cpr
     - 2 x NSYM symbols, residual frequency offset removed
   * - tg_cpr
     - tg_frm
     - 2 x NSYM symbols, carrier phase removed
   * - tg_frm
     - tg_demap
     - one aligned block per polarization, known symbols alongside

Frequency correction
--------------------

The carrier offset is removed in two steps. The CD coefficient set also carries the receive
matched filter, centred at 0 Hz, so the signal must reach tg_cdc close to baseband, or the filter
cuts the band edge on the far side of the carrier and tg_tr loses its clock tone from about
0.1 Rs (3.4 GHz) on. The pre-rotator therefore turns every sample back by the coarse word ``W``
ahead of tg_cdc. tg_foe measures the power ratio of tg_cdc's bins, which shows what ``W`` leaves,
and adds that estimate to ``W`` once per coarse run. After tg_mimo, tg_foe's fine loop removes
the rest, and while it is locked ``W`` slowly takes over its term beyond Rs/64, so drift is
followed ahead of tg_cdc as well. The two halves meet only through ``W`` and the spectrum sums, and the loop
through the pre-rotator, tg_cdc, tg_tr and tg_mimo is slow enough that its latency does not
matter. The tg_foe specification gives the load, the hold of the estimator after a load, and
the transfer.

Loops and bubbles
-----------------

The ADC drops ``valid`` for one cycle in every 1,024, and tg_tr's re-packer adds or removes
bubbles as the symbol clock drifts against the sample clock. A unit with a feedback loop (the loop
side of tg_tr, tg_mimo with tg_srcmon, the fine loop of tg_foe) and tg_cpr, which looks one vector
ahead, advances only on a valid input vector. Its registers sit behind the clock-gate wrapper,
whose enable is the input ``valid``, the reset and any active sequencer command. A bubble then
freezes the unit and reappears at its output one cycle later. Every loop delay is therefore a fixed
number of vectors, and the unit's output sequence does not depend on where bubbles fall. The
bit-true model is a per-vector model for that reason. The reset and the sequencer commands are
part of the enable, so a synchronous reset always reaches the gated registers, even while no
vector arrives.

Units without a loop carry bubbles along with the data.

Resets
------

``rst_n`` is the hard reset of the whole block. The soft datapath reset is a register bit in
tg_csr. Both are combined into one registered datapath reset for tg_ingress through tg_frm and
tg_seq. tg_csr, the coefficient banks of tg_cdc and the port side of tg_demap see only the hard
reset, so the registers and the loaded coefficients survive a soft reset and a beat already
presented on ``m_axis`` stays there until it is accepted. The interface specification gives the
exact rules.

Acquisition and recovery
------------------------

tg_seq steps through the acquisition in order: signal and GSOP settling, timing, equalizer, source
check, coarse frequency, fine frequency, phase and the frame hunt, then tracking. Each stage owns
one lock signal, every state has a programmable timeout, and a failure falls back only as far as the
stage that failed. The suspect flag of a beat is the OR of the flags carried with its symbols and
of the sequencer's ``lock_down``, so no symbol leaves unflagged while any lock is down. No beat
leaves at all before frame lock. tg_srcmon has no datapath of its own, so the top level ORs a low
``src_ok`` into the flag of tg_mimo's output vectors, and symbols that passed the equalizer during
a source loss stay flagged even if the lock returns before they leave.

Memories and clock gates
------------------------

Most state is wide and shallow and sits in flops next to its logic. The output FIFO goes through
``tg_ram_1r1w``, which builds arrays of up to 4,096 bits from flops and tiles larger ones from the
platform's 32x46 register file. ``tg_ram_sp`` does the same for single-port arrays with the 256x32
RAM. ``tg_ram_sp`` returns the word one cycle after a read, and ``rd_data`` holds while ``en``
is low and through a write. Clock gates go through ``tg_clock_gate``. There is one clock domain
and so no synchronizer.
