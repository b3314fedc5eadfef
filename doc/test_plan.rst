=========
Test plan
=========

Every top-level test runs on ``tb_top`` with a fixed seed, from random
initial state, with the design's assertions on and the reset checker of
``dr_env`` active. The register tests take their expectations from
``dr_regs_model`` and from the cycle rules of the interface specification,
the transmit tests from the reference model in ``dv/model``, and the
measurements from NumPy. The cover points are the cases a test must reach.
A test that misses one of the points marked as checked fails.

Register, commit and reset tests
================================

These run on a two-path build (``top_p2``), and ``regs_access`` also runs
on all eight paths.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Test
     - What it checks
     - Cover points
   * - ``regs_access``, ``regs_access_p8``
     - Reset value of every register of the build, RW read-back of all
       ones, zeros and a random value, reserved bits reading zero, RO
       ignoring writes, W1C and RC clearing, W1P reading zero, ``SLVERR``
       with zero data for holes, absent path blocks, the adaptation range
       and both capture buffers, and no register changed by a refused write.
       Before the access checks a moved strobe sets the strobe bits of
       ``EVENT_STATUS`` and ``IRQ_STATUS`` (the first commit sets
       ``COMMIT_APPLIED``), a LUT write to the active bank is refused on
       every path, and ``CNT_UNDERFLOW[1]`` and ``CNT_CFR_DROPPED[0]`` of path
       0 get a preset count. Every W1C register must then read nonzero
       before its clear, and the two preset counters their count before the
       clearing read. The other RC counters have no event source in this
       test and are only checked to read zero, so their counting is left to
       ``regs_counters``, ``regs_saturation`` and the transmit tests
     - Every register of every path, every access type, every unmapped
       range
   * - ``regs_back_to_back``
     - Batches of queued writes and reads against the model, first with no
       stalls and then with random valid delays and ready stalls. Without
       stalls every channel must take one transfer per cycle, with the
       address and data of each write in the same cycle. With delays the
       address and data channels are drawn apart, and at least 16 writes
       must have them taken in different cycles
     - Back-to-back on both channels (checked), ``SLVERR`` inside a
       batch, stalled responses
   * - ``regs_commit``
     - Commit at the first strobe and at synchronized strobes, with
       ``COMMIT_ARMED``, ``COMMIT_TAKEN``, ``EPOCH``, ``SYNCHRONIZED`` and
       ``COMMIT_APPLIED`` compared with the apply cycle in every cycle
       around it. Shadow writes around the decision cycle, answered at
       ``h + 2`` before it and after the apply cycle from it on. A held
       frame length that must not reach the timer before the next commit.
       An arm two to five cycles before the decision (deferred with
       ``COMMIT_DEFERRED``) and one in the decision cycle (late with
       ``TABLE_LATE``)
     - Write taking effect in the decision cycle (checked), apply cycle
       seen from both sides (checked), deferral, late arm, frame length
       change without a mismatch
   * - ``regs_irq``
     - ``IRQ_STATUS``, ``IRQ_ENABLE`` and the ``irq`` level for strobe
       mismatch, strobe missing and commit applied. Twelve moved strobes
       with a write of one placed around each, with the outcome predicted
       from the handshake cycle (the set wins in the same cycle)
     - Clear in the cycle of the set for ``IRQ_STATUS`` and for
       ``EVENT_STATUS`` (both checked)
   * - ``regs_counters``
     - ``CNT_UNDERFLOW`` with a steady source (no count) and with none (an
       underflow every third cycle), read in every cycle so that every
       three consecutive reads add up to one, then read with stalls
     - Increment in the cycle of the clearing read (reached every third
       read)
   * - ``regs_saturation``
     - Three counters are loaded with ``0xFFFFFFFD`` from the testbench
       (a force on the counter flop, released at once) and events take them
       past the top: ``CNT_CFR_DROPPED[0]`` of path 0, while path 1 carries
       the same carriers and drops at least 16 peaks after the load,
       ``CNT_EVENT[6]``, while ``CNT_CAP_REJECT`` of path 0 counts at least
       four rejected captures (receiver off), and ``CNT_UNDERFLOW[1]`` of
       path 0 with its carrier stopped (an underflow every third cycle).
       Each must read ``0xFFFFFFFF``, and a read in the next cycle at most
       one. The underflow counter is then loaded again for rounds of four
       reads in consecutive cycles, each round one cycle later in the pull
       period, until an underflow has fallen both in the cycle of the
       clearing read and outside it. In every round the three reads after
       the clearing read must add up to one
     - Saturation of a path counter, an engine event counter and a CFR
       counter (checked), an increment in the cycle of the read that clears
       a saturated counter (checked)
   * - ``regs_protect``
     - PA protection on path 0 raising ``IRQ_STATUS`` bit 0, ``irq``,
       ``PATH_STATUS`` bit 5 and ``CNT_PROTECT``, the DAC silent at a zero
       backoff gain, ``METER_PEAK``, a clear that trips again while the
       carrier runs and one that holds once it stops, path 1 untouched
     - Trip, re-trip after a clear, clear holding
   * - ``regs_shadow``
     - A constant complex carrier on path 0 (I 8000, Q -5000). Shadow
       writes of half the output gain and of a disabled path leave the DAC
       means of I and Q unchanged for a frame, and the commit halves both
     - Shadow write not reaching the DAC, commit reaching it
   * - ``regs_reset``
     - Three rounds of reset asserted at a random point of a cycle while
       AXI transfers and a carrier stream run. Transfers offered during
       reset complete normally after it, every register reads its reset
       value, no carrier beat is taken without a commit, and ``dac_valid``
       rises in the first cycle in which the ports may accept and the DAC
       stays silent
     - Reset during a write, a read and a stream beat, access in the first
       cycle after reset on the AXI write and read channels

   * - ``regs_strobes``
     - Every ``wstrb`` pattern with a bit low, written to shadow registers,
       ``IRQ_ENABLE``, ``LUT_ADDR``, ``CTRL``, ``ID``, the W1C registers
       ``DPD_REFUSED`` and ``IRQ_STATUS`` with a bit set, the W1P registers
       ``LUT_DATA``, ``STRUCT_WRITE`` and ``DPD_COMMIT`` (whose effects show
       in ``LUT_ADDR`` and ``PATH_STATUS``) and the engine registers
       ``ADAPT_STEP``, ``CAP_TRIGGER`` and ``ADAPT_BRANCH``. Each answers
       ``SLVERR`` and changes nothing, and the next full write takes
       effect. Partial writes queued between full writes leave the others
       in order
     - Partial write to every access type, a partial write that would have
       been refused by the actuator, partial writes inside a queue

   * - ``regs_engine``
     - Every register of the adaptation engine: reset value, RW read-back
       of all ones, zeros and a random value inside the field's range,
       reserved bits reading zero, RO ignoring writes, RC clearing (with
       ``CNT_EVENT[6]`` preset to a count that its first read must return), and
       ``COEFF_LOAD`` reading zero while it moves ``COEFF_ADDR`` to the next
       index. Every other address of the engine range answers ``SLVERR``
       with zero data. The loop then runs on path 0 with the observation
       receiver off, so every capture is rejected: ``IRQ_STATUS`` bits 19
       and 22 set and no other engine bit, ``ADAPT_LAST_REJECT``, ``irq``
       following ``IRQ_ENABLE`` bit by bit, the write-one clear, and
       ``CNT_EVENT`` and ``CNT_CAP_REJECT`` agreeing, then reading zero
     - Every engine register, every hole, an engine interrupt enabled and
       masked, a read-clear counter

The per-path engine registers of paths that a build lacks are not
specified, so ``regs_engine`` leaves them out on the two-path build. The
loop enable bit of ``ADAPT_CTRL`` is written only by the event part of the
test, because it starts the loop.

The carrier stream cannot take a beat in the first cycle after reset,
because reset disables every carrier and a disabled carrier accepts
nothing. ``regs_reset`` therefore checks that it takes none.

Transmit-path tests
===================

These compare every DAC sample of every enabled path with the reference
model, cycle by cycle. They live in ``dv/tests/tx`` and run on a two-path
build unless named otherwise.

The random tests (``tx_random``, ``tx_random_p8``, ``tx_dpd_random``) draw
their window tables, paths, carriers and actuator structures from the
constrained-random classes described in the verification guide. The carrier
tests draw their carriers from the same classes with the rates held by the
mix, and ``tx_branch``, ``tx_dpd_edges`` and ``tx_ramps`` draw their
structures and window tables there too. ``tx_ramps`` turns off the window
and ramp constraints of the table class, because its windows may be shorter
than their ramps and its ramp code may exceed 8. The retune
and commit tests (``tx_retune``, ``tx_cfr_retune``, ``tx_window_change``,
``tx_late_arm``, and ``regs_commit`` and ``regs_shadow`` above) draw from the
same classes and hold their directed values with inline constraints, so
their carriers and unused windows change with the seed.
``make regress SEEDS=<n>`` runs these tests, ``tx_clamp`` and
``tx_build_restart`` over seeds 1 to ``n``. The other tests that set up
random carriers draw each one from ``dr_rand_carrier`` with its centre
inside plus or minus 150 MHz and a
gain from ``0x1800`` to ``0x4000``, at any rate or held at 122.88 MS/s.

