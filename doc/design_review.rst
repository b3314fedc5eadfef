=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and saw only the requirements and the plan. They worked concrete cases
through it and reported only faults they could show. A second reading of the
plan and the requirements added the cases ``S1`` to ``S9``. Each row gives
the failing case, its severity, the fix, and the test or run that covers it.
Test names are the ``make test`` names in the test plan. Where a test covers
less than the row asks, the row says what is left. The eight-path engine
tests ``adapt_eight``, ``adapt_protect_other``, ``adapt_gain_step``,
``adapt_tdd_commit``, ``adapt_floor_p8``, ``adapt_path_rejects`` and
``adapt_path_reload`` run in ``make slow-tests`` and ``make coverage``, not
in CI.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Four 30.72 MS/s carriers need 28 half-band operations per 12-cycle
       schedule. An engine that issues one per cycle has 12 slots and cannot
       keep up with 737.28 MS/s.
     - high
     - The half-band engine issues three operations per cycle (36 slots) and
       every carrier index owns fixed slots.
     - ``duc_rates`` (unit), ``tx_fast_carriers`` and ``tx_slow_carriers``
       (top level, four carriers at one rate for three frames, every DAC
       sample checked against the model)
   * - R2
     - After reset the first CFR pulse is unwritten RAM, and after a retune
       the old pulse is used for about 1,300 cycles, so cancellation noise
       lands in the empty band.
     - high
     - Valid flag per pulse bank, the build runs from the shadow settings once
       the commit is armed, each stage swaps banks when the first pair of the
       new epoch reaches its detector, and an unfinished build defers the
       whole commit with a status bit.
     - ``cfr_restart`` and ``cfr_stages`` (unit), ``tx_cfr_first``,
       ``tx_cfr_retune``, ``tx_late_arm`` and ``tx_build_restart`` (top
       level)
   * - R3
     - In frame-commit mode the loop cannot see a pending swap, judges the
       old set as the new one and rewrites the pending bank, which can go
       active half-written. A frame-strobe commit also breaks the adaptation
       cycle budget.
     - high
     - Loop commits swap at the next cycle boundary, frame-strobe swaps are
       for software loads only, a pending flag per bank, and the write port
       refuses the active and the pending bank.
     - ``adapt_pending`` (top level) holds a software set pending over 16
       skipped strobes while the loop runs, and checks the refused write,
       that every loop request is refused and no loop commit is made
       meanwhile, the swap at the strobe at the DAC, and the loop's own set
       restored after it. ``tx_lut`` and ``tx_dpd_strobe_commit`` check the
       refusals and strobe swaps without the loop. ``loop_unit`` keeps a
       path with a pending bank out of the round robin, and abandons a load
       when a write is refused or a bank goes pending as the load starts.
       ``formal/loop/dr_loop.sby`` proves on ``dr_loop_regen``, the LUT
       writer of the loop, that it never names the active bank (bounded,
       depth 24).
   * - R4
     - Branch enables and delays take effect while a new branch's LUT was
       never written, so unwritten entries reach the DAC.
     - high
     - The branch structure is stored per bank and swaps with the LUTs.
     - ``adapt_structure`` (top level) enables a branch and moves a bin
       delay while the loop runs, checks the structure of every later
       commit and scores every DAC sample. It also fits the new basis to
       the capture of the first update after the change with
       ``numpy.linalg.lstsq``. The residual NMSE that the hardware's update
       (the LUT difference over the step) leaves on that capture must be
       within 0.5 dB of the fit's.
       ``tx_branch`` and ``tx_dpd_random`` change the structure through
       software loads. ``loop_unit`` changes the structure from 6 to 32
       terms and checks the remapped set in the new LUTs.
   * - R5
     - A drifting PA makes the last good set measure worse than its record,
       so the loop rolls back to it at every visit and never updates.
     - high
     - Roll back only a set newer than the last good one, once. A judged last
       good set refreshes its record and the update goes ahead.
     - ``loop_unit`` rolls back once, then judges the restored set worse
       than its record and checks that it is refreshed and updated with no
       second rollback. ``adapt_drift`` (top level) drifts the amplifier
       after four iterations. It follows every judgement through
       ``PATH_NMSE`` and the event counters and requires one after the
       drift in which the last good set itself measured worse than its
       recorded NMSE by more than the margin. That judgement must be
       accepted and followed by an update, with at most one rollback after
       the drift, no identity reload, and an NMSE below -35 dB at the end.
   * - R6
     - A gain re-estimated at every capture lets the predistorter gain creep
       up by about mu times NMSE per iteration.
     - high
     - The update error uses a per-path reference gain magnitude fixed at
       adaptation start. Only the phase is tracked.
     - ``align_numpy`` checks ``g_hat = G_ref * g / |g|`` in the pairs.
       ``loop_unit`` checks that ``G_ref`` is fixed once from ``|g|`` and
       sent with later alignments. ``adapt_long`` runs 20 iterations after
       convergence and checks that the gain from actuator input to
       amplifier output stays within 0.1 dB, with no divergence. It runs
       with eight coefficients and 1,024-sample captures, not the full
       size.
   * - R7
     - Window flags for the first samples of a frame are made a fixed latency
       before the strobe, so a window-table commit at the strobe is too late.
     - medium
     - The TDD timer runs ahead of DAC time, predicts the strobe and switches
       tables at its look-ahead boundary. A late arm applies a frame later
       with a status bit.
     - ``regs_tdd`` (unit), ``tx_window_change`` and ``tx_late_arm`` (top
       level)
   * - R8
     - A pulse near the end of a window keeps playing after it, and stale
       samples sit in the actuator memory at the next on-edge.
     - medium
     - A window sequence bit travels with the samples, generators add only to
       their own window, and the actuator memory taps read zero for samples
       before the first sample of the current window.
     - ``cfr_windows`` (unit), ``tx_close_windows`` and ``tx_dpd_edges``
       (top level)
   * - R9
     - An underflow inserts a zero and the late sample plays at the next pull,
       shifting the carrier by one sample for good.
     - medium
     - A debt counter per carrier discards one arriving sample per missed
       pull.
     - ``duc_underflow`` (unit), ``tx_underflow`` (top level)
   * - R10
     - A 16-bit AXI4-Lite address cannot hold the registers and two 32 KiB
       capture buffers.
     - medium
     - 18-bit byte address, buffers mapped above the registers.
     - ``regs_access`` and ``regs_engine`` check the map. ``adapt_lstsq``
       and ``adapt_capture_read`` read both buffers back with the loop idle
       and find them word for word in the testbench's records.

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A carrier enabled with an empty FIFO and fed at exactly its rate
       underflows at every pull and discards every arrival, so it sends
       zeros forever. The same happens after the source loses samples and
       resumes at its normal rate.
     - high
     - A carrier starts with an empty FIFO and no debt, and prefills before
       its first pull. A debt still above zero at a frame strobe restarts the
       carrier the same way.
     - ``duc_underflow`` (unit), ``tx_late_enable`` and ``tx_underflow`` (top
       level)
   * - S2
     - A capture taken during an empty symbol judges a good set by receiver
       noise, loads the identity set and may fix the reference gain near
       zero.
     - high
     - A capture whose reference power is below a programmed floor is
       rejected before it can judge a set, fix the reference gain or start a
       solve.
     - ``loop_unit`` checks that a ``DR_CAP_LOW_POWER`` capture starts no
       solve and judges nothing. The top-level case is
       ``adapt_empty_symbol``.
   * - S3
     - A commanded cut of the path gain lowers the observation, and the loop
       raises the predistorter gain until the old power returns, or reloads
       identity at every visit.
     - high
     - At a committed gain change the path's reference gain magnitude is
       scaled by old over new gain, and a capture that spans the change is
       rejected.
     - ``loop_unit`` halves the gain and checks that ``G_ref`` doubles.
       ``dr_align`` applies the ``G_ref`` it is given (``align_numpy``).
       ``adapt_rescale_capture`` (top level) puts a gain commit under a
       capture and checks the ``DR_CAP_GAIN_CHANGE`` reject and the
       rescale by 2 and by 0.5. ``adapt_gain_step`` checks the rescale of
       two paths in one commit against old over new gain within a relative
       1e-6, and that the amplifier output moves by the commanded step
       within 0.31 dB once the loop has run four more iterations.
   * - S4
     - A diverged set that trips PA protection is never judged, because the
       loop skips protected paths, so the bad set stays active.
     - high
     - Protection that trips while the active set is newer than the last
       good one counts a divergence and commits the last good set.
     - ``loop_unit`` trips protection on a converged path with a newer set
       and checks the events, the rolled-back LUTs and that the path is not
       captured while protected. ``adapt_protect_other`` (top level) trips
       two paths whose update is newer than their last good set and checks
       the rollback commits and the divergence events.
   * - S5
     - A commit deferred by an unfinished pulse build still applied its
       window table at the look-ahead boundary, a frame early.
     - medium
     - The commit is decided once, at the look-ahead boundary, all or
       nothing, and the shadows are held until it is applied.
     - ``regs_commit`` and ``regs_tdd``, ``tx_late_arm``
   * - S6
     - A path enabled later than the others transmits a carrier at an
       arbitrary phase to its neighbours, which only a reset of all paths
       can correct.
     - medium
     - A carrier enabled with NCO sync loads its accumulator from the same
       carrier of a chosen running path.
     - ``duc_control`` (unit), ``tx_nco_sync`` (top level)
   * - S7
     - Near the noise floor the NMSE of one set varies between captures by
       more than any useful margin. A set judged against a record from a
       lucky capture is rolled back although it meets the target, and the
       loop keeps rolling back good sets after a drift or an empty symbol.
     - high
     - A newer set is diverged only at or above ``NMSE_CEILING``, or when it
       is worse than the margin allows and also at or above ``NMSE_TARGET``.
     - ``loop_unit`` keeps a newer set that is worse than the margin
       allows but below ``NMSE_TARGET``. ``adapt_long`` allows no
       divergence in 20 iterations after convergence. ``adapt_drift`` (top
       level) allows at most one rollback after its drift, and
       ``adapt_empty_symbol`` limits the divergences after an empty symbol.
   * - S8
     - ``TX_GAIN`` resets to zero, so the first gain commit after reset
       rescales ``G_ref`` by zero over the new gain and clears a reference
       gain that software wrote before it.
     - low
     - A rescale from a zero old gain leaves ``G_ref`` as it is, because no
       reference gain can be measured at zero gain. A cut to zero still
       clears it.
     - ``adapt_ref_gain`` (top level), ``loop_unit``
   * - S9
     - A capture taken after a ``TX_GAIN`` commit but before the rescale of
       ``G_ref`` is judged with the old ``G_ref``. That is the retry after a
       ``DR_CAP_GAIN_CHANGE`` reject, or a capture armed before the commit
       whose samples all follow it. After a 6 dB cut it measures about
       -6 dB, so the loop rolls back a newer set or reloads the identity.
     - high
     - No capture of a path is armed or used while a rescale of that path is
       pending. The visit ends, and the rescale runs at the idle point
       after it.
     - ``loop_unit`` (a gain change during a rejected capture, an accepted
       capture and a settle step). ``adapt_rescale_capture`` (top level)
       commits a gain change under a capture and in a settle step and
       checks that the visit is not judged and that the next visit is
       judged with the new ``G_ref``. ``adapt_gain_step`` (eight paths)
       steps the gain of two converged paths by +1 dB and -6 dB in one
       commit under a capture of one of them. The capture must be rejected,
       the first judgement of each path after its rescale must not roll
       back, and no divergence, rollback or identity reload may be counted
       from the step to the end of the test.

