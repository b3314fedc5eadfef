Receive timing and register pages
=================================

The receive side gets its timing from the TDD timer and its settings from
the receive pages. ``dr_tdd_rx`` sits inside ``dr_tdd`` and turns the
timer's boundary, resynchronization and take events into a receive sideband
and switch pulse per path. ``dr_regs_rx`` sits beside ``dr_regs``, which
forwards the page range to it, and holds the shadow and committed
``dr_rx_cfg_t`` of every path. Both are generated only when
``CFG.rx_chains`` is 1. Without receive chains ``dr_tdd`` ties the receive
outputs to zero and ``dr_regs_rx`` keeps a one-flop responder that answers
zero. The rules they implement are in the interface specification, TDD
section "Receive window and switch point" and register section "Receive
pages".

Blocks
------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``dr_tdd_rx``
     - Shared window stages, per path guard stages, staged and active
       guarded windows, switch countdown, period count and side register
   * - ``dr_regs_rx``
     - Page decode, commit hold, shadow and committed settings, 13 counters
       and 16 interrupt bits per path, registered read mux and response
   * - ``dr_regs`` (hook)
     - Block ``0xA`` decoded as ``REG_RX``, and a second
       ``dr_regs_forward`` that carries those accesses to ``dr_regs_rx``

Guarded windows
---------------

We never compute the guarded windows in the per-cycle path. A six-stage
pipeline walks the four windows of the timer table in turn, one per cycle.
The first two stages are shared by all paths and find the period ``M`` and
each window's length. The next three are per path, because the guards
differ, and give the guarded start, the guarded stop folded back into the
period, and flags for a wrapped or a full window. The result lands in a
staged copy per path. Each stage holds at most two 24-bit adds.

At the switch point the staged copy moves to the active copy in one cycle,
together with the continuous bit and ``M - 1``. The per-cycle work is then
a period count with its wrap compare and two compares per window against
the active bounds, and the side register follows.

A table or timing change needs ten cycles to reach every staged window.
Both change only at the end of a take, and the earliest switch point of a
boundary is 44 cycles after it, so the staged copy is always settled.
``a_settled_at_switch`` checks this in simulation with a settle counter on
each input.

Switch countdown
----------------

Each path runs one 11-bit countdown, loaded one cycle after a boundary with
``552 + o`` and ending two cycles before the switch point. Two stages
follow: the active copy and period count load, then the side register.
The offset ``o`` is sampled in the boundary cycle itself, before a commit
taken there changes the committed timing, which is what makes the old
offset place the switch point of a commit.

The offset limit of 468 keeps one countdown per path. With the shortest
frame of 1,024 cycles, a switch point at ``B + 556 + 468`` is the next
boundary cycle, so the countdown of that boundary starts one cycle after
the last one has finished, and the committed settings change only at the
end of that cycle. ``a_one_countdown`` checks it.

A resynchronization cancels the countdown of every path two cycles after
the event. It also clears the live flag of a path whose active table has
the continuous bit clear, so the window field of a TDD path is zero from the
third cycle. A path held open for continuous reception keeps its live flag
and its active table, because a realignment of the transmit timing does
not concern it, and ``a_continuous_stays_live`` checks that it never
closes. A commit taken meanwhile leaves its pending flag set, and the next
switch point carries it.

Register pages
--------------

``dr_regs_rx`` takes a forwarded request in the cycle it arrives and
answers one cycle later from a registered read mux, so a clearing read
returns exactly the value it cleared. Shadow writes copy ``dr_regs``' hold
rule (take or taken, until the cycle after the apply pulse) and refuse the
request while it holds, which keeps the forwarding port waiting. The take
term of the hold is rebuilt from the timer's ``decision_slot`` and the
``commit_armed`` and ``builds_busy`` flops of ``dr_regs``, so ``req_ready``
has no path through ``dr_tdd`` ("Top level, registers and TDD timer",
section "Commit timing").

The committed copy loads on ``commit_take`` rather than on the apply pulse,
because a negative offset can put the receive switch point up to 512 cycles
before the apply cycle. It is the receive chain's only configuration
register stage between the shadow and ``dr_rx_path``.

Area
----

Per path the window logic holds about 650 flops (the staged and active
guarded windows take 376 of them, the guard stages most of the rest) and
seven 24-bit adders in the guard stages.
The pages hold two copies of the 343-bit ``dr_rx_cfg_t`` and 13 counters of
32 bits per path, about 1,100 flops per path, which is most of the receive
control area. A hold extended to the last receive switch point would save
the committed copy, at the cost of stalling shadow writes for up to 468
more cycles.

Verification
------------

The ``rx_ctl`` unit bench runs ``dr_tdd`` and ``dr_regs_rx`` on four paths
against the timer model and a receive reference written from the
specification. Tables, guards, offsets of both signs and the continuous bit
come from a constrained class, with mismatching and missing strobes, short
frames that drop the timer out of sync, and checks of every cycle's side
and switch, and of ``cfg`` at each switch point. The bench drives
``frame_strobe`` at the port of ``dr_tdd`` one cycle before the strobe it
wants the timer to see, because the timer holds the block's strobe
register, and steps the timer model on its own copy of that register. It
also compares the register and ``decision_slot`` in every cycle. The page
part writes and reads back every field, checks the commit hold, counter
saturation and clear on read, W1C against a set in the same cycle, the
interrupt output and the responder built without receive chains. ``rx_regs_axi`` reaches
the pages over AXI4-Lite through ``dr_regs``, built with and without
receive chains, and checks the answers, the byte-strobe rule, a page write
held by a taken commit, and a counter and interrupt bit.

These two benches and ``regs_tdd`` share their set-up from ``dv/unit/common``.
``tb_unit_pkg`` gives the build settings at a bench's path count and the
layout of the shadowed page registers, and three include files place the
units in the bench that includes them: ``tb_tdd.svh`` (``dr_tdd``),
``tb_rx_pages.svh`` (``dr_regs_rx`` with its timing and epoch wiring) and
``tb_regs_core.svh`` (``dr_regs`` with ``dr_tdd``, the engine stand-in and
an AXI4-Lite master driven at the falling edge). Each bench still declares
and drives its own stand-ins.