Every transmit test also checks how much it compared. Every path cycle
that the model expects on the DAC must have been compared (none missed),
and at least half of the lane samples that the model places inside a TX
window must be nonzero. The sources loop random samples, so a run with
live carriers comes close to all of them, and a run that is silent for
half its windows fails. The fixed floor of 1,000 compared and 1,000
nonzero values stays as well.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``tx_fast_carriers``
     - Four 122.88 MS/s carriers over many schedules
   * - ``tx_slow_carriers``
     - Four 30.72 MS/s carriers over many schedules
   * - ``tx_mixed_carriers``, ``tx_mixed_carriers_p8``
     - A random mix of rates, also on all eight paths
   * - ``tx_retune``, ``tx_cfr_retune``
     - NCO retune with phase continuity, with and without CFR across the
       epoch change, and in ``tx_cfr_retune`` peaks in stage 1 after it
   * - ``tx_cfr_first``
     - CFR and clipper on from the first commit after reset
   * - ``tx_late_arm``
     - An arm after the boundary waits one frame and sets ``TABLE_LATE``
   * - ``tx_window_change``
     - A new window table across a frame, with a window at frame position
       0 and one spanning the boundary. All three tables must be applied,
       with no deferred or late commit
   * - ``tx_lut``
     - Software LUT loads with immediate and strobe swaps and refused
       writes to the active and pending banks
   * - ``tx_branch``
     - Branch enables and delays, drawn by the structure class, changed
       through the idle bank at three strobes, after which the bank of the
       last load must be active
   * - ``tx_close_windows``
     - Two windows 64 samples apart with peaks and actuator memory at the
       edges
   * - ``tx_underflow``
     - Bursty sources that hold samples back and drop some
   * - ``tx_late_enable``
     - A carrier enabled with an empty FIFO and fed at its nominal rate
   * - ``tx_nco_sync``, ``tx_nco_sync_p8``
     - A carrier on path 1 enabled with NCO sync to path 0
   * - ``tx_peak_burst``
     - Low thresholds so that peaks exhaust all twelve generators
   * - ``tx_protect``
     - Overpower on path 0 while path 1 keeps transmitting
   * - ``tx_protect_clear``
     - Six ``PATH_CMD`` clears per path on both paths, each 40 to 200
       cycles after a trip and well inside a window, with random response
       stalls. The threshold lies between the backoff and the full output
       power, so each clear brings the full gain back to the DAC until the
       path trips again, and every sample around it is compared. A clear
       counts only when the model's protection falls while the pair that
       takes the restored gain is inside a window and not zero
   * - ``tx_reset``
     - Reset in mid-traffic, then a second run from scratch, which must
       itself be scored on at least as many values as a whole test
   * - ``tx_strobe_move``
     - A frame strobe left out, the next one 37 cycles late, which
       resynchronizes the timer, and one more left out. The model must see
       one mismatch and three missing strobes, and ``EVENT_STATUS`` and
       ``IRQ_STATUS`` must hold the events it saw
   * - ``tx_bin_edges``
     - Actuator inputs exactly on magnitude-bin edges and one code below,
       with LUT entries that differ from bin to bin. The probe of the
       model's actuator input must see every model cycle, and a missed
       cycle fails the test
   * - ``tx_dpd_first_load``
     - Refused writes and commits with both banks invalid, bypass with DPD
       enabled and no valid bank, the identity set loaded into bank 1, a
       commit refused because a LUT write followed the structure, and DPD
       enables swapped between paths at a commit
   * - ``tx_dpd_saturation``
     - Entries near 2.0 on two branches with full-scale carriers, and
       ``CNT_DPD_SAT`` against the model
   * - ``tx_dpd_edges``
     - Four windows one cycle apart with a 15-sample memory tap, so every
       window starts from zero taps
   * - ``tx_dpd_strobe_commit``
     - A commit with ``at_strobe`` whose request reaches the actuator in the
       strobe cycle stays pending for a frame, and the swap at the next
       strobe falls inside a window that runs through the strobe
   * - ``tx_dpd_random``
     - 250 random LUT, structure and commit requests on both paths, with
       DPD enables changed at shadow commits, after both banks are fully
       loaded. The DPD enables come from ``dr_rand_txout``
   * - ``tx_dpd_reset``
     - Reset with a commit pending and LUT writes in flight, then a reload
   * - ``tx_ramps``
     - A new window table every frame with ``TDD_RAMP`` from 0 to 8 and 12
       (used as 8), four random windows of 1 to 600 cycles, some too short
       for their ramps, and two frames at a gain above unity with
       ``CNT_TX_SAT`` against the model
   * - ``tx_protect_edge``
     - A constant carrier whose largest 16-sample power sum is a multiple of
       16. Protection at exactly that mean power holds, one code lower it
       trips, and after a clear in the gap it holds again
   * - ``tx_meters``
     - ``METER_AVG`` read at random times and compared with the model away
       from its updates, ``METER_PEAK`` read in every gap, with
       ``METER_CFG`` from 0 to 7 and random gains drawn from
       ``dr_rand_txout``, and protection on path 0
       tripping and cleared in every gap
   * - ``tx_random``, ``tx_random_p8``
     - Random configurations, carrier mixes, retunes and windows over
       several frames, also on all eight paths. A carrier that keeps its
       rate keeps its stream across the commit, so it is retuned in
       mid-stream
   * - ``tx_clamp``
     - Values that the specification clamps: CFR stage count 3,
       half windows below 16 and above 32 (drawn from ``dr_rand_txout``),
       carrier rate code 3 and
       ``TDD_RAMP`` 13. Path 0 gets the out-of-range code and path 1 the
       value it acts as, with the same carrier samples, and the two DAC
       streams must be equal in every cycle as well as match the model
   * - ``tx_frame_min``
     - A committed ``TDD_FRAME_LENGTH`` of 1000, below ``FRAME_MIN``. The
       timer must leave sync at that boundary and stay out of sync at the
       next strobes, with the DAC at zero, and lock again after a commit of
       the right length
   * - ``tx_corner_tables``
     - Nineteen frames, each with a new window table and new settings on
       both paths. The first twelve tables take ramp codes 7, 8 and one of 9
       to 15 (drawn as 8 and written as the code), each with one to four
       windows. The next three have three windows each, with ramp code 0,
       one of 1 to 3 and one of 4 to 6. The last four have eight periods
       with one or two windows of 64 to 320 cycles, the first of them with
       two windows and a ramp code of 1 to 3. Path 0 runs two
       122.88 MS/s carriers, three 30.72 MS/s carriers or 61.44 MS/s
       carriers alone, with both CFR thresholds at ``0x4000`` or above and
       a first half window of 32.
       Path 1 runs four loud 122.88 MS/s carriers with low thresholds, so
       that both stages fill their generators and drop peaks inside short
       windows. Its windows with all twelve generators busy hold 24 peaks
       or more, so the bin of 12 to 23 peaks with all busy is left to
       ``tx_cfr_burst``
   * - ``tx_corner_swaps``
     - Both banks of both paths hold eight-branch sets with bin delays of
       0, 15 and 8 to 14. A swap at the frame strobe serves first the
       on-edge pair of a window, and at the next strobe a pair one to seven
       pairs into it. Then seven immediate commits, each accepted in the
       cycle that makes pair one to seven of a later window the first from
       the new bank. Last, path 0 loads a set with one branch and a bin
       delay of 15 into its idle bank and commits it immediately so that
       the on-edge pair of the next frame's first window is the first from
       that bank. The commit is accepted a few cycles before a strobe at
       which nothing is armed. Every DAC sample is compared around each
       swap
   * - ``tx_cfr_burst``
     - Each path runs one quiet 122.88 MS/s carrier with a burst of twelve
       impulses in the middle of its one window per frame, and the second
       threshold at 40 to 60 percent of the first. Six impulses at 72 to 85
       percent of the first threshold are peaks in stage 1 only. Six at 125
       to 150 percent follow 36 to 42 carrier samples later, and stage 0
       takes them while stage 1 still holds the first six, so all twelve
       generators are busy at once. Stage 1 sees the loud six again at
       about the first threshold and drops those that come before its
       generators are free, which makes 18 peaks in the window. After every
       burst the test compares the peaks that the model assigned and
       dropped per stage, ``CNT_CFR_DROPPED`` and the number of cycles in
       which the model had every generator busy with the counts that
       lowest-free allocation with the 129-cycle hold gives for the impulse
       positions. The DAC samples are compared throughout, so the RTL must
       have made the same assignments and drops as the model
   * - ``tx_first_strobe_take``
     - A first commit with a ``TDD_FRAME_LENGTH`` of 1000 is taken at the
       first strobe after reset, and a second strobe follows in the next
       cycle while ``COMMIT_ARMED`` still reads 1. A new NCO step for
       carrier 0 of path 0 is written from the decision cycle on. The
       commit must be applied once: ``EPOCH`` reads 1, ``COMMIT_APPLIED``
       is the only transmit interrupt, no event bit is set, the timer stays
       out of sync with the DAC at zero, and the next strobe changes
       nothing. A commit of the full frame length then locks the timer,
       and the DAC must match the model, which applies the new step only
       at that second commit
   * - ``tx_near_decision``
     - With two CFR stages on and new carrier settings before every case,
       an arm, and a carrier write while armed, take effect one to six
       cycles before a decision, on a path and carrier drawn by a
       constrained class. Each must defer the commit
       (``COMMIT_DEFERRED``), the commit must be applied at the next
       boundary, and both stages of every path must have a valid pulse,
       with ``PATH_STATUS`` against the model and the DAC bit-exact
       throughout
   * - ``tx_build_restart``
     - Pulse builds restarted by ``CAR_CFG`` and ``CAR_NCO`` writes while
       the commit is armed, with a frame of 4,096 cycles, one window, and
       carrier 0 at 122.88 MS/s and carrier 1 at 61.44 MS/s on both paths
       with both CFR stages on and the clipper off. A directed round first
       repeats a reported case on path 0: carrier 0 at gain ``0x4000`` and
       carrier 1 at ``0x3000``, thresholds 9,000 and 8,000 with half
       windows 16 and 20, the arm in cycle ``w``, a ``CAR_CFG`` write of
       carrier 0 to gain ``0x2800`` in ``w + 12`` and a ``CAR_NCO`` write
       of carrier 1 in ``w + 13``. Thirteen rounds drawn by
       ``dr_rand_restart_chain`` follow, each an arm and 2 to 6 carrier
       writes, mostly back to back or a few cycles apart and sometimes up
       to 40. The first write falls before the first tap write, in its
       cycle, during the tap writes or in the cycle of the last one, so
       each build phase is drawn at least once. Twice over, each
       restart-count bin is taken at the next boundary once and deferred
       once, by a last write 1 to 554 cycles before the decision, and a
       second chain then writes again in the frame after. One more round
       ends with both carriers of path 0 at gain zero, so its build has
       ``D = 0`` and leaves the pulse invalid, and the round after it must
       build a valid pulse. Every decision, ``COMMIT_DEFERRED`` and
       ``PATH_STATUS`` are checked against the model, every DAC sample is
       compared bit-exact, and the test counts the TX windows checked per
       epoch and fails when none was, or when an epoch had no window on
       path 0 or, with a valid pulse, no CFR peak. ``cg_restart`` and
       ``cg_restart_gap`` in the test's class sample the writes per chain
       against the build phase, the deferral and whether the build
       follows a deferred or invalid one, and every gap and register
       kind. The drawn rounds fill both groups on every seed, because the
       first long chain taken at its boundary holds one gap of each bin
   * - ``tx_peak_clear``
     - 400 ``METER_PEAK`` reads in bursts of eight with random valid gaps
       while the signal is on. Each read must return the largest power from
       its predecessor's sample cycle up to the cycle before its own, as the
       model records it cycle by cycle, so a lost or doubly counted sample
       next to a read fails
   * - ``model_selftest``
     - The reference model's own checks, without RTL. Among them, the
       receive window example of the TDD section and its continuous
       reception case: a path held open from the first commit, a commit
       that clears the continuous bit taken at the decision in cycle 7495
       and a mismatching strobe in 7496. The window must stay 1 with the
       first epoch in every cycle up to the first switch point of the new
       timer (11797), where the epoch toggles and the TDD window takes over.
       For pairs, the partner and joint bins of the actuator example (64 and
       32 give 50), paired and unpaired (the same bins, because an unpaired
       path sees its neighbour), the partner power lined up with the own
       sample before and after ``pair`` falls, the swap
       example of the actuator section with a strobe and a pulse that find
       one flag set, a refused commit in the swap cycle, and the pair
       protection example (``protect`` in cycle 110, backoff from 117), each
       band alone below its threshold, and one band above the pair threshold

Receive tests
=============

These compare the receive ports of every path with the receive model in
``dv/model``, cycle by cycle: ``rx_atten`` in every cycle, and on every
stream ``m_axis_rx_tvalid`` in every cycle and ``tdata`` and ``tuser``
whenever a beat is offered. They live in ``dv/tests/rx`` and run on a
two-path build with the receive chains on (``rx_p2``), and ``rx_p8`` on the
eight-path one. The settings come from ``dr_rand_rx_path`` (carriers placed
without overlap as on the transmit side, ``dr_rand_agc`` and
``dr_rand_rx_timing``), the ADC stimulus from ``dr_rand_adc`` and the pacing
of every consumer's ``tready`` from ``dr_rand_ready``. The testbench ADC
attenuates its input by the code that ``rx_atten`` showed the analog
latency earlier, clips it to 16 bits with ``adc_overrange``, adds the
path's own DAC output as transmit leakage where a test asks for it, and
drops ``adc_valid`` now and then with garbage data. The stream assertions
of ``dr_rx_axis_if`` (``tvalid`` low in reset, and ``tvalid`` and the beat
held until taken) are on in every test, and the receive monitor checks
that no stream offers a beat and ``rx_atten`` is zero over the reset span.

``make regress`` also runs the receive tests that draw their settings from
the seed: ``rx_basic``, ``rx_agc_leakage``, ``rx_frame_switch``,
``rx_disable_held``, ``rx_reset``, ``rx_strobe_resync``, ``rx_tdd_timing``
and the unit tests ``rx_agc_tdd``, ``rx_agc_random``, ``rx_ctl``,
``rx_ctl_offsets`` and ``ddc_random``. Each takes its draws from ``SEED`` through the simulator's
seed, so every seed gives other settings. A seed that fails becomes a test
of its own with the seed fixed in its target, as ``rx_agc_tdd_seed13``.

Every receive test against the model fails with fewer than 500 beats
taken, fewer than 300 nonzero ones, or any mismatch. ``rx_tdd_timing``
fails with fewer than 20,000 probe beats per path, a window that was never
both open and closed, fewer than two runs of carrier 3, no mismatching
strobe, no status read compared, or any difference. The tests that end with a quiet phase turn
every path off at a commit, silence the ADCs and then compare every
receive counter of every path with the model's count.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Test
     - What it checks
     - Cover points
   * - ``rx_basic``, ``rx_p8``
     - Random carrier mixes, gain control settings, window timing, TDD
       pattern and ADC stimulus on every path, with a second commit that
       draws them again (re-rates, retunes, enables and disables). The
       counters and ``RX_STATUS`` against the model at the end
     - Rate mix against carrier count, manual and automatic mode against
       TDD and continuous reception, ``adc_valid`` drops
   * - ``rx_agc_leakage``
     - Transmit leakage overranging outside the receive window of path 0
       causes no attack and no code change, a blocker that comes and goes
       in continuous reception on path 1 gives at least two attacks and two
       releases, and a blocker inside path 0's windows then attacks and
       releases at the window close (design review R12). Last, a high
       threshold below the signal drives path 1 to code 63, where it must
       count overloads and set the overload bit of ``RX_STATUS``
     - Attack in an open window and in continuous reception, release at a
       window close and at a block boundary, overload at the largest code
   * - ``rx_frame_switch``
     - A new window table, NCO steps and gains committed across a frame
       whose boundary lies in the receive window, with a positive offset on
       path 0 and a negative one on path 1, checked to the sample,
       including the frame-start and window bits (R13)
     - Beats in and out of the window, a frame-start beat on every carrier
   * - ``rx_disable_held``
     - Two carriers held with ``tready`` low until their queues overflow,
       then one disabled and one moved to 30.72 MS/s under the hold. The
       presented beats stay until taken, the disabled carrier gives exactly
       one beat after the release, the others carry on bit-exact, and the
       drop counters equal the model's (R14)
     - FIFO drops of a full queue, of a disabled carrier and of a
       re-rated one
   * - ``rx_reset``
     - Reset at a random point of a cycle with every stream, the ADCs and
       random ``tready`` running, twice. In the first cycle after each
       reset a receive-page write and a read of ``RX_STATUS`` (zero) are
       issued and every consumer is ready. The write must read back, and
       the run after the reset is compared like the one before it
     - Reset in mid-traffic on every stream
   * - ``rx_strobe_resync``
     - Five strobe realignments on two paths, one held open for continuous
       reception and the other in its TDD windows, every carrier running.
       ``dr_rand_rx_resync_plan`` draws which path is held open, one
       negative and one non-negative offset and the frame positions of the
       moved strobes, and ``dr_rand_rx_path`` the rest of each path.
       (1) The first strobe takes the first commit, and a mismatch 40 to
       400 cycles after the first decision cancels its switch point while
       neither path is receive live. No probe beat may come before the first
       switch point of the new timer. (2) A single mismatch late in the
       frame. (3) A commit that turns the held path to TDD with retuned
       carriers and the other path to continuous reception is taken at a
       decision, and a mismatch follows 40 to 400 cycles later, before its
       switch point. ``STATUS`` must show the commit taken and not yet
       applied after the mismatch, and the new settings and the epoch
       toggle must come at the first switch point of the new timer.
       (4) Two mismatching strobes in consecutive cycles, roles swapped.
       (5) A commit with a frame shorter than 1,024 cycles clears sync, the
       next strobe keeps it clear, and the one after that takes a commit
       that sets the continuous bit of the closed TDD path. Carriers 0 to 2
       run at 122.88 MS/s behind consumers that are always ready, so their
       beats carry the window flag of every cycle at ``dr_rx_path``, read
       back 28 cycles later. The flag is compared with the model in every
       cycle from the first switch point on, with no cycle left out. Apart
       from the model, the test computes from the TDD section the cycles
       ``t + 3`` of each realignment and the first switch point
       ``t + F + 1 + o`` of the new timer (from the later strobe of a
       double), and requires that the held path's window flag is 1 in
       every cycle from its first switch point to its switch to TDD, and
       the other path's from its switch to continuous reception to the end,
       that a TDD path's flag is 0 in every cycle from ``t + 3`` to that
       switch point, that no frame start comes in between, and that every
       probe carrier carries the frame start of each first switch point
       within two cycles. Every cycle of these spans must be read. The
       receive epoch of ``RX_STATUS`` is read before and after each
       switch point with a commit, ``STATUS.SYNCHRONIZED`` while sync is
       clear, and the mismatch bit of ``EVENT_STATUS`` at the end
     - A continuous path live across single, double and sync-clearing
       realignments, a path not yet receive live at one, a commit pending
       across one, and a switch from continuous reception to TDD and back
       at the first switch point after one
   * - ``rx_tdd_timing``
     - The receive timing of ``dr_tdd`` through the product, against
       ``dr_rx_window_calc``, a cycle-stepped calculation written from the
       TDD section alone that uses no class of ``dv/model``. Eighteen steps
       drawn by ``dr_rand_rx_tdd_step`` (each kind once in every six) commit
       new tables at random frame positions, some of them late, move the
       strobe after a taken commit, move or double a strobe on its own, or
       leave one out. Every commit draws a table from
       ``dr_rand_rx_tdd_table`` (up to four windows, wrapping and empty
       ones, a period of a quarter to a whole frame or 0, path enables) and
       per path from ``dr_rand_rx_tdd_path`` (guards up to 1,019, offsets
       over the whole register range, 469 to 511 included, continuous
       reception, and the enable and rate of carrier 3). Carriers 0 to 2
       give the window flag of every cycle and the frame-start flag, checked
       against the switch points. Carrier 3 must start and stop its runs in
       exactly the cycles that each switch point with a commit gives, and
       every beat of it is expected or refused to the cycle. A path whose
       continuous bit is set stays receive live across every realignment,
       as the calculation follows the TDD section, and the run reports how
       often that happened on each path. After each step
       ``EVENT_STATUS``, ``STATUS.SYNCHRONIZED`` and the receive epoch of
       ``RX_STATUS`` are compared, read clear of the cycles in which they
       change
     - Window kinds of every table that took effect (plain, wrapping, a
       guard that wraps, a guarded window over the whole period, empty,
       none used, continuous), with and without a commit at the switch
       point, and every kind of step