Review of the receive chain
===========================

The receive chain changed the architecture, so it had the same review before
its design work, together with the rule that no combinational path runs
between units. R11 comes from that rule, the other rows are the receive
chain's findings. R16 was found later, by a probe of the ``rx_ctl`` unit
bench against the reference model.

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R11
     - With the pulse builders' busy flags registered on their way back to
       ``dr_regs`` (about three cycles), software arms a commit one cycle
       before the decision. The decision sees no build busy, takes the
       commit, and the new carrier settings go live with an invalid or stale
       pulse, while the builder writes the bank the generators read.
     - high
     - ``dr_regs`` counts the cycles since its own last build request (the
       arm, or a carrier write while armed) and treats the builds as busy
       until the registered OR of the paths' flags can show that request.
     - ``regs_tdd`` (unit) arms, and writes a carrier shadow, one to eight
       cycles before a decision with drawn build lengths, compares every
       decision with the model and requires a deferral up to four cycles
       before it. ``tx_near_decision`` (top level) arms, and writes a
       carrier shadow, one to six cycles before a decision with CFR on,
       bit-exact at the DAC, and requires the deferral, the take at the
       next boundary and a valid pulse in both stages
   * - R12
     - The path's own transmit leakage overranges the ADC in every TX slot.
       If the gain control attacks on it, the code climbs to 31.5 dB and
       every uplink burst is received 31.5 dB down, because a release is
       only taken with the window closed. With the window held open for
       continuous reception no release is ever taken.
     - high
     - Measurement and attacks use only samples inside the receive window.
       A due release is taken at the window close in TDD operation, and at
       the next block boundary when the window is held open.
     - ``rx_agc_leakage`` (top level) overranges the ADC of one path with
       its own DAC output, delayed into the guarded TX window, and requires
       overranges outside the receive window with no attack and no code
       change. A second path receives continuously while a blocker comes
       and goes and must attack and release at least twice each. A blocker
       inside the first path's windows then must attack and release. Both
       codes are compared with the model in every cycle, and the attack,
       release and overload counters at the end
   * - R13
     - The receive window and settings switch with the transmit side's
       look-ahead, several hundred cycles away from the frame boundary in
       ADC time, so the tail of an uplink symbol enters as zeros or the
       start of a slot is mixed at the old frequency.
     - medium
     - The receive side has its own switch point at the frame boundary in
       ADC time, marked by a receive epoch bit.
     - ``rx_frame_switch`` (top level) commits a new window table and new
       NCO steps and gains across a frame whose boundary lies inside the
       receive window, with a positive offset on one path and a negative
       one on the other. Every beat and ``tuser`` bit is compared with the
       model, and the test requires a frame-start beat on every carrier
       after the switch and beats both in and out of the window
   * - R14
     - Disabling a carrier whose consumer holds ``tready`` low withdraws
       ``tvalid`` with a beat pending, which AXI4-Stream forbids.
     - medium
     - The presented beat stays valid until taken, and the rest of the
       queue is dropped and counted.
     - ``rx_disable_held`` (top level) holds ``tready`` low on two carriers
       until their queues overflow, then disables one and moves the other
       to 30.72 MS/s under the hold. The stream assertions of the
       testbench interface check that ``tvalid`` and the beat stay until
       taken. After the release the disabled carrier must give exactly one
       beat, and the drop counters must equal the model's
   * - R15
     - Eight receive chains of about 185 multipliers each appear in no
       area comparison, although the licensed block to be beaten is
       transmit only.
     - medium
     - The receive chains are a configuration field, on in the product,
       and area is reported for the transmit path and the receive path
       separately.
     - The flow synthesis of ``dr_rx_path`` beside that of the transmit
       path, in the README
   * - R16
     - Two mismatching frame strobes in consecutive cycles, ``t`` and
       ``t + 1``, with continuous reception on one path and offsets of -37
       and -19. The receive window of every open path (continuous
       reception included, before R25) closes in ``t + 3``
       in the RTL and one cycle later in the reference model, which also
       lets a switch point in ``t + 3`` through. The specification did not
       spell out which of the two decides.
     - low
     - The specification now says that every resynchronization applies the
       rule from its own cycle, so the earliest one closes the window and
       cancels the switch points. The RTL already did this. The model kept
       only the latest resynchronization and must keep the earliest.
     - ``rx_strobe_resync`` (top level)

