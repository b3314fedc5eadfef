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

These run on a two-path build (``regs_p2``), and ``regs_access`` also runs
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
       and both capture buffers, and no register changed by a refused write
     - Every register of every path, every access type, every unmapped
       range
   * - ``regs_back_to_back``
     - Batches of queued writes and reads against the model, first with no
       stalls and then with random valid delays and ready stalls. Without
       stalls every channel must take one transfer per cycle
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
   * - ``regs_protect``
     - PA protection on path 0 raising ``IRQ_STATUS`` bit 0, ``irq``,
       ``PATH_STATUS`` bit 5 and ``CNT_PROTECT``, the DAC silent at a zero
       backoff gain, ``METER_PEAK``, a clear that trips again while the
       carrier runs and one that holds once it stops, path 1 untouched
     - Trip, re-trip after a clear, clear holding
   * - ``regs_shadow``
     - A constant carrier on path 0. Shadow writes of half the output gain
       and of a disabled path leave the DAC value unchanged for a frame,
       and the commit halves it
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

The carrier stream cannot take a beat in the first cycle after reset,
because reset disables every carrier and a disabled carrier accepts
nothing. ``regs_reset`` therefore checks that it takes none.

Transmit-path tests
===================

These compare every DAC sample of every enabled path with the reference
model, cycle by cycle. They live in ``dv/tests/tx`` and run on a two-path
build unless named otherwise.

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
       epoch change
   * - ``tx_cfr_first``, ``tx_cfr_first_p1``
     - CFR and clipper on from the first commit after reset
   * - ``tx_late_arm``
     - An arm after the boundary waits one frame and sets ``TABLE_LATE``
   * - ``tx_window_change``
     - A new window table across a frame, with a window at frame position
       0 and one spanning the boundary
   * - ``tx_lut``
     - Software LUT loads with immediate and strobe swaps and refused
       writes to the active and pending banks
   * - ``tx_branch``
     - Branch enables and delays changed through the idle bank
   * - ``tx_close_windows``
     - Two windows 64 samples apart with peaks and actuator memory at the
       edges
   * - ``tx_underflow``
     - Bursty sources that hold samples back and drop some
   * - ``tx_late_enable``
     - A carrier enabled with an empty FIFO and fed at its nominal rate
   * - ``tx_nco_sync``
     - A carrier on path 1 enabled with NCO sync to path 0
   * - ``tx_peak_burst``
     - Low thresholds so that peaks exhaust all twelve generators
   * - ``tx_protect``
     - Overpower on path 0 while path 1 keeps transmitting
   * - ``tx_reset``
     - Reset in mid-traffic, then a second run from scratch
   * - ``model_selftest``
     - The reference model's own checks, without RTL

Measurements and model checks
=============================

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``tb_models``
     - The amplifier and receiver models against their NumPy
       recomputation, compression at full drive and overrange reached
   * - ``make cfr-metrics``
     - PAPR at 0.01% CCDF (7.5 dB or lower), per-carrier EVM (2.5% rms or
       less) and ACLR from CFR alone (55 dBc or better) of path 0 on four
       OFDM carriers, after the measurement's own check on a NumPy
       composite

Results
=======

The last run of these tests on the two-path build (eight paths for
``regs_access_p8``), seed 1, gave the results below. The transmit-path
tests are run and reported by their own fragment.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
   * - ``regs_access``, ``regs_access_p8``
     - PASS
   * - ``regs_back_to_back``
     - PASS
   * - ``regs_commit``
     - PASS
   * - ``regs_irq``
     - PASS
   * - ``regs_counters``
     - PASS
   * - ``regs_protect``
     - PASS
   * - ``regs_shadow``
     - PASS
   * - ``regs_reset``
     - PASS
   * - ``tb_models``
     - PASS
   * - ``cfr_targets``
     - PASS

The CFR measurement of that run, with both stages at 7.8 dB and the clipper
at 7.5 dB above the composite rms:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
   * - PAPR at 0.01% CCDF
     - 7.48 dB
     - 7.5 dB or lower
   * - EVM, carriers 0 to 3
     - 2.06, 2.05, 2.03, 2.03% rms
     - 2.5% rms or less
   * - ACLR from CFR alone
     - 56.57 dBc
     - 55 dBc or better

The PAPR figure rests on 328,000 samples, so about 33 of them lie above the
0.01% point, and it is within a few hundredths of a dB of the target. The
clipper threshold sets it almost alone.