The receive units also have benches of their own in ``dv/unit``, each
comparing its unit cycle by cycle with the same model classes, except
``rx_numpy`` and ``rx_numpy_agc``, which measure against NumPy. These two
share ``dv/unit/common/tb_rx_numpy.svh``, which places ``dr_rx_path`` with the
ADC and its attenuator and reads the stimulus file. Each bench adds its own
settings lines and row format. The gain-control loop settings of
``rx_agc`` and ``rx_numpy_agc`` come from one base class in
``dv/unit/common/tb_agc_setting.svh``, and each bench adds its own fields
and constraints.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``ddc_random``, ``ddc_held``, ``ddc_reset``
     - ``dr_ddc`` against ``dr_ddc_model``: commits that enable, re-rate
       and disable carriers in mid-traffic with random ``tready`` and
       samples at the 22-bit limits, a disable and a re-rate that meet a
       held beat, and reset in mid-traffic with a commit in the first cycle
       after it. The first commit of ``ddc_random`` enables every carrier
       with rate code ``(c + 2) mod 3`` for carrier ``c``, so that the
       carriers start on all three rates
   * - ``ddc_clip``
     - Bursts of full-scale samples shaped by the x3 and half-band taps, so
       that the first half-band pass clips in both directions, bit-exact
   * - ``rx_agc_tdd``, ``rx_agc_continuous``, ``rx_agc_manual``,
       ``rx_agc_drops``, ``rx_agc_overload``, ``rx_agc_random``,
       ``rx_agc_reset``
     - ``dr_rx_agc`` against ``dr_rx_agc_model`` behind a bench ADC with
       the attenuator after the analog latency: releases at the window
       close with quiet blocks over several short windows, releases at a
       block boundary in continuous reception, manual codes, ``adc_valid``
       drops, overload at code 63, random settings and reset in mid-run.
       In ``rx_agc_continuous`` the window also closes from the cycle after
       the first hit of each blocker burst to the next frame start, so the
       attack for that hit comes out with the window low and the continuous
       bit set. The timer of the product no longer makes that case, because
       a realignment keeps a continuous path open, so the bin it reaches is
       a unit-level one only.
       Every run also checks that it saw what it claims
   * - ``rx_agc_closing_hit``
     - The same bench in automatic TDD mode without the blocker. A burst
       that clips at every code up to about 50 covers the last one to seven
       cycles of every receive window, so the attack for its first hit
       comes out after the close. The first window after reset attacks at
       code 0 with the hold-off run out, so every seed reaches the bin of
       ``cg_agc.x_attack_window`` with the window low and the continuous
       bit clear. The run fails without such an attack
   * - ``rx_agc_full_queue``
     - The same bench in manual mode with the window held open. Bursts of
       64 to 120 commits of free manual codes, one to four cycles apart,
       with an analog latency of 32 or more, then a pause of 1,000 to 3,000
       cycles. Each burst pushes young changes out of the compensation
       queue of both units (``D = 0`` and ``D = 2``), and every output is
       checked against the model, which follows the full-queue rule of the
       specification. The run fails unless both models compensated pairs
       with a base code other than their exact code. Every assertion is off
       from the first commit of a burst to eight cycles after its last
   * - ``rx_agc_tdd_seed8``, ``rx_agc_tdd_seed13``, ``rx_agc_tdd_seed14``,
       ``rx_agc_tdd_seed17``, ``rx_agc_tdd_seed34``, ``rx_agc_tdd_seed42``,
       ``rx_agc_tdd_seed43``
     - The ``tdd`` scenario on seeds that once ended without a leakage
       overrange (8, 13, 14, 34, 43) or without a release over several
       windows (17, 42), each kept as a case of its own
   * - ``rx_ctl``, ``rx_ctl_offsets``
     - The receive window, switch point, epoch and frame-start flag of
       ``dr_tdd_rx`` against a reference written from the TDD section, with
       random tables, guards, continuous reception and offsets of both
       signs, and in ``rx_ctl_offsets`` with every offset range drawn
       alike so that offset 0 and the clamped offsets reach a switch point.
       A resynchronization closes a path only when the continuous bit in
       effect two cycles after it is clear, and both runs fail unless some
       path was held open across a resynchronization.
       The third commit of both is drawn with no guard on any path, so that
       every run meets boundaries without a guard, and the run fails if it
       met none.
       ``rx_ctl`` also runs ``dr_regs_rx``: every counter against the event
       pulses, the clearing read, saturation with an increment in the cycle
       of the clearing read, and a write-one-to-clear against a set in the
       same cycle
   * - ``rx_regs_axi``
     - The receive pages reached through ``dr_regs`` over AXI4-Lite, with
       and without receive chains, including the ``SLVERR`` answers and the
       zero reads of a build without them
   * - ``rx_path_model``
     - ``dr_rx_path`` against the composed path model on NumPy carriers,
       every beat, ``tuser``, ``rx_atten``, event and status
   * - ``rx_numpy``
     - EVM, alias rejection and the level across attenuation steps of
       ``dr_rx_path`` on NumPy carriers, against the customer's figures
   * - ``rx_numpy_agc``
     - ``dr_rx_path`` in automatic gain control behind a bench ADC, which
       applies the code of ``rx_atten`` after the analog latency, quantizes
       to 16 bits and raises ``adc_overrange`` when it clips. Four NumPy
       carriers run through seven TDD frames, with transmit leakage 20 dB
       above full scale in every TX window and a blocker that clips the ADC
       inside a receive window. Continuous reception follows, first with a
       blocker just above the high threshold and then with one that clips,
       then a high threshold that the carriers alone exceed at every code,
       which drives the code to 63, and last the first settings again.
       ``tready`` of each carrier comes from a constrained-random pacing
       class. Its steady mode holds ``tready`` high and ends any stall left
       from the draw before. From the recording alone, NumPy checks the ADC
       samples against the stimulus and the recorded codes, replays the
       gain control rules on the recorded ADC and window and checks every
       code change against them (step, cause inside the window, hold-off, quiet blocks, release
       at a close or a block end, overload), checks the window and
       frame-start flags of every beat, and measures the EVM and the level
       across every step. It then gives the measurement twelve altered
       copies of the recording, and each of them must fail. The run takes
       about 55 CPU-seconds, of which the build is about 30

The draws of ``ddc_random``, ``rx_agc_continuous`` and
``tx_corner_tables`` described above reach three covergroup bins that the
whole-suite coverage run had left unhit. We reran these tests, the other
``rx_agc`` scenarios and ``rx_numpy_agc`` on the coverage build, one
result target each with ``SEED`` 1 or the fixed seed of its target, and
read the bins from their data.
``cg_commit.x_mix`` of carrier 2 at rate code 1 was hit once,
``cg_agc.x_attack_window`` of an attack with the window low and the
continuous bit set 15 times, and ``cg_tdd.x_ramp_windows`` of a ramp code of
1 to 3 with two windows 3 times. No bin or RTL point that the earlier data
hit was lost. Every rerun test also passed on the same seed in the normal
build. The steady crosses of ``cg_stream.x_handshake`` with ``tready`` low
cannot be reached, because the steady pacing never drives ``tready`` low, and
they are excluded with that reason.

Gain-control TDD scene
----------------------

``rx_agc_tdd`` fails unless its run sees a leakage overrange outside the
receive window and a release whose quiet blocks take more than one window
(``N * 2^(B-1)`` counted cycles above the window length). Both depend on
the scene more than on the settings, so the bench draws every TDD scene and
every setting of the run under the rules below, and every seed reaches both.
The leakage rule holds for the scenes of the other scenarios as well.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - Rule
     - Reason
   * - Leakage from 1,300,000 to 2,600,000 ADC codes at code 0
     - At code 63 (a gain of 1/37.58) the leakage sample nearest its peak
       still clips against a carrier of 6,000. Outside the window the code
       stays where the blocker left it, which can be any code up to 63, so
       every closed window overranges
   * - Blocker from 40,000 to 300,000, on from the first cycle for at least
       one window, attack step 1 to 16
     - The blocker clips at code 0 in the first window, so the run attacks
       at once and the code leaves 0
   * - Window at most 800 cycles, ``B`` from 6 to 10, ``N`` from 2 to 8,
       quiet blocks of more than one window and at most three
     - Every release of the run counts as one over several windows
   * - Low threshold above ``(carrier + 1)^2``
     - The carrier alone is quiet at every code, and its peak stays under
       the smallest high threshold (``2^27``), so only the blocker stops
       the quiet count
   * - Blocker off for at least six periods, first commit after the first
       on and off times, no ``adc_valid`` drops
     - The block in progress and the quiet blocks take at most 4.5 windows
       of counted cycles, so the release is due within five periods of the
       blocker going off and the close follows in the sixth

Either a release comes while the blocker is on, or the code is still above
0 when it goes off and the quiet phase releases it. For example seed 8 draws
a period of 2,243 cycles, a window of 624, a blocker of 119,724 and leakage
of 2,384,334, and its first setting counts 8 blocks of 128 cycles (1,024
cycles, 1.6 windows). Seeds 8, 13, 14, 17, 34, 42 and 43 stay in the suite
as ``rx_agc_tdd_seed<n>``. Under the earlier draw, leakage from 40,000 to
200,000 stayed below full scale at the codes that the blocker held, and
quiet blocks could fit in one window or need more cycles than came before
the next commit.

Adaptation tests
================

These run on a two-path build (``adapt_p2``) from ``dv/tests/adapt``. Path 0
carries the four OFDM carriers that ``dv/py/cfr.py`` writes, with both CFR
stages on, and the loop adapts it against its own ``dr_pa_model`` through
the receiver model. The scoreboard keeps comparing every DAC sample of both
paths with the reference model while the loop writes LUTs and commits.

The model learns every set from the actuator port of each path. A monitor
is bound into every ``dr_path`` instance and logs each request that the
port accepts (``req_valid`` and ``req_ready`` high) with its cycle, and each
response. The listener applies an accepted request to that path's actuator
model right after the model has stepped the request's cycle, because the
actuator section puts its effect in the next cycle, and it expects the
response one cycle later with the refusal that the model predicts. Loop and
software requests take the same route, so the model learns every LUT
entry, structure and commit whoever sends it, and a software write that the
lock refuses never reaches it. Register writes then only move the model's
LUT address. Each accepted commit also keeps a copy of the committed bank.