Review of the registered strobe, the arbiter register and the compensation queue
================================================================================

Registering the frame strobe at the timer, holding the software actuator
request in the arbiter, deciding the receive-page hold from a flop-only
decision slot, letting the earliest of two close resynchronizations decide,
and replacing the compensation's code history with a queue of changes were
reviewed together, against the requirements, the plan and the changed
specification only. The reviewer worked through port strobes around the
reset release, first strobes with a commit, two-cycle strobes, mismatches in
a boundary cycle, actuator writes with the lock rising and falling in each
cycle from ``h + 1`` on, back-to-back actuator writes, a commit armed in the
cycle before the decision, and strobes in consecutive cycles, and found no
fault there. Two findings concern the compensation queue.

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R17
     - At the gain control's own ports, commits in every cycle from 10 to
       65 in manual mode set codes 1 to 56 with ``D = 2`` and an analog
       latency of 200. Changes 1 and 2 are pushed out. For the input cycle
       whose exact code is 0, the specification's full-queue rule gave
       code 1 from one sentence and code 0 from the next, while the queue
       it describes gives code 2.
     - low
     - The rule now says that an input cycle whose exact code lies before
       the newest change pushed out gets the base code, with this example.
       The RTL already did so. The product cannot reach the case, because
       ``dr_rx_path`` spaces commits at least 44 cycles apart.
     - ``rx_agc_full_queue`` drives bursts of manual commits one to four
       cycles apart at the unit's own ports and checks every output against
       the model, which follows the rule. The model's self-test checks this
       example. The assertion ``a_dropped_change_spent`` of the
       compensation holds in every other receive test
   * - R18
     - With ``D = 2`` and an analog latency of 255, an input cycle reads the
       code of ``rx_atten`` 257 cycles back, so the bound on changes would
       have to hold over 258 cycles, where the table's reasoning allows 56,
       not 54. No reachable trace was found.
     - low
     - No change. The queue takes the code as the converter sees it, ``D``
       cycles after ``rx_atten``, so ages count from the converter and any
       255 consecutive cycles bound what the queue must hold. The
       specification now says where the queue is fed.
     - The compensation's assertions ``a_dropped_change_spent`` and
       ``a_one_code_applied``, on in every receive test outside the commit
       bursts of ``rx_agc_full_queue``, and
       ``rx_numpy_agc``, which checks the level across every step from
       NumPy

