Requests that meet
==================

This table collects every case in which two requests can meet on one
address or resource. Each has exactly one outcome, given in full in the
section named in the last column. Where the design leaves the order free,
the table says so.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Case
     - Outcome
     - Section
   * - Shadow write in the cycle of the frame strobe that applies a commit
     - The commit was taken at the decision cycle, so the write is held and
       lands in the apply cycle. It belongs to the next commit.
     - Registers, Simultaneous events
   * - Shadow write while a commit is deferred
     - Not held. It changes the shadow, and a carrier write restarts the
       pulse build.
     - TDD timer, Commit decision and apply
   * - ``COMMIT_ARM`` taking effect in the decision cycle
     - Misses that decision and sets ``TABLE_LATE``. The commit is decided
       at the next boundary.
     - Registers, Simultaneous events
   * - Write one to clear in the cycle a source sets the same bit
     - The set wins and the bit stays set.
     - Registers, Simultaneous events
   * - Counter increment in the cycle of its clearing read
     - The read returns the old count and the increment is kept, so the
       next read returns one.
     - Registers
   * - Read and write of one register accepted in the same cycle
     - The read returns the value before the write, because it samples in
       the cycle in which the write takes effect at the end.
     - Registers, Transfer timing
   * - ``METER_PEAK`` read in a cycle with a new peak
     - The read clears the meter and the new peak is kept for the next read.
     - Output stage, Power meters
   * - Protection clear in the cycle after a new trip
     - Protection stays latched and ``protect_event`` pulses again.
     - Output stage
   * - LUT or structure write aimed at the active or a pending bank
     - Refused with ``SLVERR`` and a ``DPD_REFUSED`` bit.
     - Actuator, Orders
   * - Actuator commit in the cycle of a frame strobe
     - An ``at_strobe`` commit accepted in the strobe cycle waits for the
       following strobe. An immediate commit swaps at the next cycle
       boundary.
     - Actuator, Frame strobe
   * - Actuator write in the cycle of a bank swap
     - Decided against the new state after an immediate swap and against the
       old state at a strobe swap.
     - Actuator, Orders
   * - Carrier commit while CFR generators are mid-pulse
     - A generator finishes its pulse from the bank it latched with its
       peak. New peaks use the bank that is active for their pair.
     - Crest factor reduction, Generators
   * - Software coefficient load while the loop runs
     - Applied between iterations.
     - Adaptation engine
   * - Loop enable cleared during a visit
     - The visit runs to its end. Its update is loaded and committed only if
       the enable was still set at the last beat of the solve. No further
       visit starts.
     - Adaptation engine, Visiting the paths
   * - Capture readback during a capture, an alignment or a correlation
     - Answers ``SLVERR`` with read data zero at once, from the cycle the
       engine takes the buffers at loop phase 2 until it releases them
       after phase 4. In every other cycle the read returns what the last
       capture wrote, with fixed latency.
     - Adaptation engine, Capture-buffer window
   * - Several capture reject causes in one cycle
     - The lowest status code wins. A cause in an earlier cycle wins over
       any later one, and the power floor is judged last.
     - Adaptation engine, dr_cap
   * - ``dr_align`` read and software read of the capture buffers in one
       cycle
     - Cannot happen. ``dr_align`` reads only while ``hold`` is high, and a
       software read taken then is refused without touching the buffers.
     - Adaptation engine, dr_cap
   * - Alignment request and pass request offered to ``dr_align`` in one
       cycle
     - The request goes first. ``pass_ready`` stays low while ``req_valid``
       is high, and the pass waits for the new response.
     - Adaptation engine, dr_align
   * - Software commit on one path of a pair while the loop holds the pair
     - While ``dpd_lock`` of the path is high, from the cycle after a pair
       load starts up to the cycle of its pulse, the commit is refused with
       ``SLVERR`` and ``DPD_REFUSED`` bit 2, and nothing changes. Earlier
       in the visit a valid commit is accepted and its bank is pending until
       the partner also has a pending bank and a strobe comes, even when it
       asked for an immediate swap. The pair load then finds the pending
       bank and is abandoned before any request, so the visit ends with no
       update on either path, and the pair is skipped until both paths
       have swapped.
     - Dual-band pairs, Actuator in pair mode. Adaptation engine, Pair loads
   * - Overpower on one band in the cycle the pair swaps
     - The swap goes ahead on both paths in that cycle, because protection
       does not touch the banks. The trip of the pair sum latches
       protection on both paths, and both reach their backoff gain within
       32 samples. At its next idle point the loop sees protection rise
       while the new sets are newer and rolls both bands back with one pair
       load. The pair is then skipped until protection is cleared on both
       paths.
     - Output stage, Pair protection. Adaptation engine, Protection, gain
       and commands on a pair
   * - Pair-mode change while a pair capture is armed
     - The capture is rejected with ``DR_CAP_PAIR_CHANGE`` and is not
       retried, and the visit ends with no judgement and no update. At the
       next idle point the loop takes the new mode and marks both paths
       for an identity load, which the next visit of the pair, or of each
       path when the pair was dissolved, makes first.
     - Adaptation engine, Pair captures and Pair visits