The transmit tests in ``dv/tests/tx`` apply an actuator request to the
model two cycles after the handshake of its register write, without looking
at the port. The register section offers the write to the arbiter in the
cycle after the handshake, and the arbiter's register passes it to the
actuator in the cycle after that, because no loop runs in these tests. ``tx_dpd_immediate_swap`` is built here, so that its swaps inside
windows are scored from the port itself.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``adapt_port_loads``
     - Software loads and immediate commits in the middle of windows on
       both paths, a strobe commit and writes refused while it is pending,
       all scored through the port monitor alone
   * - ``tx_dpd_immediate_swap``
     - Eleven immediate commits per path, each accepted between frame
       positions 1,000 and 6,300 of a window that spans almost the whole
       frame, with random sets of up to eight branches and memory taps on
       alternating banks. Every DAC sample is compared across each swap, so
       a first pair from the new bank one cycle early or late fails. The
       test also checks from the recorded actuator input that 32 cycles on
       either side of every first new pair lie in one window
   * - ``adapt_closed_loop``
     - The loop on path 0 with 32 coefficients (branches 0 to 5 with
       orders 8, 6, 6, 4, 4 and 4, delays up to 3) and 8,192-sample
       captures, four iterations, no divergence, the iteration interrupt,
       every DAC sample bit-exact. It dumps the amplifier input and output
       and the actuator input of one window before the loop starts and one
       after each iteration. ``dv/py/adapt.py`` then measures ACLR of the
       amplifier output by Welch PSD (the bands of the CFR measurement),
       NMSE between the actuator input and the amplifier output after
       alignment to 1/64 sample and a least-squares gain, and
       ``ITER_CYCLES``. The targets are an ACLR gain of at least 15 dB and
       an NMSE below -35 dB after the fourth iteration, and at most 600,000
       cycles per iteration. The test runs seed 1 and fails on a miss.
       ``make adapt-metrics`` runs the same simulation over the seeds of
       ``ADAPT_SEEDS`` (1 to 5 by default), each with its own carrier
       symbols, prints a line per seed and the worst figure, and fails only
       when a figure cannot be computed or a seed's own checks fail
   * - ``adapt_lstsq``
     - ``PATH_REF_GAIN`` is written after the first ``TX_GAIN`` commit.
       The loop enable is cleared while
       the second iteration loads its update, so that update commits and
       no further capture is taken. With the loop idle, both capture
       buffers are read over AXI4-Lite and found, word for word, in the
       testbench's record of the actuator input and of the observation
       port, with the observation starting ``CAP_LOOP_DELAY`` samples
       after the reference and the reference inside one window and past
       its ramp. ``dv/py/adapt.py lstsq`` then aligns the capture
       itself, forms the error with the programmed ``PATH_REF_GAIN`` and
       solves the basis fit with ``numpy.linalg.lstsq``. The hardware's
       update is the difference of the two committed LUT sets divided by
       the step. Its residual NMSE must be within 0.5 dB of that of
       ``lstsq``
   * - ``adapt_overrange``
     - ``obs_overrange`` for 64 cycles in the middle of a capture. The
       capture is rejected (``ADAPT_LAST_REJECT`` reads overrange on path
       0, ``CNT_CAP_REJECT`` and ``CNT_EVENT[6]`` count it, ``IRQ_STATUS``
       bit 22 is set), the retry succeeds and the iteration completes
       without the retries being exhausted
   * - ``adapt_low_drive``
     - Carriers 36 dB down, so nearly every sample falls in bin 0 and the
       higher basis powers vanish. Every solve fails on the pivot floor
       (``CNT_SOLVE_FAIL``, ``IRQ_STATUS`` bit 18), no iteration completes
       and only the identity set is ever committed
   * - ``adapt_drift``
     - After four iterations the amplifier gets more compression, more
       phase shift and another input filter. Every 1,000 cycles the test
       reads ``PATH_NMSE`` and the counters, takes each change of
       ``PATH_NMSE`` as one judgement, and follows the judgement table
       through them to know the recorded NMSE of the last good set and
       whether the active set is newer. After the drift one judgement of
       the last good set itself must measure worse than its record by more
       than ``NMSE_MARGIN``. It must be accepted, with an update after it
       and no rollback. Within six more iterations there is at most one
       rollback, every divergence comes with a rollback,
       ``PATH_ADAPT_STATUS`` shows no newer set after it, no identity
       reload occurs, the last judged NMSE is below ``NMSE_TARGET``, and
       the NMSE of a dumped window is below -35 dB again. On seed 1, for
       example, the first update judged after the drift measures -32 dB
       against a record of -56 dB and is rolled back, and the restored set
       then measures -32 dB against the same record and is accepted
   * - ``adapt_long``
     - 24 iterations, the last 20 after convergence. After each one the
       gain from the actuator input to the amplifier output over a window
       must stay within 0.1 dB of the gain after the fourth, and no
       divergence may be counted
   * - ``adapt_ref_gain``
     - ``PATH_REF_GAIN`` is written as 1.6 while ``TX_GAIN`` is still zero
       after reset. It must read 1.6 after the first gain commit and again
       after four iterations, with the NMSE below target and no divergence.
       The rms ratio of the actuator input to the observation, over 4,096
       cycles inside one window, must then be within 0.3 dB of 1.6, which
       shows that the loop aligned to the written gain and not to the one
       it would measure itself (about 1.4)
   * - ``adapt_structure``
     - After two iterations branch 3 is enabled on ``u(n - 2)`` and
       ``r(n - 2)``, and branch 2 moves from ``r(n - 1)`` to ``r(n - 2)``,
       which takes the basis from 16 to 20 coefficients. The first commit
       with the new branch enables is taken as the remapped set. The loop
       enable is cleared while the update of that visit loads, so the
       update commits and no later capture is taken. Both capture buffers
       are then read and checked as in ``adapt_lstsq``. The capture must
       lie between the remapped set and the update, and both must carry
       the new structure. ``dv/py/adapt.py lstsq`` aligns the capture,
       forms the error with the ``G_ref`` read from ``PATH_REF_GAIN`` and
       fits the new basis with ``numpy.linalg.lstsq``. The hardware's
       update is the difference of the two LUT sets divided by the step,
       and its residual NMSE over the capture must be within 0.5 dB of
       that of ``lstsq``. On seed 1 a fit with the old basis leaves 2.6 dB
       more residual than one with the new basis, so the comparison tells
       the two apart. The loop then runs two more iterations. Every commit
       after the change carries either the old structure or, from some
       commit on, exactly the new one, and no divergence occurs
   * - ``adapt_pending``
     - A software ``LUT_DATA`` write while the loop loads the path answers
       ``SLVERR`` and sets ``DPD_REFUSED``. After the next loop commit a
       software set is committed for the strobe, and 16 strobes are held
       back. Meanwhile no loop request is accepted and nothing is
       committed. The strobe then swaps the software set in, and the
       loop's next commit restores exactly its own last set
   * - ``adapt_empty_symbol``
     - After convergence the carriers go silent for 150,000 cycles. The
       captures are rejected on the power floor (``ADAPT_LAST_REJECT``
       reads low power), nothing is committed, the active bank stays and
       no divergence is counted. With the carriers back the loop completes
       another iteration

The corner cases keep simulation time down with 16 coefficients (branches
0 to 2 with orders 8, 4 and 4) and 2,048-sample captures. ``adapt_long``
uses eight coefficients, 1,024-sample captures and 8,192-cycle frames.
Only ``adapt_closed_loop`` and ``adapt_lstsq`` use the
full 32 coefficients and 8,192 samples. Every test above adapts path 0 of the
two-path build, and path 1 is compared with the model throughout.

Eight paths
-----------

``adapt_eight`` runs on the eight-path build (``adapt_p8``). Every path
carries the same four carriers, rotated by 1,500 carrier samples per path so
that no two composites are alike, and every path has DPD and adaptation
enabled. Each path drives its own amplifier, listed in the table below. The
filters reach two or three samples back and their inverses are IIR, and the
Saleh curves are not polynomials, so no path's basis can fit its amplifier
exactly.

.. list-table:: Amplifier of each path in ``adapt_eight``
   :header-rows: 1
   :widths: 8 34 34 12 12

   * - Path
     - Input filter taps
     - Output filter taps
     - AM/AM alpha, beta
     - AM/PM alpha, beta
   * - 0
     - 0.93, 0.10 - 0.05j, -0.04 + 0.02j
     - 0.96, -0.07 + 0.04j, 0.02 - 0.01j
     - 1.00, 0.60
     - 0.35, 0.60
   * - 1
     - 0.90, 0.14 - 0.03j, -0.06 + 0.04j, 0.02j
     - 0.95, -0.05 + 0.06j, 0.03
     - 1.00, 0.45
     - 0.25, 0.80
   * - 2
     - 0.96, -0.08 + 0.06j, 0.03
     - 0.92, 0.09 - 0.05j, -0.04 + 0.03j
     - 1.00, 0.75
     - 0.45, 0.50
   * - 3
     - 0.88, 0.16 + 0.02j, -0.05 - 0.03j
     - 0.97, -0.04 - 0.03j, 0.02 + 0.02j, -0.01
     - 0.95, 0.55
     - 0.20, 1.00
   * - 4
     - 0.94, 0.06 - 0.08j, -0.03 + 0.01j
     - 0.94, -0.09 + 0.02j, 0.04 - 0.02j
     - 1.05, 0.85
     - 0.30, 0.40
   * - 5
     - 0.91, 0.12 + 0.05j, 0.03 - 0.05j, -0.02
     - 0.98, -0.06, 0.01 + 0.03j
     - 1.00, 0.50
     - 0.50, 0.90
   * - 6
     - 0.97, -0.05 - 0.04j, 0.04 + 0.02j
     - 0.90, 0.11 + 0.03j, -0.05 - 0.02j
     - 0.98, 0.70
     - 0.15, 0.30
   * - 7
     - 0.89, 0.13 - 0.07j, -0.02 + 0.05j
     - 0.95, -0.08 - 0.04j, 0.03 + 0.02j
     - 1.02, 0.65
     - 0.40, 0.70

The middle block maps a magnitude ``r`` to ``alpha_a r / (1 + beta_a r^2)``
and adds the phase ``alpha_p r^2 / (1 + beta_p r^2)``, as in
``dr_pa_model``. With no predistortion the ACLR of the eight amplifier
outputs lies between 31.7 and 36.0 dBc.

The test dumps one window of every path before the loop starts, with every
actuator in bypass. It then enables the loop on all eight paths and polls
``CNT_ITER``. A path whose count reaches four has its adaptation enable
cleared, so its next visit ends without an update, and once all eight are
done the loop is stopped and a second window of every path is dumped.
``make test-adapt_eight`` then checks:

* the order of visits, taken from every change of ``obs_select`` while
  ``obs_select_valid`` is high, against the round robin of the
  specification over the paths whose adaptation enable is set (the first
  visit after reset is not checked, because the specification does not name
  it),
* that every loop commit is an immediate one inside a visit of its own path
  (the identity load may also come just before the first visit of its path,
  in the housekeeping),
* exactly four iterations, five commits and no divergence per path, and
  ``CNT_EVENT[5]`` at 32,
* every DAC sample of all eight paths against the model, which learns each
  loaded set from the actuator port, so a commit that is not hitless on any
  path fails,
* per path, by ``dv/py/adapt.py eight``, an ACLR gain of at least 15 dB over
  the window without predistortion and an NMSE below -35 dB, measured as in
  ``adapt_closed_loop``.

The eight-path build simulates 800 to 1,200 cycles per second on the shared
machine, a few times slower than the two-path build. To keep the run near
30 minutes the test uses 16 coefficients and 2,048-sample captures, as the
corner cases do. With the least-squares delay search of ``dr_align`` one
visit takes about 65,000 cycles and the whole run 2.2 million cycles. The
simulation took 27 CPU-minutes in a CI run pinned to two cores. The NumPy
measurement adds two to three minutes, and the test's time limit is 90
minutes.

CI has a budget of 150 CPU-minutes, which the eight-path engine tests would
use up by themselves. ``adapt_eight``, ``adapt_protect_other``,
``adapt_gain_step``, ``adapt_tdd_commit``, ``adapt_floor_p8``,
``adapt_path_rejects`` and ``adapt_path_reload`` are therefore in
``SLOW_TESTS``, which ``make slow-tests`` and ``make coverage`` run and
``make test`` does not. ``adapt_events`` and ``adapt_protect_captured`` stay
in CI, so that the round robin, every loop event and protection against the
loop are run on eight paths in every landing.
The iteration-cycle target is measured on 8,192 samples and 32 coefficients
by ``adapt_closed_loop``. ``make adapt-metrics-8`` runs the same simulation
and prints the figures without failing on a miss. ``make
adapt-metrics-8-full`` runs it at the full size instead (``+ADAPT_FULL``, 32
coefficients and 8,192-sample captures), which takes about 13 million
cycles.

Gain steps, on-edges and the power floor
----------------------------------------