Findings of the unit benches
============================

R19 was found by the capture bench, which was written from the
specification and the ports of ``dr_cap`` alone.

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R19
     - A reset asserted in cycle ``r`` of an 8,192-sample capture. The
       specification kept every pair written before the reset, so the pair
       of ``r - 2``, whose write is issued in ``r - 1``, should survive.
       ``dr_cap`` loses it, because the buffer registers each write once
       more before the RAM macro, and the reset clears that write enable.
     - low
     - The specification now says that a reset may stop the writes of the
       pairs of ``r - 2`` and ``r - 1``, which keep either sample. Keeping
       the write enable out of reset would let a macro write unknown data
       at power-up, and a capture cut by a reset is never used, because
       the reset abandons it with no response.
     - ``cap_reset_write`` reads both buffers back in full after six resets
       at random cycles in the writes, and ``cap_reset`` after resets in
       every other phase of a capture

Continuous reception across a realignment
=========================================

Continuous reception was changed after the receive chain had closed, and
the change had the same review as the dual-band plan beside it. No fault
was shown. The row keeps the case that led to it.

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R25
     - A mismatching strobe on a radio whose path 0 is held open for
       continuous reception. The realignment closed the receive window of
       every path until the resynchronized timer's first switch point, so
       path 0 dropped up to a frame of uplink samples for a timing event
       of the transmit side that does not concern it.
     - medium
     - A realignment still closes the windows of TDD paths and cancels
       every switch point, but a path whose receive table in effect has
       the continuous bit set stays receive live with its last settings.
       Switch points, epoch changes and the frame-start flag resume from
       the first boundary of the resynchronized timer.
     - ``rx_strobe_resync`` (top level), with continuous and TDD paths
       across single mismatching strobes, two in consecutive cycles, a
       commit pending across the realignment and a taken commit that
       clears ``sync``, and ``rx_tdd_timing`` against its own calculation

