Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who had only the
requirements and the plan, and a second time later by reading the plan against the requirements.
The move of the coarse frequency correction ahead of the CD equalizer had a review of its own,
which worked through it an offset of +-5 GHz at +-200 ppm, a restart after a disagreement and the
warm restart after a loss of signal (rows C1 to C8). Each finding below is a concrete failing case worked through the plan. The table gives its
severity, the fix now in the design (or the reason for none) and the test or run that covers it.
Where no test covers a case yet, the table says so.

.. list-table:: Findings
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - At +200 ppm each valid vector brings 64.013 symbol pairs. A re-packer frozen with the rest
       of tg_tr cannot emit on the ADC's idle cycle, gains about 13 pairs per 1,024 cycles and
       overflows after a few thousand cycles.
     - high
     - The re-packer's read side runs every cycle and drains on the idle cycle. The fill bound is
       stated in the tg_tr specification.
     - tg_tr testbench ``ppm`` (22,000 cycles at +200 and -200 ppm with the idle cycle, exact conservation, no overflow); formal proof ``formal-tr`` (order, no loss, fill bound)
   * - R2
     - Half-symbol DGD at 45 degrees cancels the summed Gardner S-curve in any polarization basis,
       so timing loss, holdover timeout and cold acquisition repeat and no beat ever leaves.
     - high
     - Once tg_mimo is locked its tap-centroid offset is added to the timing error, which holds
       tracking through the collapse. For a cold start, see S2.
     - tg_tr testbench ``centroid_term`` (the centroid moves the sampling point); top-level test ``los_dgd`` (DGD at 45 degrees raised in steps while tracking), which fails and is listed as a known issue
   * - R3
     - A Y restart that reconverges onto the X source, or a coarse estimate with a repeated bias,
       succeeds locally and repeats forever with no timeout firing.
     - high
     - Each fallback row counts its consecutive uses and escalates after a programmable limit.
     - tg_seq testbench ``source`` and ``carrier`` (escalation of each fallback row); formal proof ``formal-seq``; top-level test ``escalation`` (repeated source loss, Y restarts up to the limit, then a cold start)
   * - R4
     - A tap-centering shift of one symbol under frame lock at the lane wrap puts two block ends
       in one vector or none, so a block is lost or repeated.
     - high
     - Taps are shifted only during equalizer acquisition. In tracking the centroid steers tg_tr
       and the re-packer absorbs the symbol count.
     - tg_mimo testbench ``centering`` (no shift while centering is disabled) and the tg_mimo checker; tg_frm checker (63 data blocks between headers). The drifting-delay top-level test is not covered yet
   * - R5
     - The two equalizer outputs keep their own constant phases. A joint fourth-power estimate
       splits the difference (30 degrees apart gives 15 degrees of error each) or cancels at 45.
     - high
     - tg_cpr estimates each polarization separately.
     - tg_cpr testbench (45 degrees between the polarizations, both derotated). The top-level test at 45 degrees is not covered yet (the top-level rotation tests ``imp_rotation`` and ``imp_combined`` use random rotations)
   * - R6
     - A soft reset while a beat is presented with tready low drops tvalid without a handshake,
       and an output FIFO overflow drops beats in the middle of a superframe.
     - high
     - A presented beat is held until accepted. A superframe cut short is closed by a beat with
       tlast and suspect from a reserved FIFO entry.
     - tg_demap testbench ``soft_reset_tready_low``, ``overflow_long_stall`` and ``out_enable_cut`` with the AXI4-Stream checker; top-level tests ``resets``, ``backpressure_out`` and ``frame_loss``
   * - R7
     - The block sends 0.984 beats per cycle, so an 8-beat FIFO drops beats under any tready duty
       below 98.4%.
     - medium
     - The interface specification states the FEC's tready contract and the FIFO holds at least
       12 beats (see S3 for the window form of the contract).
     - tg_demap testbench ``contract_8_1_8``, ``contract_bursts``, ``contract_random`` and ``overflow_duty``; top-level tests ``backpressure_in`` and ``backpressure_out``
   * - R8
     - A cubic point at m+mu needs x[m-1] to x[m+2], so the last symbols of a vector need samples
       that have not arrived.
     - medium
     - The NCO lays symbols out in a window that ends a few samples before the newest sample.
     - tg_tr testbench ``interpolation`` (every fractional position and both vector edges)
   * - R9
     - The block before a header has no closing pilot, so a quarter-turn step in its data leaves
       up to 43 symbols in the wrong quadrant with no suspect flag.
     - medium
     - The header's first symbol closes that block.
     - tg_frm testbench (quarter-turn steps in an ordinary block, in the last block before a header and in the header); top-level tests ``slip_data``, ``slip_last_block`` and ``slip_header``
   * - R10
     - tg_srcmon outside the freeze makes the MUCMA loop delay depend on where bubbles fall.
     - medium
     - tg_srcmon advances on tg_mimo's input valid and reads tg_mimo's output registers.
     - tg_mimo testbench ``bubble_independent`` (MUCMA on); model check ``mcheck-mimo``
   * - R11
     - The 256-sample overlap assumed zero roll-off. With a roll-off of 0.1 the overlap needed is
       260 samples at 5 GHz.
     - medium
     - The pulse is fixed at a roll-off of 0.1. The coarse offset is now removed ahead of tg_cdc
       (C1), so the equalizer sees at most the coarse estimate's error, about 0.35 GHz, which
       needs 209 samples. The full band is covered up to 4.6 GHz of residual. A smaller roll-off
       would weaken the Gardner detector.
     - Not covered yet at full size: ``make accept-q`` holds the +-5 GHz accuracy runs at NS = 128, which have not been run. At NS = 8 the QPSK frequency tests lock at every offset with BER and monitors within margin (two fail an exact pilot or header count), and the 16QAM ones lock but slip as at 0 Hz; the failures are listed
   * - R12
     - Full-size acceptance runs total about 4.5 million cycles, beyond a 30-minute CI.
     - high
     - The simulation rate is measured. CI runs a fixed subset of each acceptance set and the
       full sets run before a release.
     - The acceptance targets (``make accept``) and their budget of 4.6 million cycles are in the verification document, with the CI subset ``make accept-ci`` at NS = 8. At NS = 128 the testbench runs at 114 cycles per second (``make full-rate``), so the full set needs about 11 core-hours and does not fit CI
   * - R13
     - A coefficient write accepted on the swap's block boundary lands in the bank that just
       became active.
     - medium
     - Coefficient writes return PSLVERR while a swap is pending.
     - tg_csr testbench ``coef`` (writes refused while a swap is pending); formal proof ``formal-cdc``; top-level test ``cd_bank_swap`` (six swaps under traffic, the write during each pending swap refused)
   * - S1
     - A one-symbol DGD along the X/Y axes leaves both centre taps at tap 7, so Y leaves the
       equalizer one symbol after X. One lane offset for both polarizations either never locks
       or takes every Y pilot from the wrong place.
     - high
     - tg_frm hunts the header on each polarization separately, with its own lane rotator and
       whole-vector delay, and passes both pilot lanes to tg_foe.
     - tg_frm testbench (X and Y one symbol apart, in either order and across the lane wrap)
   * - S2
     - After a loss of signal at half-symbol DGD the warm restart starts with timing acquisition,
       where the summed S-curve is zero, and every cold attempt times out the same way.
     - high
     - After a timing timeout the sequencer retries with the Gardner detector on one projection
       at a time (X, X+Y, X+jY). At least one keeps 58% of the S-curve.
     - tg_tr testbench ``modes`` (each projection locks) and tg_seq testbench ``timing`` (the select steps after a timeout); top-level test ``los_cold`` (loss of signal with half-symbol DGD at 45 degrees switched on during it), which fails and is listed
   * - S3
     - A FEC that keeps "63 of any 64 cycles, gaps of at most 8" can hold tready low 8, high 1,
       low 8, which needs 16 FIFO entries, and a 12-beat FIFO overflows.
     - high
     - The contract is stated over a window: tready is low for at most 8 cycles in any 512
       consecutive cycles, which the FIFO covers.
     - tg_demap testbench ``contract_8_1_8`` (low 8, high 1, low 8 with no loss)
   * - S4
     - Registers on a clock gated by valid never see a synchronous reset or a one-cycle sequencer
       command that falls on a bubble, and leave reset with stale vectors.
     - high
     - The gate enable includes the reset and every active sequencer command, and commands are
       held levels.
     - unit testbenches ``reset_mid_traffic`` of tg_tr and tg_mimo, tg_cpr ``restart``; top-level test ``resets``
   * - S5
     - tuser can change while a beat stalls, if the suspect flag is the OR of in-band flags and
       the current lock state.
     - medium
     - tuser is fixed when the beat is first presented, and a lock lost during the stall flags
       every later beat.
     - tg_demap testbench ``lock_down_stall`` and the AXI4-Stream checker (payload and sideband stable while stalled)
   * - S6
     - Laser drift followed correctly by the fine loop exceeds the disagreement bound measured
       against the coarse value from acquisition, and interrupts a healthy link.
     - medium
     - The coarse estimator keeps running in tracking, and a disagreement is its current estimate
       against the total NCO frequency (since C1, the estimate of what the pre-rotator word leaves
       against the fine term).
     - tg_foe testbench ``disagree`` (raised for a coarse step, never during a drift that the fine loop follows); top-level tests ``disagree`` (frequency step) and ``drift`` (0 to 3 GHz ramp), both passing
   * - C1
     - At +-2.5 GHz and beyond the matched filter in the CD coefficients, centred at 0 Hz, cuts the
       band edge on the far side of the carrier ahead of any frequency correction. The Gardner
       clock tone falls to a few percent, timing lock keeps dropping and no frame locks. Widening
       the filter by 5 GHz restores timing but costs the equalizer at 12 dB.
     - high
     - A sample-rate rotator between tg_ingress and tg_cdc removes the coarse offset. Its word
       ``W`` is loaded with ``W + F_est`` from the power-ratio estimate, which now measures what
       ``W`` leaves. tg_foe's NCO keeps only the fine term, and the coefficients keep the
       matched filter.
     - top-level tests ``freq_qpsk_*``, ``freq_qam16_*`` (offsets -5 to +5 GHz) and ``edge_*_run``
       (+-0.98 Rs/8). Every QPSK case locks with BER and monitors within margin, and two still
       fail an exact pilot or header error count. The 16QAM cases lock but slip as at 0 Hz. All
       are listed where they fail. Not run at NS = 128
   * - C2
     - Right after a load, tg_cdc's blocks in flight and the estimator's moving sums still show
       the old word. At 5 GHz the estimator keeps reporting about 4.9 GHz against a fine term of
       zero, so ``disagree`` rises two cycles after the load and tg_seq falls back to COARSE.
       A new run started before those blocks have passed loads the same 4.9 GHz again and puts
       the signal 4.9 GHz off the other way.
     - high
     - The estimator is held cleared from the cycle after a load until 64 cycles after the ninth
       valid pre-rotator vector, which covers eight vectors of block span, the six-cycle
       pre-rotator and the spectrum delay of at most 35 cycles. ``disagree`` is masked while the
       hold lasts.
     - bound checker of tg_foe (``a_load_fresh``, ``a_load_not_settling``,
       ``a_disagree_not_settling``); top-level tests ``disagree`` and ``timeout_coarse``
   * - C3
     - A drift followed by the fine loop alone leaves the whole drift ahead of tg_cdc. The 0 to
       3 GHz ramp of ``drift`` brings the band-edge fault of C1 back near 3 GHz, where the
       equalizer's lock metric rises and zero LLRs leave unflagged.
     - high
     - While the fine loop is locked and ``|F_f|`` is at least ``2^18``, ``rnd_(s+7)(F_f)`` moves
       into ``W`` on every vector. The pair
       is a second-order loop with its zero 128 times below the fine loop's bandwidth, and on the
       test's ramp the signal stays within about 1.6 GHz of baseband.
     - top-level test ``drift`` (passes); tg_foe testbench ``fine`` and ``disagree slow drift``
       with the testbench standing in for the pre-rotator
   * - C4
     - A cold start flips the ingress conjugation hypothesis, which negates the offset. A word kept
       across it puts a 5 GHz signal 10 GHz off, outside the estimator's range, and every cold
       attempt fails the same way.
     - high
     - ``tr_restart`` (IDLE and COLD) clears ``W`` and the pre-rotator's phase in any cycle and
       restarts the estimator hold.
     - bound checker of tg_foe (``a_word_restart``); tg_foe testbench ``rotator`` (a restart clears
       the word); top-level tests ``escalation`` and ``timeout_coarse`` (cold starts after a
       fallback)
   * - C5
     - The warm restart after a loss of signal goes from SOURCE straight to FINE without a coarse
       estimate. A word cleared with the taps, or moved by a transfer during the loss, would reach
       FINE with the offset back at the CD filter.
     - medium
     - Only ``tr_restart`` clears ``W``. ``seq_freq_hold`` (HOLDOVER, LOS_HOLD and the warm path up
       to FINE) stops both the load and the transfer.
     - bound checker of tg_foe (``a_word_hold``); acceptance subset ``accept_ci_los`` (back in TRACK
       2,674 cycles after the signal returns, ``make accept-ci NS=8``); top-level test ``los_warm``
   * - C6
     - The word counts turns per symbol at the ADC clock and the fine term at the recovered symbol
       clock. At +5 GHz and +200 ppm the two differ by 1 MHz, so the transfer and the
       disagreement check see a small, steady mismatch.
     - low
     - None needed: the fine loop absorbs 1 MHz and the reset disagreement bound is 2.1 GHz.
     - top-level tests ``operating_neg`` and ``accept_ci_acquire`` (offset with a clock error)
   * - C7
     - With ``FOE_KAPPA`` at 0 the estimate is zero, ``W`` stays 0 until the fine loop locks, and
       the fine loop waits for timing, which cannot lock with 4.18 GHz on the CD filter.
     - medium
     - None. A zero ``FOE_KAPPA`` switches the coarse correction off, and the fine loop alone can
       then only work below about 2 GHz. The word transfer takes the offset over once it does.
     - top-level tests ``edge_qpsk_*_held``, which fail and are listed
   * - C8
     - On a channel without offset the estimate is the estimator's own error, 30 to 170 MHz. Loaded
       into ``W`` it turns the constellation ahead of tg_tr, whose L1 lock detector depends on the
       orientation. With a 5,000 ppm clock outside the loop's range, timing was declared locked in
       five of seven cold attempts, and on a static 20 dB channel the equalizer needed three cold
       starts.
     - high
     - An estimate below ``2^18`` (Rs/64, 533 MHz) starts the fine term instead, as the coarse term
       did before, and the word transfer stops while the fine term is below ``2^18``. A transfer
       of small fine terms left a word of 0.5 MHz on the 20 dB channel without offset, and the
       slow rotation dropped tg_tr's lock in TRACK every few thousand cycles.
     - top-level tests ``timeout_timing``, ``cd_bank_swap``, ``clean`` and the slip and frame-loss
       tests; tg_foe testbench ``coarse`` (estimates on both sides of the split). ``mode_change``
       fails on one unflagged 16QAM bit error, which the design before the pre-rotator shows at
       seed 2 as well, and is listed
   * - C9
     - On 16QAM at 17 dB with an equalizer that has not demixed, the fine loop drifts on noise
       until its gap to the coarse estimate passes the bound, and tg_seq goes back from FINE to
       COARSE, where a new coarse estimate cannot help.
     - medium
     - ``disagree`` also needs ``fine_lock``, so an unlocked fine loop is left to FINE's timeout.
       The bound (reset 4096) is eight standard deviations of the measured gap.
     - tg_foe testbench ``disagree``; top-level tests ``disagree``, ``drift`` and
       ``timeout_coarse``
   * - C10
     - In 16QAM at NS = 8 a vector whose only pairs touch the inner ring gives an angle that is
       rounding noise, which held the fine loop's error average near its lock limit.
     - medium
     - The error average moves only on vectors whose summed magnitude is at least 256. The loop
       still takes every vector.
     - tg_foe testbench ``qam`` and ``fine noise`` (spread measured against the spread computed
       from the detector's arithmetic)
   * - C11
     - The fine loop alone at its edge of Rs/8 was never run in a configuration the
       specification supports, because the coarse correction takes most of the offset first.
     - low
     - None needed. With unit CD coefficients, ``FOE_KAPPA`` at 0 and the disagreement bound at
       its maximum, the fine loop pulls in 0.98 Rs/8 alone.
     - top-level tests ``edge_qpsk_pos_plain`` and ``edge_qpsk_neg_plain``
   * - R14
     - 16QAM pilots sit on the inner points and are decided a quarter off about once in 650 at
       17 dB. Two neighbouring pilots wrong the same way turned the correct data between them by
       a quarter with no flag, and every lone wrong pilot counted two slips.
     - high
     - A data block leaves unflagged only when three known symbols in a row agree on its
       quadrant, and a slip needs the old quadrant on two known symbols and the new one on the
       next two. Blocks are held one step longer. R9 still holds.
     - tg_frm testbench ``pilot_lone`` and ``pilot_pair``; the scoreboard of every top-level test
       (no unflagged block a quadrant off); ``slip_data``, ``slip_last_block``, ``slip_header``,
       ``imp_combined``; ``accept_ci_slips``
   * - R15
     - The X training seed ``15'h0001`` opens with thirteen zero bits, and X's known symbols sum
       to ``47 + 25j`` per superframe at NS = 8. At 0 Hz the ingress DC removal takes that line
       out of every X symbol (3 dB on the clean 16QAM channel).
     - medium
     - None in the design yet. The seeds ``15'h02E3`` for X and ``15'h0FBB`` for Y, whose known
       symbols sum to +-1 in each part at NS = 8 and 128 (within +-3 at NS = 16 to 64), remove the
       loss (``framed_dc`` X -36.5 dB, ``qam16_clean`` 26.0 dB against 23.4 dB), and with the
       determinant detector ``timeout_timing`` no longer locks on its 5,000 ppm clock. With them
       the 20 dB QPSK runs gain about 3 dB, and ``imp_deskew`` and ``cd_bank_swap`` then read
       0.75 and 0.67 dB below the double-precision model (0.27 and 0.45 dB with the present
       seeds), so ``imp_deskew`` fails. The cause of that gap is not known.
     - tg_ingress testbench ``framed_dc``, which fails and is listed; top-level tests
       ``qam16_clean``, ``imp_deskew``, ``cd_bank_swap`` and ``timeout_timing``
   * - R16
     - The framing specification put the 16QAM header and pilots at the QPSK level ``A``, on the
       middle ring at 45 degrees and so off the 16QAM grid, which pulls the blind phase search in
       every window that holds one (3.8 dB lower in the double-precision model of the clean
       channel at NS = 8).
     - medium
     - In 16QAM the known symbols are the four inner points, as the channel generator already
       sent them.
     - top-level tests ``qam16_clean`` and ``freq_qam16_*``
   * - R17
     - Next to input bubbles ``gsop_settled`` rose a few cycles before the first vector that used
       the new GSOP matrix, so tg_seq could leave SETTLE ahead of it.
     - low
     - ``gsop_settled`` rises as that vector enters the matrix product, stated to the cycle.
     - ``mcheck-ingress`` at NS = 16 (``bubbles_orient_los``) and two checker assertions
   * - R18
     - The double-precision reference ran other algorithms and settings than the design (a fixed
       larger equalizer step, CMA ahead of RDE, a narrower timing loop, a long two-sided frequency
       average, a least-squares gain ahead of the 16QAM decisions), so the accuracy figure mixed
       algorithm and fixed-point loss.
     - medium
     - The model runs the specified algorithms with the register reset values, and the
       verification document lists what it does not share.
     - top-level tests ``freq_qam16_*`` and ``freq_qpsk_*``; ``make accept-q`` at NS = 8
   * - R19
     - No way existed to corrupt a stored coefficient's parity from the ports, so the parity
       report of the bank-swap corner case could not be tested.
     - medium
     - ``CD_INJECT.PARITY_INV`` inverts the parity of the next accepted coefficient write.
     - tg_cdc testbench ``parity_inject`` and ``parity_inject_repair``, tg_csr testbench;
       top-level test ``cd_parity``
   * - R20
     - A persistent parity fault logs one event per CD block and fills the event FIFO within
       about 32 blocks, so later events (a frame loss, for example) are lost.
     - medium
     - None yet. Every block is reported as specified.
     - tg_cdc testbench ``parity_inject`` (one pulse per block); no test of the event loss
   * - R21
     - Started from X, the block leaves reset with ``m_axis_tlast`` and ``m_axis_tuser`` unknown
       while ``m_axis_tvalid`` is low, because both come from the FIFO's read register, which
       holds nothing before its first read.
     - low
     - Both are driven low while ``m_axis_tvalid`` is low.
     - ``make gate-reset`` (outside CI), run before the fix only
   * - R22
     - 16QAM cold start in a random polarization state. In RDE the cross filters start at zero at
       the slowest per-tap step and hardly adapt, demixing outlasts EQUALIZE while RDE lowers the
       gain, and ``mimo_lock``, whose metric shrinks with the gain, rises on a mixed output.
     - high
     - The ring decisions pull the gain toward the inner ring (0.34 of the nominal power on
       ``qam16_operating_pos``) while the metric falls to about 2,000. With ring decisions the RDE
       cost is lowest at a gain of 0.38 with every point on the inner ring (0.0103 against 0.0323
       separated at 17 dB), so from a mixed start RDE slides there. The unit now acquires with CMA
       against ``R2 + R2/4 + R2/16`` until the first lock, with the geared fixed step on every tap
       (in 16QAM until the gear has run down after that lock) and a retry from a turned center
       start at each closed first-lock window (R24), and a 16QAM lock released before the gear has
       run down goes back to CMA. At NS = 8 the pilots fill one lane of every block, and with
       MUCMA the gradient and the metric kept lane 0, so on an attempt with the pilots there
       ``mimo_lock`` rose on the unseparated spike output (``qam16_state_40``). The lane now
       steps under MUCMA too, and the lock watches the three largest of four lane-phase averages,
       which keeps the pilots out of the decision. Both models follow it. Cold starts in drawn
       states then still failed in three of eight 17 dB cases (``qam16_drawn_m3300``, ``_p0800``,
       ``_p3600``), although tg_mimo separated the sources in the first attempt (own-source share
       0.98 to 0.99 at the lock): tg_ingress's GSOP statistics read only lanes 0 and 1 at NS = 8, the
       16QAM pilots slid across them with the clock offset, and the GSOP gains stepped by up to 1.26
       in amplitude after the lock, which dropped the lock or left the output at 0.6 of its power.
       The statistics now visit all eight lane positions equally, with one extra step per
       superframe, and the three cases pass. A plain step through the lanes repeated with the
       superframe and biased X's matrix at 0 Hz (``mode_change``).
       At NS = 128 the acquisition gear now spans ``4 + log2(NSYM/4)`` octaves down to an exponent
       of 8, so the other source's share left at the lock (about 2%) is gone before TRACK. On
       ``freq_qam16_m5000`` and ``freq_qam16_p2500`` the CMA lock came while tg_tr's frequency
       still pulled in after the coarse word load and was lost in SOURCE, so TIMING now waits
       until ``tr_lock`` has stood for 192 cycles.
     - top-level tests ``qam16_pol_state``, ``qam16_operating_pos``, ``qam16_operating_neg``,
       ``qam16_state_*``, ``qpsk_state_45``, ``freq_qam16_m5000`` and ``freq_qam16_p2500``, and
       the tg_mimo testbench ``lock_lane``, and the drawn-state tests ``qam16_drawn_*``
   * - R23
     - Cold start at -5 GHz. tg_tr raises timing lock on a steady but tiny contrast before the
       pre-rotator word loads, the lock falls, HOLDOVER holds the load off and freezes the loop,
       and after the load the phase can sit half a symbol off the tone, so the attempt goes cold.
     - high
     - The determinant detector's lock, held by the amplitude contrast (D4), no longer rises on
       the tiny tone ahead of the load.
     - top-level test ``freq_qpsk_m5000``
   * - R24
     - At NS = 8, CMA from the reset taps on an even split of the sources converges more slowly
       than one EQUALIZE (acquisition seed 7, |M11|^2 0.47; sweep cases 14 and 28 at 45 and 46
       degrees). With 16-block updates and the gear the metric of seed 7 falls below the
       threshold 13,244 cycles into EQUALIZE, but the first-lock window of 8,192 adapting vectors
       (M2) then bars the lock, so EQUALIZE still times out and each COLD resets the taps.
     - high
     - The double-precision model itself needs about 42,000 cycles on seed 7 and does
       not settle on case 14. An even split of the sources is a saddle of the CMA cost (0.358 at
       45 degrees against 0.103 separated for QPSK at 12 dB), where the mean gradient toward
       separation vanishes and the per-tap sign test sees only noise. Retries from the center
       spike turned by 22.5 degrees about the S2 and then the S3 axis, so that one start of the
       three lies well off the saddle in any state, pass ``qpsk_state_45`` in the design and the
       model, as part of the acquisition described in R22. The first-lock window (M2) still
       closes at a fixed count. With the lane-phase lock metric of R22, ``acquire_07`` reaches
       TRACK 23,625 cycles after ENABLE, and ``sweep_09``, ``sweep_14`` and ``sweep_28`` separate
       the sources.
     - acceptance runs ``acquire_07``, ``sweep_09``, ``sweep_14`` and ``sweep_28`` (``make NS=8
       build/accept/ns8/<run>.result``)
   * - R25
     - At NS = 8 a lock of X one symbol late passes its header checks and delivers unflagged wrong
       X beats, with the quadrant wandering from block to block, for 13 superframes until REHUNT
       (acquisition seed 4 on the previous tg_mimo). The bit-true model does the same. It is the
       first-hit hunt of D8.
     - high
     - As D8.
     - acceptance run ``acquire_04``
   * - R26
     - 70 ps DGD with 3 dB PDL at 40 degrees: tg_tr's L1 lock contrast reads -60 to 140 in TRACK
       against 300 to 480 on the acquisition seeds, and timing lock falls twice.
     - medium
     - None yet.
     - acceptance run ``sweep_22``, which fails and is listed
   * - R27
     - In every DP-16QAM accuracy run the design and the bit-true model part in 51 to 94 symbols,
       the first time in one level-bit LLR (b1 or b3) one step apart, for example 0xa759 against
       0xa769. After a cold restart tg_foe hands tg_cpr 9 vectors of leftovers (5 from tg_mimo's
       FIR, 4 from tg_foe's rotator), and tg_cpr's unwrap started inside them, so the design and
       the model started a quadrant or a half turn apart. tg_frm removes the turn, but half-up
       rounding ties and sign decisions at 0 are not symmetric under a turn.
     - medium
     - tg_cpr allows for 16 leftover vectors after a reset or restart. The unwrap starts on input
       vector ``F + V + 3`` and the lock counter moves from ``C = F + 2V + L + 23`` on, and the
       unwrap base keeps its reset value until the start, which also kills mutant M16.
     - tg_cpr testbench ``fill``; ``make bittrue-top NS=8 SEED=1 TEST=freq_qam16_0`` (0 of
       270,468 symbols differ with the balanced seeds of R15, 118 before)
   * - R28
     - The sent stream jumps by k symbols in TRACK (k not a multiple of the superframe). tg_frm
       kept its alignment until ``cfg_loss_misses`` header checks had missed, lane 0 of every
       block held a data symbol, and the three-pilot rule passed about one block in nine with
       wrong data and no flag. A clock step slips symbols the same way before timing lock falls.
     - high
     - Each block waits for the offsets of the four blocks after it, which must change at most
       once and not in both polarizations, and at least 6 of the last 8 pairs of neighboring
       offsets must agree. Six differing pairs in both polarizations drop the frame lock (a source
loss moves Y alone and stays tg_srcmon's). About 6e-4 of the jumps still
       leave one unflagged block (tg_frm specification, Quadrant correction and slips).
     - tg_frm testbench ``jump_*``; model check ``mcheck-frm``; top-level slip and frame-loss
       tests
   * - R29
     - At NS = 8 the X header and pilot 1 are five equal known symbols, so a payload whose last X
       data symbol of block 63 has their quadrant makes the alignment one symbol early match in
       every superframe, and the first hit in lane order took the lock with its header checks
       passing.
     - high
     - A hit also needs the step from pilot 63 to header symbol 0 at the same lane, which such
       a neighbor matches on one superframe in four. The blocks of a lock on a neighbor are
       flagged by the alignment check of R28 until its header checks miss.
     - tg_frm testbench ``echo_x``
   * - R30
     - tg_frm rotated each block by its own pilot's offset, so the pilot lane that tg_demap
       compared always showed the known pilot, and ``CNT_PILOT_ERR`` stayed near zero at 10 dB.
     - medium
     - A data block's lane-0 reference is the pilot as its neighbors expect it after the
       block's rotation, so tg_demap counts the pilots' own errors.
     - tg_frm testbench ``pilot_lone`` (two pilot bit errors); the pilot bound of the top-level
       link tests
   * - R31
     - A slip of tg_cpr's blind phase search took several symbols and straddled a pilot. In
       ``freq_qam16_m5000`` at NS = 8 the Y pilot of block 4 had already crossed into the new
       quadrant while the block's data were still 40 to 60 degrees off it, and the offsets
       ``2 1 1 1`` around the block passed the rule of R28, so the block left unflagged with all
       three Y symbols wrong.
     - high
     - A data block is clean only when the pilot before it, its own, the closing one and the two
       after that agree, so every data block within one pilot after a quadrant change or two
       pilots before it is flagged (at NS = 8 a fast phase ramp turned the data of a block while
       the next two pilots still showed the old quadrant, in ``tr_pol_qam16_lin22_dgd25``).
       A phase excursion that never moves a pilot out of its quadrant stays invisible to tg_frm,
       so tg_cpr also flags every vector next to a window whose blind phase search finds no
       clear phase (``qam16_state_40`` and ``qam16_drawn_m4600`` had each let one such beat out).
     - tg_frm testbench ``smear_late``, ``smear_early`` and ``smear_ahead``; tg_cpr testbench
       ``excursion``;
       top-level tests ``freq_qam16_m5000``, ``slip_*``, ``qam16_state_40`` and
       ``qam16_drawn_m4600``
   * - R32
     - A ``MODE`` commit on a running link switches every unit at once, so the blocks already in
       the chain, received in the old format, were decided in the new one and left unflagged.
     - high
     - tg_demap keeps its write side closed for 2,047 cycles after ``cfg_mode`` changes, longer
       than the chain's latency at every NS, and the superframe open at the commit is closed.
     - top-level tests ``mode_change`` and ``mode_change_strict``
   * - D1
     - A DGD between T/3 and 0.40T at 45 degrees while tracking: with a choice among the summed
       and projected Gardner detectors, the sum and a projection tie where their zeros lie T/6
       apart, and a handover moves the sampling point with timing lock up.
     - high
     - tg_tr drives its loop from the determinant of the 2x2 clock-tone matrix, whose zero is
       the principal-state midpoint at any DGD, with the fixes of D4 to D8 beside it.
     - top-level tests ``pol_dgd_sweep``, ``los_dgd`` and ``pol_cold_45``
   * - D2
     - Linear principal states at 67.5 degrees with half-symbol DGD: the X and diagonal
       projections tie with opposite signs, so a projection choice sees no error while a
       tone-magnitude lock stays up.
     - high
     - As D1.
     - top-level tests ``pol_cold_67``, ``pol_cold_circular``, ``pol_rotation_045`` and
       ``pol_rotation_050``
   * - D3
     - Warm restart after a loss of signal at 0.45T DGD and 45 degrees: a projection's zero lies
       up to a quarter symbol from where the held taps converged.
     - medium
     - As D1, with the tone smoothers held through the loss.
     - top-level test ``pol_los_warm``
   * - D4
     - In the determinant detector the S-curve repeats every half symbol, so its unstable point
       lies half a sample from the lock point, half the margin of the Gardner detector. At 12 dB
       and NS = 8 noise slips it, and a half-symbol slip after tg_mimo locks is not seen by the
       timing lock.
     - high
     - A single-period term from the sum tone beside the determinant, and a lock held by the
       amplitude contrast. ``noise_12db`` reads 0.127 sample RMS with no slip after lock.
     - tg_tr testbench ``noise_12db``
   * - D5
     - A half-symbol step of the NCO turns every clock tone against its smoother, so Q changes
       sign for about 64 vectors and drops the lock.
     - medium
     - The smoothers are negated with the first vector after the step.
     - no test isolates it
   * - D6
     - HOLDOVER with ``tr_freewheel`` raised froze tg_tr's lock metric, so after a polarization
       transient HOLDOVER could never relock and always ended in its timeout.
     - high
     - ``tr_freewheel`` is raised in LOS_HOLD only.
     - top-level tests ``escalation`` and ``disagree``
   * - D7
     - After a -5,000 ppm clock step the timing lock fell only after the carrier row had gone
       cold, so HOLDOVER was never entered.
     - medium
     - A run of 8 bad decisions confirmed by the amplitude contrast drops the lock once the
       contrast has been steady.
     - top-level test ``timing_loss`` and tg_tr testbench ``clock_step``
   * - D8
     - Which transmitted symbol lands in tg_tr's output lane 0 depends on the acquisition path.
       With a header hunt threshold below NSYM the symbol just before the header also makes a
       hit, and tg_frm keeps the first hit in lane order. With the determinant detector the X
       header of ``timeout_y_restart`` and ``source_loss`` (threshold 3 at NS = 8) lands in lane 1,
       tg_frm aligned X one symbol early, and almost every beat was flagged (724 slips).
     - high
     - The hunt takes the hit with the highest count, repeats an entry only while it matches
       best, and voids a hit beaten by the last lane of the vector before.
     - top-level tests ``timeout_y_restart`` and ``source_loss``, tg_frm testbench
       ``best_lane_*``
   * - M1
     - At NS = 8 CMA took its gradient from lane 0, where every pilot can fall. X's known symbols
       are not white, so CMA fitted X's filters to the pilots, and after a change to 16QAM RDE
       needed about 5,000 cycles to recover, with two unflagged zero LLRs.
     - medium
     - CMA steps its gradient lane with the block as RDE does (MUCMA keeps lane 0).
     - top-level test ``mode_change``, tg_mimo testbench ``cma``
   * - M2
     - A wrong ingress conjugation at NS = 8 doubles the CD to 400 ps/nm, which 15 taps invert
       about halfway. With working per-tap steps ``mimo_lock`` rose after 14,848 vectors and the
       link tracked 1.3 dB below the model.
     - high
     - The first lock after a taps reset must come within 8,192 adapting vectors. Later locks
       after a release are free, so warm restarts are not affected.
     - top-level test ``freq_qpsk_p5000``, tg_mimo testbench ``lock_window``
   * - M3
     - Half-symbol DGD at 45 degrees while tracking: the per-tap step levels sit near the slowest
       step (mean 88 to 94 of 96), so the taps follow neither the DGD steps nor the drift of the
       timing loop, and the tap centroid, which reads the taps correctly, stays at 0.
     - medium
     - With the determinant detector (D1) the timing loop no longer drifts at half-symbol DGD, so
       the taps need not follow it and ``los_dgd`` passes. The per-tap steps still sit near the
       slowest level in tracking, so a fast DGD change is followed slowly.
     - top-level test ``los_dgd``
   * - L1
     - The lint at NS = 128 runs each unit alone and tg_top on port-only copies of the units, and
       Verilator finds UNOPTFLAT only on a flattened design, so a loop through two units at
       NS = 128 is not seen there.
     - low
     - tg_top connects its units alike at every NS, the whole of tg_top is linted at NS = 8, and
       the elaboration refuses combinational loops in the whole design at both sizes.
     - ``make lint``, ``make elab``
   * - X1
     - From X with no initial values, tg_cpr's running-sum base took the unknown totals of the
       pipeline fill, so the window sums, the phase estimates and ``cpr_lock`` stayed unknown in
       a four-state netlist run.
     - low
     - The base adds nothing until its terms carry data of the current reset. Only differences
       of running sums are used, so every value after the fill is unchanged.
     - tg_cpr testbench and model check; ``make gate-reset`` once it runs on the present RTL