These also run on the eight-path build. All eight paths transmit
the same four carriers, each path starting the carrier files at its own
eighth, with both CFR stages on. The adapting paths have DPD on and the
others stay in bypass. The scoreboard compares every DAC sample of all
eight paths with the model throughout. The build simulates only a few
hundred cycles per second, so every test uses eight coefficients (branches
0 to 2 with orders 4, 2 and 2, unless stated), 1,024-sample captures,
4,096-cycle frames and a ``TRACK_INTERVAL`` of 2,000 cycles, and stays
under 400,000 cycles. Each takes three to seven minutes on a quiet machine
and up to about 22 minutes with other eight-path runs beside it.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - What it checks
     - Cover points
   * - ``adapt_gain_step``
     - Paths 2 and 5 adapt. The window runs from frame position 2,048
       across the strobe to 1,536, and ``CAP_TRIGGER`` (1,816) puts every
       capture over the strobe. After three iterations per path, once
       ``ADAPT_STATUS`` shows both converged, one commit takes ``TX_GAIN`` of
       path 2 from ``0x4000`` to ``0x47CF`` (+1.00 dB) and that of path 5 to
       ``0x2000`` (-6.02 dB). It is placed at a strobe under a capture of
       path 5, which must be rejected with ``DR_CAP_GAIN_CHANGE``
       (``ADAPT_LAST_REJECT``, ``CNT_CAP_REJECT``). Path 2 is between visits
       and is rescaled before its next capture. ``PATH_REF_GAIN`` of each
       path must become its old value times old over new gain within a
       relative 1e-6. The gain from the actuator input to the amplifier
       output, measured over DAC positions 2,112 to 4,063 of one frame before
       the step and after four more iterations per path, must move by the
       commanded step within 0.31 dB. That bound is twice
       ``20 log10(1 + sqrt(NMSE))`` at -35 dB, since a residual error of that
       NMSE can move each of the two measurements by that much.
       ``PATH_NMSE`` must fall below ``NMSE_TARGET`` within four iterations
       of the step. The visits are read off ``obs_select``, and the loop
       events off the per-path counters and ``CNT_EVENT``, which are polled
       every 2,000 cycles and credited to the visit that had settled when
       the polled span began. The first visit of each path after the step
       that shows a judgement (an iteration, a solve failure, a divergence
       or an identity reload) must show no divergence and no rollback, and
       no visit may show two judgements. From the poll that sees the
       rejected capture to the end of the test, ``CNT_DIVERGE`` of paths 2
       and 5 and the rolled-back and identity-reload counts of
       ``CNT_EVENT`` must not grow at all. Only the first judgement after
       a rescale sees a set solved at the old gain, and it is never rolled
       back, so a divergence after the step points to a wrong rescale or
       judgement
     - Capture over a gain commit (checked), gain up and gain down in one
       commit (checked), rescale read back (checked), recovery (checked),
       first judgement after a rescale without a rollback (checked), no
       divergence, rollback or identity reload after a gain step (checked)
   * - ``adapt_tdd_commit``
     - Paths 3 and 6 adapt with branch 1 on ``u(n - 7)``, branch 2 on
       ``r(n - 9)`` and branch 3 on ``u(n - 15)`` and ``r(n - 15)``, orders
       2 each. The window covers the whole frame except a four-cycle gap, so
       the last samples before it are still inside the memory taps at the
       next on-edge. After each loop commit on path 3 the test measures how
       far the first new-bank input (four cycles before the commit is
       accepted) lies before the next on-edge, and moves ``CAP_TRIGGER`` so
       that the next commit lands two cycles before it (in the gap), then
       eight cycles before it (just before the gap). Around each on-edge
       reached this way, from 12 cycles before to 16 cycles after, every
       DAC sample from the new bank on is computed in the test from the
       committed set, the recorded actuator input, the window rule of the
       actuator section (a tap before the on-edge reads zero, a bin tap bin
       0), the gain and the ramp table, and compared with the DAC port. Gap
       samples must be zero. The test takes up to eight commits of path 3
     - Commit in the gap (checked), commit just before the gap (checked),
       signal in the taps at the on-edge (checked)
   * - ``adapt_floor_p8``
     - Paths 1 and 4 adapt. After three iterations per path the carriers of
       path 4 go silent for 60,000 cycles. Its captures must be rejected
       with ``DR_CAP_LOW_POWER`` (``ADAPT_LAST_REJECT`` on path 4,
       ``CNT_CAP_REJECT``, ``IRQ_STATUS`` bit 22), and path 4 must keep its
       commit count, active bank, ``PATH_NMSE``, ``PATH_REF_GAIN``,
       ``PATH_ADAPT_STATUS``, divergence and solve-failure counts, while path
       1 completes iterations. With the carriers back, one capture of path 4
       is made to straddle the start of a silence. The test computes the
       mean of the whole capture and of each quarter from the recorded
       actuator input, and goes on only when the whole mean and the first
       quarter are above ``CAP_POWER_FLOOR`` and the last quarter is below
       it. The floor is judged per quarter, so that capture must be rejected
       with ``DR_CAP_LOW_POWER`` on path 4
     - Empty symbol on one path of eight (checked), capture straddling the
       start of an empty symbol with its mean above the floor (checked)

Protection and loop events on eight paths
-----------------------------------------

These run on the eight-path build (``adapt_p8``) with eight coefficients
(branches 0 to 2 with orders 4, 2 and 2) and 1,024-sample captures,
8,192-cycle frames with one window from position 0 to 7,680,
``NMSE_MARGIN`` 8 and ``TRACK_INTERVAL`` 0. A visit then takes about
20,000 cycles, which keeps a run with eight paths in the model under 20
minutes. Every enabled path carries the four carriers of ``dv/py/cfr.py`` with
both CFR stages on and has its own amplifier model, and the scoreboard
compares every DAC sample of all eight paths with the model throughout.

We trip PA protection on purpose in two steps. While the path is silent
(its carrier sources play zeros) we commit ``PROTECT_THRESHOLD`` 1, and we
then restore the carriers at a chosen cycle. The first 16 samples that
reach the DAC trip the path 539 cycles later, so the trip can be
placed to within a few cycles. ``PATH_CMD`` clears it after a commit of
threshold 0.

Each test reads the visits off ``obs_select`` and checks the round robin
at the end. For every visit, each path passed over since the previous one
must have been unable to be visited (not adapting, protected or pending in
the model), and the visited path must have been able to. A pass-over
within 20,000 cycles of a change of the path's flags is not judged,
because the loop decides at its idle point, before the loads of the visit.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``adapt_protect_other``
     - All eight paths adapt. Path 1 trips 300 cycles into the capture of
       path 2, and path 3 trips early in the solve of path 4 (the trip cycle
       is checked against the capture cycles that the trigger rule gives
       and against the polled solve phase). Path 4 alone has 32
       coefficients (branches 0 to 5 with orders 8, 6, 6, 4, 4 and 4), so
       that its solve lasts about 14,000 cycles, because a solve of eight
       unknowns is over before a poll of ``ADAPT_STATUS`` can see it. Both tripped paths
       hold an update newer than their last good set. The iteration of
       the captured or solved path completes and commits. After that
       commit the tripped path commits its last good set, entry by entry
       the set committed before its update, while it is protected, and
       ``PATH_ADAPT_STATUS`` shows it no longer newer. The loop passes over
       both tripped paths, serves each again once it is cleared, and in the
       end ``CNT_DIVERGE`` reads 1 on the two tripped paths and 0 elsewhere,
       ``CNT_EVENT`` counts two divergences and two rollbacks, and
       ``CNT_PROTECT`` and ``IRQ_STATUS`` show the two trips
   * - ``adapt_protect_captured``
     - Path 2 trips 300 cycles into its own first capture. Its
       ``ADAPT_LAST_REJECT`` reads protection on path 2 and its
       ``CNT_CAP_REJECT`` reads 1 within 150 cycles of the trip, before the
       capture would have ended. The retry (``CAP_RETRIES`` 1) is rejected
       too, the retries run out and path 2 keeps the identity set. The loop
       passes over it until it is cleared, then its capture is accepted and
       it completes an iteration. Path 6 has its adaptation bit but is not
       enabled, path 7 transmits without the bit, and neither is ever
       visited or loaded. A software set committed for the strobe on path
       4 is held pending by skipping strobes until the loop has passed path
       4 over
   * - ``adapt_events``
     - Paths 0 and 1 adapt in turn through 17 visits in four kinds of
       stage: plain adaptation, an ``NMSE_CEILING`` below any NMSE (a newer
       set rolls back, then the identity set is reloaded), a
       ``SOLVE_FLOOR`` of 1,000 (the first pivot fails) and a
       ``CAP_POWER_FLOOR`` of all ones (every capture is rejected on low
       power). The testbench predicts the events of each visit from the
       judgement rules. When the next visit starts, each ``CNT_EVENT``,
       the four counters of both paths and the engine bits of
       ``IRQ_STATUS`` must match the prediction, and each set bit must
       drive ``irq`` when it alone is enabled and clear on a write of one.
       ``irq`` must stay low throughout while ``IRQ_ENABLE`` is zero. The
       converged event must come exactly when ``ADAPT_STATUS`` shows the
       path converged. Identity and rollback loads are compared entry by
       entry with the identity set and the last good set. The last visit
       is stopped during its alignment, so its update is dropped

``adapt_protect_captured`` and ``adapt_events`` each take 8 to 10 minutes
of CPU time (about 350,000 and 400,000 cycles), and
``adapt_protect_other`` about 12 minutes, more because path 4 has 32
coefficients. With the machine shared, their wall time reached 25 to 50
minutes, so ``adapt.mk`` gives them a limit of 3,600 seconds.

The cover points are the trip inside the capture and inside the solve
(checked), the rollback at backoff (checked), the pass-over of a protected
path (checked), of a pending path and of a path that is not adapting
(checked in ``adapt_protect_captured``), the reject with the protection
cause (checked), and every one of the eight engine events in at least one
visit (checked in ``adapt_events``). The capture-reject and
retries-exhausted events with an observation receiver that is off are
covered by ``regs_engine``.

Outcomes of one path on every path
----------------------------------

Most capture rejects and loop events depend on the state of the path that
the loop visits: its protection, its TX window, its bank state, its gain,
its reference power, and its sets and flags. ``adapt_path_rejects`` and
``adapt_path_reload`` reach them on every path of the eight-path build. The causes that all paths share (the
observation port and the solver) can be reached on every path as well,
because the switch connects the receiver to any path, so they are run on
every path too and not excluded from the crosses of ``cg_capture`` and
``cg_loop_event``.