Review of dual-band predistortion
=================================

Dual-band predistortion changed the architecture, so it had the same review
before its design work. Rows R20 to R24 are its findings. None of their tests is in the suite yet, so
each of those rows names the planned test that must cover it, not yet run
(see the test plan, section "Dual-band tests").

.. list-table::
   :header-rows: 1
   :widths: 5 32 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R20
     - Software loads path 1 of a converged pair and asks for the swap at
       the strobe. Path 1 swaps alone, so band A runs the loop's set and
       band B a software set, and the next pair visit judges the software
       set and may roll both bands back, dropping the load. Enabling DPD on
       one path of a pair does the same with the identity set.
     - high
     - In pair mode every swap is a pair swap. A bank committed on one path
       stays pending until its partner has one too, and both swap in one
       cycle, at the pair pulse for the loop and at the strobe for
       software. Enabling DPD and a change of pair mode load the identity
       set into both paths.
     - Planned, not yet run: ``dual_r20_pair_swap`` commits software sets
       on one and then both paths of a pair while the loop runs, checking
       the pending state, the common swap cycle at the DAC of both paths
       and bit-exact output, and ``dual_soft_commit_held`` commits on one
       path while the loop holds the pair. The common swap is also to be
       written as SVA and proved in SymbiYosys on two small actuators
       (planned proof ``dual_pair_swap``, not yet run)
   * - R21
     - Bands A and B at 0.6 of the PA limit each put 1.2 of it into the
       shared PA, and no per-path threshold can both catch that and not trip
       when one band alone runs at 0.7.
     - high
     - In pair mode the paths exchange their short-window sums through one
       register each way, the sum is compared with the even path's
       threshold, and a trip backs off both paths within 32 samples, the
       exchange included.
     - Planned, not yet run: ``dual_r21_pair_protect`` drives each band
       below and the pair above the threshold, and one band alone above
       it, checking the trip, the backoff of both paths within 32 samples
       and the loop skipping the pair while another path adapts.
       ``dual_overpower`` trips one band while another path adapts
   * - R22
     - An unpaired path with a branch indexed by the partner or joint
       source is visited, but its single-band capture holds no partner
       reference, so the fitted basis is not what the actuator applies.
     - medium
     - The loop skips such a path and sets a status bit. Software loads may
       still use those sources.
     - Planned, not yet run: ``dual_r22_skip`` names a partner source on an
       unpaired path with the loop on, checking the skip, the status bit
       and that other paths keep adapting
   * - R23
     - With band B's carriers off, its Gram matrix is zero, its solve fails
       on every visit, and the pair rule then blocks band A's updates for as
       long as band B is off.
     - medium
     - A band below the capture's power floor is held. Its current set is
       rewritten into its idle bank so the pair swap stays common, and it
       takes no part in judgement or the solve-failure rule. Both bands
       below the floor reject the capture.
     - Planned, not yet run: ``dual_r23_held_band`` switches band B's
       carriers off and on again in closed loop, checking that band A keeps
       converging and band B's set is unchanged while it is off
   * - R24
     - The pair budget gave the solve and update 14,000 and 5,000 cycles per
       band against unit budgets of 60,000 and 30,000, which hid that with
       the budgets a pair iteration takes about 567,000 of its 600,000
       cycles.
     - low
     - The specification states both figures, about 424,000 cycles at the
       measured solve and update cost and 567,000 with the unit budgets,
       and the pair iteration is measured.
     - Planned, not yet run: ``dual_closed_loop`` reads ``ITER_CYCLES`` of
       every pair iteration over five seeds