They use eight coefficients (branches 0 to 2 with orders 4, 2 and 2),
1,024-sample captures, 4,096-cycle frames with one window from position 0 to
3,584 (moved across the strobe for one stage of ``adapt_path_rejects``), and
engine settings drawn from ``dr_rand_engine`` under inline
constraints. The phase of ``dr_loop`` comes from the probe bound into
``dr_adapt``, so a test can act in a given phase without polling, and every
trip is checked against the phase of its cycle. Protection is tripped as in
the tests above, or by a commit of ``PROTECT_THRESHOLD`` 1 while the path
transmits, which trips it in the first window after the strobe.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``adapt_path_rejects``
     - Seven stages of one visit per path, each visit ending on one reject:
       a trigger offset that runs the capture into the ramp-down
       (``DR_CAP_WINDOW_END``), a power floor above 2^31
       (``DR_CAP_LOW_POWER``), a receiver model with an overrange level of
       zero (``DR_CAP_OVERRANGE``), a receiver model that is off
       (``DR_CAP_OBS_INVALID``), a ``TX_GAIN`` commit at the strobe under
       the capture (``DR_CAP_GAIN_CHANGE``), immediate software swaps every
       150 cycles while the loop captures the path, between two banks that
       hold the identity set (``DR_CAP_BANK_CHANGE``), and a threshold
       commit in a settle step that spans a frame (``DR_CAP_PROTECT``, the
       trip in the path's own settle step). ``CAP_RETRIES`` is 0 except in
       the gain stage. After every visit ``ADAPT_LAST_REJECT`` names the
       path and cause. After every stage each path has counted exactly one
       more reject, ``CNT_EVENT`` shows one reject per path, one exhausted
       retry per path in every stage but the gain stage and no other event,
       and no path has committed after the settle step of a rejected visit
       other than the software swaps themselves. The identity load of the
       first visit and the reload of the active set after a software swap
       are compared entry by entry with the identity set. In the end every
       path shows its trip in ``PATH_STATUS``, ``CNT_PROTECT`` and
       ``IRQ_STATUS``.

       For the gain stage the window is moved to run from 800 cycles before
       the strobe to 1,500 after it, and ``CAP_TRIGGER`` (400 to 600) starts
       every capture 224 to 424 cycles before the strobe. Each path gets a
       ``PATH_REF_GAIN`` and a new ``TX_GAIN`` drawn from
       ``dr_rand_gain_step`` (0x2000 to 0x47CF, never the drive of
       0x4000). Once the loop has armed the capture of a path, the new gain
       is written and the commit armed for the strobe inside the window
       that the capture waits for. ``CAP_RETRIES`` is drawn from 1 to 3,
       so the single reject per path shows that a capture rejected under a
       pending rescale is not retried, and no ``retries_exhausted`` is
       counted. ``PATH_REF_GAIN`` of every path must then be its written
       value times old over new gain within a relative 1e-6, and
       ``PATH_NMSE`` and ``ITER_CYCLES`` must keep their values. The window
       is moved back before the bank stage
   * - ``adapt_path_reload``
     - A software set (``c(0,0)`` = 0.9375) applied on every path before
       the loop starts. Each first visit commits the identity set, the
       software set (``0x3C00`` in every bin of branch 0) and one update,
       and leaves the path newer. With the loop paused, one threshold
       commit trips all eight paths. Enabled again, the loop commits the
       software set back on every path while protected, counts one
       divergence per path and raises eight divergences and eight
       rollbacks. After a clear, with an ``NMSE_CEILING`` of 1e-12, the
       next capture of every path reloads the identity set (checked entry
       by entry) and raises ``identity_reload``, with ``PATH_NMSE`` above
       the ceiling and ``PATH_ADAPT_STATUS`` showing a valid last good set
       that is not newer. Because the identity set is never reloaded over
       itself, the capture after that is accepted, and a ``SOLVE_FLOOR`` of
       1,000 fails its solve on every path with no commit
   * - ``adapt_protect_phases``
     - Two paths with 2,048-sample captures and a settle step of 3,000 to
       3,500 cycles. Path 0 adapts and path 1 transmits without adapting.
       Path 1 trips in the settle step, the alignment and the middle of the
       update of path 0, each visit of which still completes one iteration.
       The update is placed from the spans of the first visit. Path 0 then
       trips in its own settle step after an update (the capture is rejected
       for protection and the set rolls back to the last good set, entry by
       entry), in its own alignment (the update is dropped and nothing is
       committed) and in the middle of its own update (the update commits
       after the trip, with no rollback). A last visit after the clear
       iterates again. ``CNT_PROTECT`` reads 3 on both paths, and
       ``CNT_EVENT`` shows six iterations, one divergence and one rollback

We ran the three tests once on the coverage build (``COVERAGE=1``, one
result target each) and read their bins from the coverage data. Together
they hit every bin of ``cg_capture.x_outcome_path`` and
``cg_loop_event.x_event_path`` on all eight paths, except ``converged``,
and all six bins of ``cg_protect_adapt.x_relation_phase``. The
``gain_change`` crosses come from the gain stage of ``adapt_path_rejects``.
We ran that test again alone on the coverage build with the stage in place,
and it hit ``gain_change`` exactly once on each of the eight paths. It hit
every other bin of ``cg_capture.x_outcome_path`` once per path as well,
except ``accepted``, because every capture in the test is rejected. The
crosses of ``converged`` are left to ``adapt_eight``. We have not run the
whole suite on the coverage build, so which of these bins other tests hit
was not measured here.

With ``SEED`` 1 the three tests took these CPU times in ``make
build/results/<name>.result``, as recorded by ``scripts/run_tests.sh``.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Test
     - CPU s
     - Simulated cycles
   * - ``adapt_path_rejects``
     - 176
     - about 334,000 on eight paths
   * - ``adapt_path_reload``
     - 512
     - about 550,000 on eight paths
   * - ``adapt_protect_phases``
     - 69
     - about 310,000 on two paths

``adapt_path_reload`` was timed while two builds shared its two cores, and
its first two rounds alone took 281 seconds on a quieter run, so the figure
is high. The gain stage of ``adapt_path_rejects`` adds about 53,000 cycles
to it. Run side by side on the same three cores, the test took 154 CPU
seconds without the stage (the binary started by hand as the result target
starts it) and 176 with it. The two eight-path tests take about 11
CPU-minutes together and run in ``make slow-tests`` and ``make coverage``,
and ``adapt_protect_phases`` runs in CI. Nearly all of the time is the
model of eight paths, which runs about 1,500 cycles per CPU second, against
about 5,000 on two paths. The captures are already at the 1,024-sample
minimum, and each visit mostly waits for its window and runs the alignment
and correlation, so shorter settings save little. Running the two
eight-path tests on two paths would cut them to about a third but leave
paths 2 to 7 of the crosses unreached.

Loop rules on two paths
-----------------------

These run on the two-path build with the settings of the eight-path
protection tests, both paths transmitting and adapting, ``CAP_RETRIES`` 1
and ``SWITCH_SETTLE`` 2,000. The visits alternate, so each one shows as a
change of ``obs_select``, and the counters read when a visit starts tell
what the previous one did.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``adapt_visit_order``
     - ``obs_select_valid`` stays low from reset until the first settle and
       rises with it. The first four visits go to paths 0, 1, 0 and 1, with
       ``obs_select_valid`` high throughout. The loop enable is then cleared
       in the alignment of path 0. ``obs_select_valid`` and ``obs_select``
       hold while ``ADAPT_STATUS`` reads busy, and ``obs_select_valid`` is
       low two cycles after the response of the first read that shows the
       loop idle. For 30,000 cycles no visit starts and path 0 commits
       nothing, since its solve ended after the clear. Set again, the loop
       goes on with path 1. Then every capture fails the power floor, and
       four visits that end on exhausted retries still alternate, each
       counting two rejects and one ``retries_exhausted``
   * - ``adapt_identity_rollback``
     - The stage machinery of ``adapt_events`` with an ``NMSE_CEILING``
       below any NMSE on every one of eight visits. The identity set is
       accepted and solved, its update is rolled back onto the identity set,
       and the next capture is accepted and solved again with no identity
       reload. Events, counters and interrupt bits are predicted per visit,
       and each rollback load is compared entry by entry with the identity
       set
   * - ``adapt_rescale_capture``
     - The window runs from 600 cycles before the frame strobe to 1,500
       after it and ``CAP_TRIGGER`` is 300, so every capture spans a strobe.
       A ``TX_GAIN`` cut of path 0 from 0x4000 to 0x2000 is committed while
       the loop waits for that capture. The visit ends on one
       ``DR_CAP_GAIN_CHANGE`` reject with no retry and no other event,
       ``PATH_NMSE``, ``ITER_CYCLES`` and the sets stay as they were,
       ``PATH_REF_GAIN`` doubles, and path 1 comes next. Then a raise back to
       0x4000 is committed during a settle step of 20,000 cycles. That visit
       never reaches the capture phase, raises no event, and ends no earlier
       than its settle time, and ``PATH_REF_GAIN`` halves. After each change
       the next visit of path 0 is judged with the new ``G_ref``. It makes
       one iteration with no divergence, rollback, reject or identity
       reload, and its ``PATH_NMSE`` stays below ``NMSE_CEILING``

Capture-buffer reads
--------------------

``adapt_capture_read`` runs on the two-path build with path 0 adapting,
eight coefficients, 1,024-sample captures, 4,096-cycle frames and a
``SWITCH_SETTLE`` of 400 cycles. A probe bound into ``dr_adapt`` logs the
phase that ``dr_loop`` drives, and the expected answer of each read comes
from that phase and the rules of the capture-buffer window.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``adapt_capture_read``
     - After one update, let through with the loop enable cleared, both
       buffers are read whole with the loop idle and found word for word in
       the testbench's record of the actuator input and of the observation
       port, with the observation ``CAP_LOOP_DELAY`` samples behind. Then
       each visit runs from the loop enable to its idle point under a
       stream of reads at random samples of both buffers, one at a time,
       and the buffers are read whole again after it. Every read must
       answer nine cycles after its AR handshake, ``SLVERR`` with zero data
       when the phase was 2, 3 or 4 two cycles after the handshake, and
       otherwise ``OKAY`` with the word of the capture before the visit or,
       after the release, of the capture that the visit used. From the
       second visit on, single reads are placed from the probe on the
       handshake cycles ``T - 3`` and ``T - 2`` of the take and ``R - 3``
       and ``R - 2`` of the release, predicted from the settle and the
       correlation start of the visit before. The test runs up to eight
       visits and fails if one of the four cycles was never reached

Software accesses under the loop's lock
---------------------------------------

``adapt_sw_lock`` runs on the two-path build with the settings of
``adapt_capture_read``. A second probe bound into ``dr_adapt`` logs
``dpd_lock`` of every path. Software sends single LUT writes, structure
writes and immediate or strobe commits to path 0, drawn with
``dr_rand_dpd_op`` of ``tx_dpd_random``, one at a time with the bus always
ready, while the loop adapts. Every entry of both banks is written before
the loop starts, because a drawn structure may enable any branch and
entries left unwritten since reset are undefined. With the AW and W
handshake in cycle ``H`` the arbiter takes the request at the end of
``H + 1`` and judges it in ``H + 2``, so the expected outcome comes from the
lock in ``H + 2`` alone.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``adapt_sw_lock``
     - Each round takes one load of the loop. One access is placed so that
       the lock rises in its judgement cycle or in the cycle after, one
       falls at random inside the lock, one is placed so that the lock falls
       in its judgement cycle or in the cycle after, and one to three fall
       at random while the loop captures and solves. The rise is predicted
       from the solve start and the fall from the rise, as measured in the
       round before. An access judged under the lock must answer
       ``SLVERR``, set its own ``DPD_REFUSED`` bit and never appear at the
       actuator port. Any other access must appear at the port in its
       judgement cycle with the fields software wrote, and answer ``OKAY``
       or ``SLVERR`` and set its bit as the actuator, scored by the model,
       answered it. Every access must have ``bvalid`` in ``H + 5``. The
       DAC is compared with the model throughout. The test runs at least
       six and up to ten rounds and fails if one of the four judgement
       cycles around the edges was never reached

Loads abandoned on a pending bank
---------------------------------

``adapt_lock_drain`` runs on the two-path build with both paths adapting,
1,024-sample captures, 8,192-cycle frames and a ``SWITCH_SETTLE`` of 200
cycles. It uses the lock probe and the phase probe of ``adapt_sw_lock``.
Each path gets its own basis from ``dr_rand_drain_basis``, with branch 0 at
zero delays and an order of at least 1, every order at most 7 and at most 20
coefficients. ``dr_rand_drain_refusal`` draws which path is refused first,
after how many updates of that path, where between the end of the solve and
the rise of the lock the refusing commit is judged, how many software
accesses meet the drain and whether the edge access falls just inside or
just outside it. The two paths, and the two refusals, are drawn on opposite
sides of every coverpoint boundary of ``cg_drain``, so one of the two bases
always has at least 13 powers, on which a drain off by one cycle per power
moves by 13 cycles or more. A basis of three branches or fewer has an order of
4 or more, and one of four branches or more has none, because three
branches at order 3 or less cannot reach 13 powers.

The load is refused through the actuator rule that a write to a pending
bank is refused. Software can make a bank pending only while the lock is
low, and the loop sees ``dpd_status`` before its first request, so at the
ports of ``dr_dfe`` the loop always abandons the load before that request
and the actuator never answers a loop request with a refusal. That case
stays with ``loop_unit``. The rise of the lock after a solve is measured on
an earlier update of the path. On the refusal visit, software commits the
idle bank with ``at_strobe`` set in the gap between the last solve beat and
that rise, with the frame strobes held back.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``adapt_lock_drain``
     - On each path in turn, the update after the pending commit raises
       ``dpd_lock``, sends no request and makes no commit, and the lock
       stays high for ``144 N + c`` cycles with ``c`` from 12 to 32
       (interface specification, adaptation engine, section "Loads"). One
       software access goes at once into the drain and up to two more at
       random inside it, and each must be refused by the lock without
       reaching the actuator. One more is judged either in the last cycle
       in which the lock must still be high or in the first cycle in which
       it must be low. Accesses after the drain must reach the actuator,
       which refuses them while the bank is pending. During the drain the
       other path takes a LUT write to its idle bank, its lock stays low
       and it sees no loop request. The next visit goes to the other path,
       which commits. After the strobe the software bank is active, a LUT
       write to the bank that the loop left is taken, and the loop's next
       commit on the refused path reloads its last set unchanged. Every
       software access is judged as in ``adapt_sw_lock``, and the DAC is
       compared with the model throughout. ``cg_drain`` samples the basis
       (enabled branches, powers, an enabled branch of order zero, the
       highest order), the path, the placement and the edge of every
       refusal

Engine clamps
-------------

``adapt_engine_clamp`` runs on the two-path build with path 0 adapting. Its
settings come from ``dr_rand_engine`` with the clamped constraint blocks
turned on, so the capture code and the orders change with the seed. A
probe bound into ``dr_solve`` logs the entry beats, the ``DR_SOLVE_RUN``
beat and the response beats of each solve.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``adapt_engine_clamp``
     - Two visits, each stopped after its capture so the buffers keep it.
       The first has a ``CAP_LENGTH`` code from 0 to 9 and a basis whose
       orders add up to more than 32, the second a code of 14 or 15 and a
       legal basis of up to four coefficients. Both registers read back as
       written. Every set that the loop commits before the capture must
       enable the branches of the basis, each with all 128 bins written,
       also a branch of order zero or one whose slots were all dropped. The
       first 1,024 or 8,192 samples of both buffers must be found in the
       records of the actuator input and the observation port, and after a
       1,024-sample capture the next 16 reference samples must not continue
       it. The loop must leave the capture phase within 64 cycles after the
       last sample. Each visit
       must run one solve of size 32 (or the legal count), with one matrix
       beat per lower-triangle entry, one vector beat per slot and, unless
       it failed, one response beat per slot

Enables in a load and muted paths
---------------------------------

Both tests run on the two-path build with 1,024-sample captures and
4,096-cycle frames, and read the visits from the phase probe of
``adapt_capture_read``. ``adapt_enable_load`` uses the lock probe of
``adapt_sw_lock`` as well.

In ``adapt_enable_load`` the path drawn by ``dr_rand_enable_clear`` adapts
with all eight branches at orders ``0x11111114``, ``SWITCH_SETTLE`` 300, so
that its identity load holds ``dpd_lock`` for thousands of cycles. The same
class draws, for each of five cases, which enable is cleared and the cycle
of the clear inside the load, in the first, second and third third of the
load in turn. The first case is the first visit after reset and clears the
loop enable. After it one full visit commits an update, and before each of
the four other cases ``ADAPT_CTRL`` is written to 1 (path bit clear) until
the loop is idle, then the path bit is set again, so each visit starts with
an identity load. At least one of these cases clears the loop enable and at
least one the path bit. ``cg_clear`` samples the enable and the third, and
is full on every seed.

``adapt_mute_ref_gain`` adapts the path drawn by ``dr_rand_mute`` with
branch 0 at order 3, two carriers and an observation of 0.6 times the
amplifier output plus 0.5 LSB rms of noise on I and Q. The other path
adapts with the same settings throughout. The cut is armed at a drawn delay
after the third update, and the return at a drawn delay after the muted
time. Expected values come from the interface specification, adaptation
engine, sections "Visiting the paths" and "Gain changes". The 10 % bound on
the returned ``G_ref`` holds because the converged predistorter makes the
amplifier nearly linear, so the least-squares gain of the next capture is
close to the one measured with the identity set.

On seeds 1 to 3 the simulations took 29 to 33 CPU seconds for
``adapt_enable_load`` and 39 to 53 for ``adapt_mute_ref_gain``, without the
build of ``adapt_p2``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``adapt_enable_load``
     - Before each clear ``ADAPT_STATUS`` reads phase 1 on the path, and the
       ``ADAPT_CTRL`` write must answer before the lock falls. The visit
       must then pass through phases 2, 3, 4, 6 and 5 at the ports of
       ``dr_loop`` and end idle, with at most one phase 6 after the solve,
       and the polled ``ADAPT_STATUS`` must show phases 1 to 5 in that
       order. The path takes exactly one load, the identity set on every
       enabled branch. ``CNT_ITER``, ``CNT_DIVERGE`` and ``CNT_SOLVE_FAIL``
       stay zero, ``CNT_CAP_REJECT`` is at most ``CAP_RETRIES``, every
       ``CNT_EVENT`` is zero but capture rejected, which equals the path's
       rejects, and the iteration-done interrupt stays clear.
       ``PATH_NMSE`` changes to a positive value, ``PATH_REF_GAIN`` is
       nonzero, and ``PATH_ADAPT_STATUS`` shows no newer set. Both buffers
       are read whole and found in the records of the actuator input and
       the observation port, from a capture that started after the write
       and later than the capture of the case before
   * - ``adapt_mute_ref_gain``
     - After three updates ``PATH_NMSE`` is below ``NMSE_TARGET`` and
       ``PATH_REF_GAIN`` nonzero. ``TX_GAIN`` is then committed to zero
       with the backoff unchanged for three of the path's visit periods.
       Once the visit under way at the cut has ended, ``PATH_REF_GAIN``
       reads zero and stays zero, no visit of the path starts, its
       ``CNT_ITER``, ``CNT_CAP_REJECT`` and ``CNT_DIVERGE`` do not move,
       it commits nothing and ``PATH_NMSE`` keeps its value. The other path
       makes at least two updates meanwhile. After
       ``0x4000`` is committed again, ``PATH_REF_GAIN`` after the first
       visit must lie within 10 % of the value before the mute,
       ``PATH_NMSE`` must be below -30 dB within three visits and after
       the fifth, the first visit must not roll back, and no identity
       reload may be counted. Divergences of the path in the later visits
       are reported and not judged, because with this memoryless basis on
       1,024-sample captures an update now and then measures more than
       ``NMSE_MARGIN`` worse on either path, muted or not (on seed 3 path 1
       rolled back once in its third visit after the return, and path 0
       once while path 1 was muted)

Measurements and model checks
=============================

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``tb_models``
     - The amplifier and receiver models against their NumPy
       recomputation, compression at full drive and overrange reached. Then
       ``tb_models_dual``: the dual-band amplifier against its NumPy twin
       (taps within ``1e-12``, outputs within ``1e-9``), band A compressed
       by band B and by its own drive, band A at least 80 dB down in
       receiver 1, and seven altered records that the twin check must reject
   * - ``dual_numpy``
     - NumPy only. The band filter's ripple and stopband, band isolation
       between the receivers, the NMSE and ACLR measurements on known
       signals, a four-iteration closed loop of both bands on the amplifier
       twin that must reach an ACLR improvement of 15 dB and NMSE below -35
       dB per band with own, partner and joint sources and miss them with
       own sources only, and the pair-capture lstsq check, which must pass
       on the loop's own record and reject two altered ones
   * - ``cfr_targets``, ``make cfr-metrics``
     - PAPR at 0.01% CCDF (7.5 dB or lower), per-carrier EVM (2.5% rms or
       less) and ACLR from CFR alone (55 dBc or better) on four OFDM
       carriers, over symbol seeds 1 to 6 of the 15 kHz and the 30 kHz
       numerologies, two draws per run on paths 0 and 1 with every DAC
       sample compared with the model, after the measurement's own check on
       NumPy composites. ``cfr_targets`` fails
       when any draw misses a target, and ``make cfr-metrics`` only prints
       the figures.

Dual-band tests
===============

Only ``tx_pair_swap`` and ``tx_pair_protect`` are in the suite, both on the
two-path transmit build without the loop. The others are planned, have not
been written or run, and ``make list-tests`` does not list them. The tests are
written from the
interface specification, sections "Dual-band pairs", "Pair captures" and
"Pair visits" and the pair subsections of the actuator and output-stage
sections, with expectations from the reference model in ``dv/model`` once it
covers pairs, and from NumPy for the solved coefficients.

The testbench amplifier of a pair places band A at ``-df`` and band B at
``+df`` on a composite at four times the sample rate, applies one
Wiener-Hammerstein model to the composite, and gives each observation
receiver a filter and decimator for its own band. The cross-band terms
therefore come from the amplifier and never from the actuator's structure.
For each band of a pair the targets are those of the specification: within
four pair iterations the ACLR improves by at least 15 dB over no
predistortion and the NMSE falls below -35 dB, the solved coefficients come
within 0.5 dB NMSE of ``numpy.linalg.lstsq`` on the same capture and basis,
and the pair iteration takes at most 600,000 cycles from the end of the
capture to the pair swap.

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - Test
     - What it checks
     - Status
   * - ``tx_pair_swap``
     - Pair 0 on from the first commit, with the identity set in bank 1 of
       both paths. Four rounds of software sets drawn by ``dr_rand_pair_set``
       (branch 0 by its own power, one branch by the partner's, one by the
       joint power, the other branches and their sources random, reserved
       code 3 included). Each round loads and commits the idle bank of one
       path, immediate or at the strobe, and ``PATH_STATUS`` must show it
       pending with the active bank unchanged, also across a strobe in two
       rounds. Then the other path commits, both read pending, and after the
       next strobe both read the new bank active and nothing pending. The
       window runs through every strobe, so every DAC value of both paths,
       around each swap included, is compared bit-exact with the model
     - In the suite
   * - ``tx_pair_protect``
     - Two DC bands drawn by ``dr_rand_pair_power`` within 12.5% of each
       other. The threshold is set from the model's window peaks to 0.62 to
       0.84 of their sum, so above each band alone. Unpaired, neither path
       trips. Paired, both trip. From the design's own DAC samples the test
       finds the first window whose pair sum exceeds the threshold and the
       first backed-off pair of each path, which must be the same cycle on
       both and at most 16 cycles after the window. A ``PATH_CMD`` clear on
       one path, drawn, clears both in the gap, and both trip again in the
       next window. Bit-exact output and ``CNT_PROTECT`` against the model
     - In the suite
   * - ``dual_closed_loop``
     - Pair 0 on the two-path build in closed loop with own, partner and
       joint branches. Both bands' ACLR, NMSE and ``lstsq`` targets, the
       common swap cycle at both DACs on every pair swap, bit-exact output
       against the model, and ``ITER_CYCLES`` of every pair iteration over
       five seeds against 600,000 (R24)
     - Planned, not yet in the suite
   * - ``dual_eight``
     - Eight-path build with pairs 0 and 3 beside four single-band paths,
       all adapting. Every path meets its targets, the round robin visits
       each pair once in the slot of its even path, and a single-band
       path's sets never change at a pair swap. Runs in ``make slow-tests``
     - Planned, not yet in the suite
   * - ``dual_r20_pair_swap``
     - Software sets committed on path 1 and then on path 0 of a converged
       pair while the loop runs, both immediate and at the strobe. Path 1
       stays pending alone and the pair is skipped, both swap at the
       strobe in one cycle, the first new pairs reach both DACs in the same
       cycle, and output is bit-exact. Enabling DPD on one path of the
       pair loads identity into both with one pair swap (R20)
     - Planned, not yet in the suite
   * - ``dual_r21_pair_protect``
     - Each band at 0.6 of the even path's threshold, so the pair sum
       trips. Protection latches on both paths and both reach backoff
       within 32 samples of the sample that completed the window. One band
       alone at 0.7 does not trip. On a four-path build the loop skips the
       pair while path 2 adapts (R21)
     - Planned, not yet in the suite
   * - ``dual_r22_skip``
     - A partner source in ``ADAPT_SOURCE`` of an unpaired path with the
       loop on. The path is never visited, ``PATH_ADAPT_STATUS`` bit 4 is
       set, other paths keep adapting, and the bit clears once the source
       is removed or the pair is formed (R22)
     - Planned, not yet in the suite
   * - ``dual_r23_held_band``
     - Band B's carriers switched off for several pair visits and on again.
       Band B is held, its LUTs are rewritten unchanged, ``CNT_HOLD`` and
       bit 3 count and show it, and band A keeps converging. Both bands off
       rejects with ``DR_CAP_LOW_POWER`` (R23)
     - Planned, not yet in the suite
   * - ``dual_overpower``
     - Overpower on one band of pair 0 while path 2 of a four-path build
       adapts, including a trip in the cycle of a pair swap. The swap goes ahead
       on both paths, both back off, the pair rolls back at the next idle
       point, and the other path's iterations are unaffected
     - Planned, not yet in the suite
   * - ``dual_obs1_saturation``
     - Receiver 1 saturates, by ``obs1_overrange`` and by a full-scale
       sample, in the middle of a pair capture, and ``obs1_valid`` drops in
       another. Each is rejected with the right code, path 1 in
       ``ADAPT_LAST_REJECT`` and bit 8 set, and retried
     - Planned, not yet in the suite
   * - ``dual_mode_change_armed``
     - Pair mode switched on, and in another run off, by a commit that
       applies while a capture of the pair is armed. The capture is
       rejected with ``DR_CAP_PAIR_CHANGE``, is not retried, and the next
       visit loads identity into both paths
     - Planned, not yet in the suite
   * - ``dual_soft_commit_held``
     - Software commits on one path of a pair in every phase of a pair
       visit. Refused with ``SLVERR`` while ``dpd_lock`` is high, held
       pending otherwise, and the pair load that finds the pending bank is
       abandoned with no request on either path
     - Planned, not yet in the suite
   * - ``dual_reset``
     - Reset in mid-traffic with a pair adapting, at random points of a
       pair visit, twice. A register write and read in the first cycle
       after each reset, both actuators in bypass, ``PAIR_CTRL`` and the
       pair state zero, and the next pair visit from the identity load
     - Planned, not yet in the suite
   * - Proof ``dual_pair_swap``
     - Two small actuators of one pair in SymbiYosys: every output sample
       of both paths comes from banks made active by one swap. Written as
       a one-expression assertion for sby and as concurrent SVA in both
       actuators, run in every simulation
     - Planned, not yet in the suite

Unit tests
==========

Only the hardest units and the shared blocks have a testbench of their own.
Each compares its unit with a model written from the specification, or with
NumPy, in every cycle. The DUC, CFR and register-timer benches step the
classes of the transaction-level model in ``dv/model`` (``dr_duc_model``,
``dr_cfr_model`` with the stage and clipper classes of the path model, and
``dr_tdd_model``), so the unit and the top level are checked against one
model.

A unit keeps its bench when the top level cannot reach its cases in a
reasonable run time:

* The DUC and CFR benches set every rate mix, retune, stage count and
  pulse build directly and see ``dropped``, ``pulse_valid`` and
  ``build_busy`` in every cycle, which the top level sees only as counters
  and status bits.
* The engine benches (solver, correlator, alignment, loop) check numerics
  and cycle budgets on thousands of cases, each of which costs a capture
  at the top level.
* The shared blocks hit corner cases (every seed-table boundary of
  ``dr_rsqrt``, a full and an empty FIFO, a read and a write of one RAM
  address in one cycle) that a path reaches only by chance.
* The register-timer bench sees every sideband field of ``dr_tdd`` and
  the ``commit_take`` and ``commit`` pulses in every cycle. At the top level
  the sideband shows only through the gated and ramped DAC samples.
* The engine register block and the actuator arbiter are discussed below.
* The capture bench places every reject cause in the first and last cycle
  of its range and one cycle outside it, and reads back every sample of
  both buffers after each capture. At the top level a capture is seen only
  through its status register and a few buffer reads.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Tests
     - What they check
   * - ``common_rsqrt``, ``common_cmul3``, ``common_fifo``, ``common_ram``,
       ``common_delay``
     - The shared blocks. ``common_rsqrt`` compares about 20,000 inputs,
       every power of four and every seed-table boundary with an exact
       integer search
   * - ``duc_rates``, ``duc_control``, ``duc_underflow``, ``duc_spectrum``
     - ``dr_duc`` bit-exact at all rate mixes, enable, disable, retune,
       NCO sync, underflow with the debt and restart rules, and image and
       spur levels in NumPy
   * - ``cfr_random``, ``cfr_burst``, ``cfr_windows``, ``cfr_edges``,
       ``cfr_stages``, ``cfr_restart``, ``cfr_quick_restarts``,
       ``cfr_reset``
     - ``dr_cfr`` bit-exact, generator exhaustion, window edges, stage
       counts, pulse rebuilds, restarts while the reciprocal still owes
       answers to earlier builds, and reset (see CFR bench checks)
   * - ``regs_tdd``
     - ``dr_regs`` and ``dr_tdd`` together against ``dr_tdd_model`` and
       ``dr_regs_model`` (see TDD bench checks)
   * - ``regs_outputs``
     - A Yosys query on the flattened ``dr_regs``: the input cone of every
       output port, cut at the flops, must hold no input port. The same
       query fails on the earlier ``dr_regs``, whose write readies followed
       ``wvalid``, ``awvalid`` and ``bready``
   * - ``solve_numpy``, ``solve_fp``
     - ``dr_solve`` against ``numpy.linalg.solve`` and ``lstsq``,
       near-singular and failing cases, the top of the exponent range, and
       the floating-point MAC bit-exact
   * - ``align_numpy``
     - ``dr_align`` bit-exact against NumPy (response and every pair of
       every pass), the delay within 1/64 sample of the truth, the gain
       against a float computation, both cycle budgets, backpressure, a
       silent observation, a reset in the middle of the lag passes, and
       the delay spread over twelve 1,024-sample captures of one amplified
       signal (standard deviation at most 1/64 sample, span at most 3/64)
   * - ``corr_numpy``, ``corr_solve_lstsq``
     - ``dr_corr`` bit-exact against NumPy, and the coefficients of
       ``dr_corr`` and ``dr_solve`` together within 0.5 dB NMSE of
       ``lstsq``
   * - ``loop_unit``
     - ``dr_loop`` against models of the other engine units and the
       actuator banks: identity load, updates, rollback, a restored last
       good set that measures worse than its record, convergence, a newer
       set worse than the margin but below the target,
       solve failure, gain change, capture retries, software set, identity
       reload and a structure change with remap, loads abandoned after a
       refused LUT write and when a bank is pending at the first request,
       a software set whose LUT codes saturate, the LUTs of the active bank
       within one LSB of a real-arithmetic model, and the 30,000-cycle
       update budget
   * - ``adapt_regs``, ``adapt_regs_p2``, ``dpd_arb``
     - ``dr_adapt_regs`` on eight and two paths against the register table,
       with stand-ins for ``dr_loop`` and ``dr_cap`` (settings and their
       place in ``dr_adapt_cfg_t``, random status, 300 random events,
       commands under a stalling ``cmd_ready``, buffer reads, holes), and
       ``dr_dpd_arb`` with a streaming loop, a toggling lock, a stalling
       actuator and software that waits for each answer or streams, against
       the holding-register rule cycle by cycle
   * - ``cap_trigger``, ``cap_rejects``, ``cap_power``, ``cap_reads``,
       ``cap_reset``, ``cap_reset_write``, ``cap_timeout``, ``cap_random``
     - ``dr_cap`` against ``dr_cap_model`` in every cycle (see Capture
       bench checks)

Capture bench checks
--------------------

The capture bench drives ``dr_cap`` of a three-path build at its own ports
and steps ``dr_cap_model`` of ``dv/model`` in every cycle. The model is
written from the capture section of the interface specification. In every
cycle the bench compares ``req_ready``, ``busy``, ``rsp_valid``,
``sw_ready`` and ``sw_rsp_valid`` with the model, and ``rsp``,
``sw_rsp_error``, ``sw_rsp_data`` and ``rd_rsp`` wherever they are
defined. A read answer is compared whenever the model knows the sample, so
every capture is checked sample by sample once it is read back. Each
scenario first runs one full 8,192-sample capture and reads it back, so that
every address holds a known sample and a write that should not have
happened shows up as a changed sample. Every test also checks that the
model's outcome is the one the scenario aims at, which catches a scenario
that no longer reaches its case.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Cases
   * - ``cap_trigger``
     - The earliest on-edge ``h + 2`` at every length, a window opening in
       ``h + 1`` (not used) and a held window toggled in ``h + 1`` (not
       used) and ``h + 2`` (used), every ramp length from 0 to 256 samples
       with offsets 0, 1 and 37, the window closing in the ramp-up and in
       the offset, a ramp-down or close in ``S + N/2 - 1`` (rejected) and in
       ``S + N/2`` (accepted), a new window without a gap, and loop delays
       of 513, 1,022 and 1,023
   * - ``cap_rejects``
     - For loop delays 0, 1, 6 and 33, overrange, invalid observation,
       full scale on each lane, protection, gain change and bank change in
       the first cycle of their range, one cycle before it, in ``C`` and
       one cycle after it, full scale on the lanes that an odd delay leaves
       out, overrange without ``obs_valid``, and five sets of causes in one
       cycle
   * - ``cap_power``
     - The example of the specification (200 and 25 empty samples), a
       quarter mean at the floor and one code above it at every length, an
       empty last quarter, each quarter one sample short, and the largest
       mean of ``2^31`` against floors of ``2^31`` and ``2^32 - 1``
   * - ``cap_reads``
     - Software reads at both ends and the middle of both buffers in
       consecutive cycles, free and refused, reads with ``hold`` toggling
       in every cycle, reads refused during six captures and taken from the
       cycle the response rises, alignment reads at random addresses with
       gaps, and responses held for up to 120 cycles
   * - ``cap_reset``
     - Resets while idle, waiting for the on-edge, in the ramp and offset,
       at the start of the run and in it, draining and responding, each
       followed by a request in the first cycle after reset (taken one
       cycle later), the buffers read back after a reset in mid-capture,
       software reads in flight dropped, and alignment reads in flight
   * - ``cap_reset_write``
     - Six resets at random cycles in the writes of 8,192-sample captures,
       each followed by a read-back of both buffers in full
   * - ``cap_timeout``
     - A window held open across the request rejects the capture in
       ``h + 2^22 + 1``, and an on-edge in ``h + 2^22 + 1`` is still taken
   * - ``cap_random``
     - 150 captures with drawn path, length, offset, loop delay, power
       floor, window shape, response delay and disturbance, protection,
       gain changes and bank swaps on the other paths in most cycles, and a
       request waiting at the port while the previous response is held

A write reaches its RAM one cycle after it is issued, so a reset asserted
in cycle ``r`` can stop the writes of the pairs of ``r - 2`` and ``r - 1``
(interface specification, ``dr_cap``, "Reset"). The model leaves those two
pairs unchecked and checks every other sample of both buffers.

CFR bench checks
----------------

The CFR bench used to replay its record through a model of its own. It now
steps ``dr_cfr_model`` of ``dv/model`` in every cycle, with the same seven
scenarios and the same stimulus. Every check it made is kept, and four are
wider.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Check
     - Own model
     - ``dv/model``
   * - ``out`` bit-exact, including the zero output after reset
     - Every cycle except the last 250 pairs of the record
     - Every cycle
   * - ``dropped[k]`` in the cycle of each dropped peak, and never
       otherwise
     - Every cycle except the last 250 pairs
     - Every cycle
   * - ``pulse_valid[k]`` against the bank flags
     - Every cycle
     - Every cycle
   * - ``build_busy``
     - High in the cycle after ``build_start``, falling in the cycle after
       the last tap
     - Every cycle except ``build_start`` cycles, which the bench samples
       before it drives them
   * - Build hold behind a swap still travelling to stage 1, and the
       drain after a swap
     - Through ``build_busy`` and ``pulse_valid``
     - Through ``build_busy`` and ``pulse_valid``, and the wait is printed
   * - No output outside the clip circle, zero outside a window, no
       unknown bits
     - Every cycle
     - Every cycle
   * - All twelve generators exhausted (``cfr_burst``), at least 1,000
       cycles compared
     - Once per run
     - Once per run
   * - Reset in mid-traffic (``cfr_reset``)
     - Checked from the new reset on
     - Checked before the reset and from the new reset on

TDD bench checks
----------------

The register-timer bench used to run its record through a model of its own
at the end of the run. It now steps ``dr_tdd_model`` of ``dv/model`` in
every cycle, which the top-level model also uses for the commit decision,
the events and the sideband. ``dr_regs_model`` predicts the identity, decode
and shadow read-back. The table writes, arms and strobes are unchanged up to
the mismatched strobe. From there the strobes keep the new phase, so the
timer stays locked for two added arms at the deferral edge (the old run
mismatched again in every later frame). A few status reads are added, and
every check is kept.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Check
     - Own model
     - ``dv/model``
   * - Every sideband field of both paths, ``epoch`` included
     - Every cycle except the last 300
     - Every cycle
   * - ``commit`` out of ``dr_regs`` one cycle before the apply cycle
     - High in each apply cycle
     - High in each apply cycle and low in every other
   * - ``commit_take`` in the decision cycle
     - Each model take needed a design take in the same cycle
     - Every cycle, both ways
   * - ``EVENT_STATUS`` after the late arm, the deferral and the strobe
       faults
     - Against fixed values, with the model's event counts checked at the
       end
     - Against the model's event bits, which must also be the ones the
       stimulus aims at, and the model's event counts at the end
   * - ``STATUS``
     - Once, after the first commit
     - After the first commit, while a commit is taken and waiting, and
       during a long build (``BUILD_BUSY``)
   * - Deferral edge, with the stand-in build busy in the decision cycle
       and with it ending in the cycle before
     - Not run
     - Deferred and taken to the cycle
   * - An arm, and a carrier write while armed, taking effect one to eight
       cycles before a decision, with build lengths drawn from 0 to 60 by a
       constrained class. The stand-in builder has the registers of
       ``dr_path``
     - Not run
     - Every decision against the model, and a deferral required up to
       four cycles before the decision whatever the build length, 150,000
       cycles in all
   * - ``CTRL.COMMIT_ARM``
     - Not read
     - After the first arm and after its commit
   * - Identity, decode and shadow read-back
     - Fixed values
     - ``dr_regs_model``, whole word

Actuator writes and refusals, counters, interrupts, protection clears and
back-to-back transfers are checked against fixed values from the register
section, as before, because ``dr_regs_model`` leaves them to the tests.

Engine register and arbiter benches
-----------------------------------

``adapt_regs``, ``adapt_regs_p2`` and ``dpd_arb`` keep their benches. At
the top level the status that ``dr_adapt_regs`` forwards and the events it
counts come from a running loop, so random status values, every event kind
on every path and a loop that stalls its command port would each need long
closed-loop runs. ``dr_dpd_arb`` sees software and loop requests in one
cycle only in its bench, because the loop requests only while its lock is
high, and only the bench stalls and refuses actuator requests at random.
``regs_engine`` covers the register table, the holes and one event path at
the top level, and ``adapt_sw_lock`` the arbiter's register and its
judgement against the lock of a running loop.

Actuator and output-stage cases
-------------------------------

The actuator and the output stage are tested at the top level only. Each
case of their former unit benches is run by the test below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Test
   * - Bypass out of reset with both banks invalid
     - ``tx_dpd_first_load``
   * - Refusals with nothing loaded
     - ``tx_dpd_first_load``
   * - Identity set into bank 1, immediate commit
     - ``tx_dpd_first_load``
   * - Bypass changes while a bank is valid
     - ``tx_dpd_first_load``, ``tx_dpd_random``
   * - Set committed at a strobe, with refused writes and commits while it
       is pending
     - ``tx_lut``
   * - Swap at a strobe, wholly from one bank and on time
     - ``tx_dpd_strobe_commit``
   * - Immediate swap, wholly from one bank and on time
     - ``tx_dpd_immediate_swap`` inside windows, ``tx_lut`` and
       ``tx_dpd_random`` in window gaps
   * - Saturation from large entries and full-scale input
     - ``tx_dpd_saturation``
   * - Structure changes through the idle bank, short gaps
     - ``tx_branch``, ``tx_dpd_random``
   * - Memory taps at an on-edge after a one-cycle gap
     - ``tx_dpd_edges``
   * - Commit in the cycle of a strobe
     - ``tx_dpd_strobe_commit``
   * - Random requests of every kind, with strobes
     - ``tx_dpd_random``
   * - Reset with a commit pending, then a reload
     - ``tx_dpd_reset``
   * - Inputs on magnitude-bin edges and one code below
     - ``tx_bin_edges``
   * - Ramps of every length, short windows and gaps
     - ``tx_ramps``
   * - Gain above unity saturating the output
     - ``tx_ramps``
   * - Ramp length above 8
     - ``tx_ramps``
   * - Threshold exactly at the mean power and one code below
     - ``tx_protect_edge``
   * - Backoff within 16 cycles of the completing sample
     - ``tx_protect_edge``, ``tx_protect``, bit-exact against the model
   * - Random protection trips and clears
     - ``tx_meters``, ``tx_protect``
   * - Every meter window, peak clears
     - ``tx_meters``
   * - Reset in mid-traffic
     - ``tx_reset``, ``tx_dpd_reset``

Two cases of the former benches cannot be made at the ports of ``dr_dfe``.
A request with an operation other than LUT write, structure write or
commit is never issued, because the registers produce only those three.
Ramp fields outside the table's range other than a ramp length above 8 are
never produced by the TDD timer.

Cover points in the coverage build
==================================

The cover points below are SVA cover properties in
``dv/coverage/dr_cover_points.sv``, bound into the units of every top-level
binary that ``make coverage`` builds. Each stands for a case of the tables
above that a test must reach, and ``make coverage`` fails when one is never
reached in the whole run. Points that are counted in every instance of a unit
are reached when any instance reaches them.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Cover point
     - Case
     - Test expected to reach it
   * - ``axil_write_back_to_back``, ``axil_read_back_to_back``
     - Two transfers accepted in consecutive cycles on a channel
     - ``regs_back_to_back``
   * - ``axil_write_slverr``, ``axil_read_slverr``
     - ``SLVERR`` on a write and on a read
     - ``regs_access``
   * - ``axil_read_stalled``
     - Read data held by ``rready`` low
     - ``regs_back_to_back``
   * - ``irq_raised``
     - ``irq`` asserted
     - ``regs_irq``
   * - ``reset_during_write``, ``reset_during_read``
     - Reset asserted with a write or read address offered
     - ``regs_reset``
   * - ``commit_applied``, ``commit_deferred_seen``, ``table_late_seen``
     - A commit applied, one deferred by a running pulse build, and a table
       armed too late
     - ``regs_commit``, ``tx_late_arm``
   * - ``strobe_mismatch_seen``, ``strobe_missing_seen``
     - A strobe away from its prediction, and a predicted strobe that does
       not come
     - ``tx_strobe_move``, ``regs_irq``
   * - ``continuous_live_across_resync``
     - A path whose receive window stays 1 in the cycle of a
       resynchronization and the six after it, which only a path held open
       for continuous reception can do, because a TDD path closes three
       cycles after it
     - ``rx_strobe_resync``, ``rx_tdd_timing``
   * - ``carrier_underflow``
     - A pull from an empty carrier FIFO
     - ``tx_underflow``
   * - ``cfr_generators_exhausted``, ``cfr_peak_dropped``
     - All six generators of a stage busy, and a peak dropped
     - ``tx_peak_burst``
   * - ``dpd_write_refused``, ``dpd_saturation``
     - An actuator request refused, and output saturation
     - ``tx_lut``, ``tx_dpd_saturation``
   * - ``protect_trip``, ``protect_cleared``
     - PA protection trips, and a clear while it is latched
     - ``tx_protect``, ``regs_protect``
   * - ``capture_accepted``, ``capture_overrange``, ``capture_obs_invalid``
     - A capture accepted, rejected on overrange and rejected on a dropped
       ``obs_valid``
     - ``adapt_closed_loop``, ``adapt_overrange``, ``regs_engine``,
       ``adapt_path_rejects``
   * - ``capture_protect``, ``capture_low_power``, ``capture_gain_change``
     - A capture rejected on protection, on the power floor and on a gain
       commit
     - ``adapt_protect_captured``, ``adapt_path_rejects``, ``adapt_floor_p8``,
       ``adapt_gain_step``
   * - ``solve_failed_seen``
     - A solve that fails on the pivot floor
     - ``adapt_low_drive``, ``adapt_path_reload``
   * - ``event_diverged``, ``event_identity_reload``, ``event_solve_failed``,
       ``event_retries_exhausted``, ``event_converged``, ``event_iter_done``,
       ``event_cap_rejected``, ``event_rolled_back``
     - The eight engine events
     - ``adapt_events``, and ``adapt_path_reload`` for the identity reload
