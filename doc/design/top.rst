Top level, registers and TDD timer
==================================

``dr_dfe`` is a thin shell. It synchronizes the reset, holds one register
file (``dr_regs``), one TDD timer (``dr_tdd``, which also registers the
frame strobe for the whole block), one ``dr_path`` per transmit path and the
adaptation engine ``dr_adapt``, and routes the NCO phases between paths for
NCO synchronization. Everything runs on ``clk``, and every block below the
reset synchronizer is reset by its output.

.. code-block:: text

   AXI4-Lite --> dr_regs --> active config, commit, build_start --> dr_path[p]
                  |  ^                                                 |
                  |  +-- apply, take, events -- dr_tdd                 |
                  +--- shadow table, COMMIT_ARM --^  |                 |
                                                     | side[p]         |
                                                     v                 |
   carriers[p] --> dr_duc --> dr_cfr --> dr_dpd_act --> dr_txout --> DAC[p]
                                                                       |
   dr_regs <-- status, events, build_busy <----------------------------+

Module ports
------------

The top-level ports are given in the interface specification, section
"Top-level ports". The internal blocks are connected as follows.

.. list-table:: ``dr_path`` ports
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``cfg``, ``commit``
     - in
     - Active ``dr_path_cfg_t`` and the commit pulse from ``dr_regs``, one
       cycle ahead of the path's own copy
   * - ``shadow_carriers``, ``build_start``
     - in
     - Shadow carrier settings and the build pulse, also re-registered
   * - ``build_busy``
     - out
     - ``dr_cfr`` pulse build running, delayed by one register
   * - ``side``
     - in
     - Sideband from ``dr_tdd``, straight into ``dr_duc``
   * - ``nco_phase``, ``nco_sync_phase``
     - out, in
     - NCO accumulators of this path, and those of the source path
   * - ``capture_tap``
     - out
     - The actuator input pair, the reference for the capture buffer
   * - ``partner_power``, ``pair_pending``
     - out
     - Actuator power and pending flag for the partner path, straight from
       flops of ``dr_dpd_act``
   * - ``partner_power_in``, ``partner_pending``, ``pair_swap``
     - in
     - The same from the partner path (zero for an odd last path), and the
       pair pulse, which ``dr_dfe`` ties low until the engine builds it
   * - ``sw_req_*``, ``sw_rsp_*``
     - in, out
     - Actuator requests of ``dr_regs``, through the path's ``dr_dpd_arb``
   * - ``lock``, ``loop_req_*``, ``loop_rsp_*``
     - in, in, out
     - ``dpd_lock`` and the actuator requests of the loop, through the same
       arbiter
   * - ``underflow`` to ``protect_event``
     - out
     - Unit event flags, each delayed by one register
   * - ``dpd_status``, ``protect``, ``pulse_valid``, ``meter_*``
     - out
     - Unit status, not delayed
   * - ``pair_threshold``, ``protect_sum``, ``partner_sum``
     - in, out, in
     - Pair protection. The committed threshold of the even path of the
       pair, the own window sum straight from the output stage register,
       and the partner's window sum, which the output stage registers

.. list-table:: ``dr_tdd`` ports
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``frame_strobe``
     - in
     - The port strobe, straight from the pin
   * - ``frame_strobe_q``
     - out
     - The strobe input register, the strobe of every other unit
   * - ``shadow_table``, ``shadow_path_enable``
     - in
     - The shadow window table and path enables from ``dr_regs``
   * - ``commit_armed``, ``builds_busy``
     - in
     - ``COMMIT_ARM`` masked by ``COMMIT_TAKEN``, and the OR of every path's
       build activity, both flops of ``dr_regs``
   * - ``decision_slot``
     - out
     - High in the cycles in which a commit can be decided, from flops only
   * - ``commit_take``
     - out
     - Combinational pulse in the decision cycle of a taken commit
   * - ``commit_apply``
     - out
     - Pulse two cycles before the apply cycle, the load enable of the
       active copies in ``dr_regs``
   * - ``timer_sync``
     - out
     - ``STATUS.SYNCHRONIZED``
   * - ``commit_deferred``, ``table_late``, ``strobe_mismatch``,
       ``strobe_missing``
     - out
     - Event pulses
   * - ``side``
     - out
     - One registered ``dr_side_t`` per path

Commit timing
-------------

The commit is split between the two blocks. ``dr_tdd`` owns the timing. It
takes the decision, loads its own copy of the window table in the decision
cycle and counts down to the strobe. ``dr_regs`` owns the values. It freezes
the shadows while a taken commit waits and copies them to the active set
when ``commit_apply`` fires.

Configuration fans out to eight paths, so every path re-registers its copy.
We account for that register by firing ``commit_apply`` two cycles before the
apply cycle ``X``: the active copy in ``dr_regs`` changes at ``X - 1`` and the
path copy at ``X``. ``dr_regs`` also registers ``commit_apply`` into its
``commit`` output, which the path re-registers into the ``dr_duc`` commit
pulse, so the pulse and the new configuration arrive in the same cycle. The
software-visible effects (``COMMIT_ARMED`` clearing, ``EPOCH``,
``COMMIT_APPLIED``) are taken from the same ``commit`` signal, so they read
new in cycle ``X`` as well.

In the synchronized case the apply pulse comes from a countdown started at
the decision, so it can fire one cycle before the strobe that it belongs to.
In the unsynchronized case the decision is taken on the first strobe itself,
and ``commit_apply`` fires in that cycle, which puts ``X`` two cycles after
the strobe. We chose this over a combinational path from the strobe into
the path copies.

Because ``COMMIT_ARM`` only clears in ``X``, it is still set in the strobe
cycle after a synchronized take and in the cycle after a first-strobe take.
A strobe in either cycle that finds the timer unsynchronized (the taken
table had a frame length below ``FRAME_MIN``) would take the commit again
and fire a second apply pulse. ``dr_regs`` therefore masks ``commit_armed``
with ``taken_q``, and the timer needs no guard of its own.

The hold on shadow writes is ``taken_q`` OR ``commit_take``. The
combinational term matters because a write that would take effect in the
decision cycle must not slip into the commit after the timer has already
loaded the table. ``commit_take`` is made from flops of ``dr_regs`` and
``dr_tdd`` (the strobe register among them), and the hold ends in flops, so
the path is one way and the AXI4-Lite readies never see it.

``dr_regs_rx`` holds the receive shadows by the same rule, but its hold
drives ``req_ready``, which ends in ``dr_regs``. To keep ``dr_tdd`` out of
that path it does not use ``commit_take`` for the hold. It rebuilds the take
as ``decision_slot && commit_armed && !builds_busy`` from the timer's
decision slot and the two flops of ``dr_regs``, which is the timer's own
expression. The assertion ``a_take_copy`` at the end of ``dr_regs_rx``
checks in every cycle that the copy equals ``commit_take``.
``commit_take`` still loads the committed receive settings, because it only
enables flops there.

Pulse builds
------------

``dr_regs`` raises ``build_start`` for every path when ``COMMIT_ARM`` goes
from 0 to 1, and for one path when its ``CAR_CFG`` or ``CAR_NCO`` is written
while the commit is armed. The request goes out through ``build_start``,
``dr_path`` registers it into ``dr_cfr``, whose ``build_busy`` is high from
that cycle, and ``dr_path`` registers the flag on its way back. So the flag
of a request in cycle ``w`` reaches ``dr_regs`` in ``w + 3``
(``BUSY_RETURN``), and ``builds_busy`` is the registered OR of the flags.

To cover the round trip, ``dr_regs`` keeps a two-bit shift register per path
(``start_recent``) of its own requests, whose first bit is ``build_start``.
A path counts as busy while its flag or either bit is set, and a request
feeds ``builds_busy`` directly in its own cycle. The decision therefore sees
a request from ``w + 1`` on, and never finds a commit whose build has not
started. The assertion ``a_take_without_build`` checks that no commit is
taken while a request is in flight or a flag is set. If a register is ever
added or removed on this loop, ``BUSY_RETURN`` must follow it.

Register file
-------------

Both channels decode the address into a small ``reg_sel_t`` (register,
path, index) when the address is accepted, so the read data mux and the
write decode see registered select fields.

``dr_regs_port`` holds the request side of the AXI4-Lite port. Each of the
write address, write data and read address channels has a ready flop and
one holding register, and the ready is the inverse of the register's next
occupancy. A transfer whose stage is free goes straight through in its
handshake cycle, so the latencies are those of a port without the holding
registers, and a stalled transfer parks there. A stall costs one cycle of
ready after it ends, which keeps full rate whenever the responses are taken.
We did not use the usual two-entry skid buffer per channel, because the
write slot and the read address stage already give the second entry.

A write pair (address and data) moves into a one-entry slot and executes in
the next cycle. It completes when the response register is free. An
actuator write stays in the slot through the request handshake and the
response, which keeps the order of writes. The slot therefore gives one
write per cycle for ordinary registers and one actuator request at a time.

A read passes an address stage and a data stage. The data stage is where a
read-to-clear takes effect, because that is the only place where the value
is known to reach the master. The peak meter lives in ``dr_txout`` and
``dr_path`` does not register its clear, so ``meter_peak_clear`` must be
high in exactly the cycle the read moves to the data stage. We send it from
a flop, one cycle ahead: a peak read waits one extra cycle in the address
stage and prepares there only when the response register will certainly
be free in the next cycle (it is empty, or its response is taken now). The
move then cannot fail, which ``a_peak_ready_moves`` checks.

Addresses of the engine range (``0x09000`` to ``0x09FFF``) and of the
capture buffers decode to one select, ``REG_ENGINE``, and ``dr_regs_forward``
passes them to ``dr_adapt`` as ``dr_reg_req_t``. It has one registered
request port and keeps a single access outstanding. The write slot and the
read address stage each hand it their access and wait for the answer, which
``dr_regs_forward`` holds until the channel completes its AXI4-Lite
transfer. So a slow capture-buffer read delays later reads, but never a
register write, unless both end up in the engine. We decode a write with
any ``wstrb`` bit low as unmapped when it enters the slot, so it answers
``SLVERR`` and reaches neither a register nor the engine.

Counters are ``dr_regs_counter`` instances, ten per path. The counted events
come out of registers in ``dr_path``.

.. list-table:: Blocks of ``dr_regs``
   :header-rows: 1
   :widths: 24 76

   * - Block
     - Contents
   * - ``dr_regs``
     - Write slot and response, read pipeline and data mux, shadow and
       active sets, commit sequencing, pulse-build starts, path commands and
       the counter bank
   * - ``dr_regs_port``
     - Ready flops and holding registers of the write address, write data
       and read address channels
   * - ``dr_regs_actuator``
     - Request and response of an actuator write in the slot, the per-path
       LUT address, structure delays and sticky refusal bits
   * - ``dr_regs_irq``
     - ``IRQ_STATUS`` and ``EVENT_STATUS`` with their set and
       write-one-to-clear logic, ``IRQ_ENABLE`` and the registered ``irq``
       output
   * - ``dr_regs_forward``
     - Forwarding of the engine and capture-buffer window to ``dr_adapt``
   * - ``dr_regs_counter``
     - One saturating counter with clear on read

TDD timer
---------

The exact rules are in the interface specification, section "TDD timer".
Here we explain how the RTL gets there.

``frame_strobe`` goes through one flop, the input register of ``dr_tdd``,
cleared by the synchronized reset. The timer and every ``dr_path`` take only
that flop's output (``frame_strobe_q``). Without it, ``commit_take`` followed
the pin in the same cycle and enabled about 2,700 committed flops in
``dr_regs_rx``, so the pin would have needed a large fan-out and an early
arrival. Now the pin drives one flop, and the whole block sees every strobe
one cycle later, which the interface specification counts from. The register
used to sit in ``dr_dfe`` itself. We moved it into the timer so that the
strobe term of the decision comes from a flop of the unit that uses it, which
keeps the decision slot below free of unit inputs.

A commit can only be decided in a boundary cycle (``boundary_q``) or in the
cycle of a first strobe (the strobe register high while ``sync_q`` is low).
The timer exports the OR of the two as ``decision_slot``. It is made from
flops only, so another unit can combine it with its own inputs without a
path through ``dr_tdd``. ``dr_regs_rx`` does this for its hold (see "Commit
timing").

The timer has three parts:

#. The count stage holds the look-ahead count ``c``, the period count ``q``,
   the boundary and prediction flags (both registered one cycle ahead, so the
   22-bit compares stay off the decision path) and the timer table.
#. The far stage compares ``q`` with the eight window edges and registers the
   raw flag, ANDed with each path's enable, into the tail of a 256-bit flag
   line per path.
#. The near end reads bit 0 of the line as the current flag and the whole
   line as the future. A small state machine per path (idle, up, flat, down,
   skip) produces the sideband. A rising edge is admitted only when the
   first ``2H`` bits of the line are all ones, and the ramp-down starts
   when bit ``H`` of the line turns to zero.

The line costs 256 flops per path, but it lets the down ramp finish exactly
at the window end and drops windows too short for two ramps without any
length arithmetic. ``ramp_log2`` changes 256 cycles after the table switch,
through a pending copy, so the near end always uses the ramp of the table
that made the flag.

The sideband epoch toggles ``EPOCH_LAG = 9`` cycles after the ``dr_duc``
commit pulse, because that is the first DUC output that uses a new NCO step.
If the DUC latency for a new step changes, this constant must follow.

NCO synchronization
-------------------

Each path's ``nco_sync_phase`` is a register loaded from the ``nco_phase``
of the path selected by that path's ``nco_sync_path``. The select comes from
the ``dr_regs`` active copy, which is one cycle ahead of the path copy, so
in the apply cycle the register already holds the new source's phase of the
previous cycle. A source path that the build does not have gives zero.

The receive chains load their NCO phases the same way, with the source
path taken from ``RX_CTRL`` of the committed receive settings. One module,
``dr_nco_sync_select``, holds the select and its register, and ``dr_dfe``
places one for the transmit paths and one in the receive generate block.

Actuator arbiter
----------------

Each path has a ``dr_dpd_arb`` in front of its actuator, placed inside
``dr_path``. A software request from ``dr_regs`` is first taken into a
one-entry holding register, and ``sw_req_ready`` is the flop that says the
register is empty. The loop's request goes to the actuator whenever it is
valid, and the held software request goes only when the loop offers nothing
and ``dpd_lock`` is low. When ``dpd_lock`` is high while a request is held,
the request is dropped from the register and answered in the next cycle with
``refused`` set, without touching the actuator, so ``dr_regs`` answers
``SLVERR`` and sets its ``DPD_REFUSED`` bit as for a refusal by the actuator
itself.

The register was added because the ready used to follow the loop's request
and lock in the same cycle, which made a combinational chain from
``dr_adapt`` through ``dr_path`` into ``dr_regs``. It costs every software
actuator write one cycle. ``dr_regs`` sends one actuator request at a time
and waits for its answer, so the register is always empty when a request
arrives and the ready never stalls it.

The actuator answers exactly one cycle after it accepts, so one flop that
remembers whether the accepted request was the software one is enough to
route the answer. The loop side is still combinational, because the loop
counts on that one-cycle answer, and it only meets flops of ``dr_adapt``
and the bank logic of the actuator. The arbiter sits in ``dr_path``, so the
flow run of the path times the loop request from the port of ``dr_adapt``
through the arbiter into the bank logic of the actuator.

Adaptation engine
-----------------

``dr_dfe`` holds one ``dr_adapt``. It gets the capture tap, ``dpd_status``
and ``protect`` of every path straight from ``dr_path``, the active
``path_cfg`` from ``dr_regs`` and the observation ports from the pins. It
drives ``obs_select`` and ``obs_select_valid`` from its own flops, the loop
side of every ``dr_dpd_arb`` with ``dpd_lock``, and the engine interrupt
bits of ``dr_regs`` with ``event_pulse``. How the engine registers its
inputs is described in the adaptation engine design.

Outputs between units
---------------------

Each unit is synthesized and timed on its own with 800 ps of input and
output delay on every port (``syn/constraint.sdc``). An output driven
straight from a register leaves almost the whole cycle to the unit that
receives it. An output with logic after its register is safe when it
arrives within those 800 ps, because that is what the receiving unit was
timed with. An output that depends combinationally on an input joins the
two units into one path, and such units must be timed together.

``make elab`` checks this at the ports of every unit that ``dr_dfe``
instantiates and of every unit inside a path, a receive path and the
engine. The units of ``dr_dfe`` are ``dr_regs``, ``dr_tdd``, ``dr_path``,
``dr_adapt``, ``dr_regs_rx``, ``dr_rx_path``, ``dr_nco_sync_select`` and
``dr_reset_sync``. The check opens ``dr_path``, ``dr_rx_path`` and
``dr_adapt``, and also ``dr_cfr`` inside the path, because the CFR stages,
the pulse builder and the clipper are units of their own in the flow. That
adds ``dr_duc``, ``dr_cfr``, ``dr_dpd_arb``, ``dr_dpd_act`` and
``dr_txout`` from the path, ``dr_cfr_pulse``, ``dr_cfr_stage`` (two
instances), ``dr_cfr_table``, ``dr_clip`` and the shared ``dr_rsqrt`` from
``dr_cfr``, ``dr_rx_agc`` and ``dr_ddc`` from the receive path, and
``dr_adapt_regs``, ``dr_cap``, ``dr_align``, ``dr_corr``, ``dr_solve`` and
``dr_loop`` from the engine, 26 units in all. An opened unit is still
checked as a unit of its own parent.

Yosys reads each unit flattened and, for every output port, lists the input
ports in its combinational cone, cut at flops, memory macros and the write
side of flop arrays. A flop array read at a variable index is crossed from
the address to the data, as its read multiplexer would be.
``syn/boundary_paths.tsv`` lists every path we allow, with its reason.
``syn/boundary.sh`` fails on a path missing from the table, on a row whose
path is gone, on a unit it cannot read and on a result it cannot parse.

It then reads ``dr_dfe`` and each opened unit with their own units as
empty boxes, and follows every connection through the module's own logic,
stopping at its flops. A connection that reaches a port of an opened unit
is followed through that unit's logic to its own units, and one that
reaches an output port of the module climbs into every module that
instantiates it. When a listed path of one unit ends in a port that feeds
an input with a listed path of another unit, the two make a path that
neither unit run times, and the check fails on that too. For example, a
listed path of ``dr_loop`` ending in ``dpd_req_valid`` would leave
``dr_adapt``, cross ``dr_dfe`` and go down through ``dr_path`` into the
listed path of ``dr_dpd_arb`` from ``loop_req_valid`` to ``act_req``, and
the check would report that chain although neither ``dr_adapt`` nor
``dr_path`` has a listed path at its own ports. The rows of an opened unit
are compared with what the check finds, like any other, but the chain
search looks through it at its units instead.

The units are read at full size and the opened units at their defaults,
as their flow runs read them. The top level is read with two paths, which
shows every kind of connection between the units. The check reads two
units at a time and takes 52 to 89 s on two cores, depending on the load
of the machine, and about 110 CPU-seconds (``dr_rx_path`` 36 s,
``dr_ddc`` 24 s, ``dr_path`` and the top level 20 s each, ``dr_duc`` 9 s,
each of the others a second or two). The eight units of ``dr_dfe`` alone
took 57 s under the same load as the 89 s run.

.. list-table:: Input-to-output paths allowed at the unit ports
   :header-rows: 1
   :widths: 14 30 26 30

   * - Unit
     - Inputs
     - Outputs
     - Where the outputs end
   * - ``dr_tdd``
     - ``commit_armed``, ``builds_busy``
     - ``commit_take``, ``commit_apply``, ``commit_deferred``
     - Flops of ``dr_regs`` and ``dr_regs_rx``
   * - ``dr_tdd``
     - ``commit_armed``
     - ``table_late``
     - Sticky bit of ``dr_regs``
   * - ``dr_regs_rx``
     - ``req``, ``decision_slot``, ``commit_armed``, ``builds_busy``
     - ``req_ready``
     - Flops of ``dr_regs``
   * - ``dr_duc``
     - ``cfg``
     - ``s_axis_tready``
     - Product pins
   * - ``dr_cfr``, ``dr_cfr_pulse``
     - ``build_start``
     - ``build_busy``
     - ``build_busy`` flop of ``dr_path``
   * - ``dr_cfr_pulse``
     - ``build_start``
     - ``bank_done``
     - Bank flags of both ``dr_cfr_stage``
   * - ``dr_cfr_pulse``
     - ``stage_ready``, ``stage_draining``
     - ``write``, ``write_valid``, ``bank_clear``
     - Table of ``dr_cfr_table``, bank flags of both ``dr_cfr_stage``
   * - ``dr_cfr_stage``
     - ``root_free``
     - ``root_req_valid``
     - Input flops of ``dr_rsqrt``
   * - ``dr_dpd_arb``
     - ``loop_req``, ``loop_req_valid``, ``lock``
     - ``act_req``, ``act_req_valid``
     - Bank logic of ``dr_dpd_act``
   * - ``dr_dpd_arb``
     - ``act_req_ready``, ``act_rsp``, ``act_rsp_valid``
     - ``loop_req_ready``, ``loop_rsp``, ``loop_rsp_valid``, ``sw_rsp``,
       ``sw_rsp_valid``
     - Ports of ``dr_path``, then flops of ``dr_adapt`` and ``dr_regs``
   * - ``dr_ddc``
     - ``cfg``
     - ``saturation``, ``fifo_drop``
     - Event counters of ``dr_regs_rx``
   * - ``dr_align``
     - ``req_valid``
     - ``pass_ready``
     - ``pass_valid`` flop of ``dr_corr``

The commit decision is made in the strobe cycle, so ``dr_tdd`` cannot
register it without moving the commit. Its strobe term comes from the
timer's own strobe register and its boundary flag, so only the two flops of
``dr_regs`` pass through the unit. ``dr_regs_rx`` refuses a shadow write
from the decision cycle on, as ``dr_regs`` holds its own, and it forms the
take itself from ``decision_slot`` and the same two flops. Every input of
the rows of ``dr_tdd`` and ``dr_regs_rx`` therefore leaves a flop of the
unit that drives it, and no row ends in a port that feeds another row.

In its unit run, the input of each row arrives at the end of the 800 ps
input budget, so ``commit_take`` (1,240 ps) and ``req_ready`` (1,445 ps)
look late at the port. ``make joint-timing`` links the synthesized netlists of
``dr_regs``, ``dr_tdd`` and ``dr_regs_rx`` as ``dr_dfe`` connects them and
times every row from its launching flop to its capturing flop. All rows
meet, the worst with +1,678 ps, from ``commit_armed`` through
``commit_take`` into the actuator logic of ``dr_regs`` ("Build and flow",
section "Joint timing of the listed paths").

The rows of the units inside ``dr_path`` and ``dr_rx_path`` start at flops
of the path or of a neighbouring unit and end in flops of the path or
leave it at a port. The flow runs of the whole path and receive path
(``make synth SYNTH_TOP=dr_path`` and ``SYNTH_TOP=dr_rx_path``) time them
from flop to flop through the units, and time the ports of the path
against the 800 ps budget. ``make joint-timing`` at its default top reads
the units of ``dr_dfe`` only, so it leaves these rows out and names their
units.

The row inside ``dr_adapt`` is not timed by any flow run, because the
engine has had none as a whole, so it is timed together with its
neighbours instead. ``pass_ready`` of ``dr_align`` is
one gate after ``req_valid``, a flop of ``dr_loop``, and ends in the
``pass_valid`` flop of ``dr_corr``. It is the latest output of the
``dr_align`` run on ``7cdfa7e`` (``make synth SYNTH_TOP=dr_align``), at
1,166 ps, past the 800 ps budget because the run takes the input at
800 ps. It cannot leave a flop without changing the handshake with
``dr_corr``, since a request of the loop goes first in the same cycle.
``make joint-timing JOINT_TOP=dr_adapt`` times it from flop to flop on
the netlists of ``dr_loop``, ``dr_align`` and ``dr_corr``, linked as
``dr_adapt`` connects them. It meets with +1,821 ps. The path leaves
``align_req_valid`` of ``dr_loop``, ``pass_ready`` arrives at 287 ps and
the path ends at 808 ps in ``pair_count`` of ``dr_corr`` ("Build and
flow", section "Joint timing of the listed paths").

``dr_loop`` used to pass ``solve_cycles`` of ``dr_solve`` to ``status``
as a wire, which the check listed as a second row inside the engine. Its
run on ``7cdfa7e`` gave that bit at 1,071 ps, its latest output. The solve
time is now registered in ``dr_loop``, so ``SOLVE_CYCLES`` follows the
solver one cycle later and the row is gone. That register has not been
through the flow yet.

Before the strobe register moved into ``dr_tdd``, the strobe came from a
flop of ``dr_dfe`` into the timer's input, and ``dr_regs_rx`` held its
writes on ``commit_take``. The check then found one chain, from
``frame_strobe``, ``commit_armed`` or ``builds_busy`` through ``dr_tdd`` to
``commit_take``, through ``dr_regs_rx`` to ``req_ready`` and into the
forwarding port of ``dr_regs``. The copy of the take removed it without
moving any cycle at the ports.

The arrivals below are those of ``make synth-units`` at the slow corner
before placement (see "Build and flow", section "Synthesis results").
Before the check above read the units inside ``dr_path`` and
``dr_adapt``, we checked every output of those units by reading the RTL and by
a one-off Yosys query on each elaborated, flattened unit, which traced every
output bit back to a register, a macro or an input port.
A read of a flop array at a fixed index counts as a register. The
engine units were checked again after ``dr_solve`` and ``dr_loop`` were
split into their sequencers and datapaths, with the same result. When
``dr_regs`` and ``dr_corr`` were split into submodules, only their RTL was
read again. Every output kept its driver, because ``dpd_req`` and
``dpd_req_valid`` come from the same decode in ``dr_regs_actuator``, ``irq``
from its register in ``dr_regs_irq``, and ``dr_corr_mac`` drives no output
of ``dr_corr``. Every output not listed below leaves from a register,
which covers all outputs of ``dr_dpd_act`` and ``dr_txout``.

.. list-table:: Outputs with logic after the register
   :header-rows: 1
   :widths: 14 22 40 24

   * - Unit
     - Outputs
     - Logic before the port
     - Verdict
   * - ``dr_duc``
     - ``s_axis_tready``
     - Carrier enable and rate from the path's configuration copy, the
       feed FIFO level and start flag, about ten operators
     - Acceptable, all sources are registers and the port leaves the product
   * - ``dr_cfr``
     - ``out``
     - The clipper's output delay line gated to zero until it has filled,
       one AND per bit
     - Acceptable
   * - ``dr_cfr``
     - ``pulse_valid``
     - Pulse-bank valid flag chosen by the active bank, one multiplexer
     - Acceptable
   * - ``dr_cfr``
     - ``build_busy``
     - ``build_start`` from ``dr_regs`` ORed with the pulse builder's state
     - Timed with ``dr_regs`` and ``dr_tdd``, see below
   * - ``dr_adapt_regs``
     - ``reg_req_ready``, ``cmd_valid``, ``cmd``, ``buf_valid``
     - One or two operators on the held access
     - Acceptable
   * - ``dr_cap``
     - ``req_ready``, ``rsp_valid``, ``sw_ready``, ``busy``
     - State decodes, up to three operators
     - Acceptable
   * - ``dr_cap``
     - ``rd_rsp``, ``sw_rsp_data``
     - Macro read data through the buffer select, and for software reads
       the choice of buffer
     - Acceptable, every output of ``dr_cap`` arrives by 408 ps
   * - ``dr_align``
     - ``req_ready``, ``rsp_valid``, ``rd_valid``, ``pair_valid``
     - State and counter decodes
     - Acceptable
   * - ``dr_align``
     - ``pass_ready``
     - ``ST_SERVE`` and not ``req_valid``, one gate from an input
     - Acceptable, ``req_valid`` is a register of ``dr_loop``
   * - ``dr_align``
     - ``rd_req`` (address)
     - An adder on the read pointer, into the address pins of the capture
       macros in ``dr_cap``
     - Acceptable, arrives at 616 ps
   * - ``dr_align``
     - ``pair``
     - Read multiplexer of the 16-entry output FIFO
     - Acceptable, arrives at 309 ps
   * - ``dr_corr``
     - ``solve_req``, ``solve_valid``, ``pair_ready``, ``req_ready``
     - Read multiplexer of the output FIFO, and state decodes
     - Acceptable
   * - ``dr_solve``
     - ``root_inverse``, ``root_done``
     - Exponent adjustment after the last register of the reciprocal
       square root, two subtractions, two additions and a multiplexer
     - Acceptable, every output of ``dr_solve`` arrives by 345 ps
   * - ``dr_loop``
     - ``align_req``, ``corr_req``
     - Per-path settings chosen by the current path through a one-hot
       multiplexer
     - Acceptable
   * - ``dr_loop``
     - ``dpd_req_valid``, ``cmd_ready``, response readies
     - Decodes of the sequencer state
     - Acceptable
   * - ``dr_loop``
     - ``status`` (solve cycles)
     - Wire from ``solve_cycles``, a register of ``dr_solve``, now
       registered in ``dr_loop``
     - Arrived at 1,071 ps, see above

The build check of a commit runs out to every path and back.
``build_start`` leaves a register in ``dr_regs`` and is registered again
at the input of ``dr_path``, and ``build_busy`` leaves ``dr_path`` from a
register of its own (``cfr_build_busy`` delayed by one cycle). No
combinational path therefore runs from ``dr_regs`` into a path and back, and
each side is timed in its own run. The register moves the end of a build, as
the commit decision sees it, one cycle later. ``dr_regs`` must cover the
start of a build the same way, by treating the builds as busy from its own
request until the registered flag can show it (see "Pulse builds").

Every output of ``dr_regs`` is driven from its own flops, and none depends
on an input in the same cycle. The AXI4-Lite readies and valids,
``builds_busy``, ``commit_armed``, ``build_start``, ``commit``,
``meter_peak_clear``, ``protect_clear``, ``irq``, the configuration and the
engine and receive-page requests all leave a register directly. Only
``dpd_req`` and ``dpd_req_valid`` have logic after their registers, the
decode of the write slot in ``dr_regs_actuator`` (path select, operation and
the per-path LUT address, a few operators), with no input in their cone.
Assertions at the end of ``dr_regs`` and ``dr_regs_port`` compare each
ready, ``builds_busy``, ``commit_armed`` and ``meter_peak_clear`` with a
registered copy of its next value, and the test ``regs_outputs`` asks Yosys
for every input port in the cone of an output, cut at the flops, and
requires none.

``dr_regs`` registers the OR of the paths' flags once more, so the end of a
build reaches the decision two cycles later than it did with the
combinational check. ``commit_take`` is still combinational in ``dr_tdd``,
from its own flops (the strobe register among them) and the two flops of
``dr_regs``, and it ends in flops of ``dr_regs`` and ``dr_regs_rx``, so
``dr_regs`` and ``dr_tdd`` are each timed on their own.

Two outputs that feed a path arrived later than 800 ps in their own unit
runs (``make synth-units``, see "Build and flow", section "Synthesis
results"). ``meter_peak_clear`` of ``dr_regs`` was decoded from
``s_axil_rready`` and arrived at 1,195 ps. It now leaves a flop, and a
``METER_PEAK`` read takes one more cycle for it (see "Register file").
``act_req`` of ``dr_dpd_arb`` passes the chosen
request straight through and arrives at 927 ps in the arbiter's own run. It
is taken by the bank logic of the actuator (``dr_dpd_bank``), so the
arbiter is placed in ``dr_path`` and the path's run times the two together.

In the reruns of this release ``dr_regs`` gives its latest output, the
actuator request ``dpd_req``, at 638 ps, and ``dr_rx_path`` its event
pulses at 453 ps. ``dr_loop`` then passed ``solve_cycles`` of ``dr_solve``
through to ``status`` as a wire, which its own run timed as an input
(821 ps), and ``dr_corr`` gives its latest output at 272 ps. Inside
``dr_path`` the arbiter's software ready used to follow the loop's request
and lock, which ``dr_adapt`` decodes from its sequencer state, and the
software request, which comes from the write slot of ``dr_regs``. In the
path's own run that ready arrived at 1,146 ps, beyond the 800 ps budget of
``dr_regs``, which takes it. The ready now leaves the arbiter's holding
register (see "Actuator arbiter"), which removes the chain from
``dr_adapt`` through ``dr_path`` into ``dr_regs``. The path's flow run has
not been repeated since.

The receive side adds no chain between units. ``rx_side`` and
``rx_switch`` leave flops of ``dr_tdd``, the committed receive settings
leave flops of ``dr_regs_rx``, ``dr_rx_path`` registers the ADC pair once
more behind the top level's register, and ``rx_atten`` is the flop of
``dr_rx_agc``. The top level ORs the interrupt flops of ``dr_regs`` and
``dr_regs_rx`` into ``irq``.

Verification
------------

``dv/unit/regs`` runs ``dr_regs`` and ``dr_tdd`` together with a stand-in
actuator and a stand-in pulse builder that has the registers of
``dr_path``. It checks the decode, shadow read-back, actuator writes and
refusals, counters, interrupts and back-to-back transfers, and compares
``commit_take``, ``commit`` and every sideband field of two paths over
150,000 cycles with ``dr_tdd_model`` of ``dv/model``. The run covers a
commit at the first strobe, a taken commit, a late arm, a deferral by a long
build, a build still busy in the decision cycle and one that ends in the
cycle before, a missing strobe and a mismatched strobe. An arm and a carrier
write then take effect one to eight cycles before a decision, with drawn
build lengths from 0 to 60 cycles, and up to four cycles before it they
must defer the commit whatever the build length. Ramp lengths 0, 1, 2, 3 and 9
(used as 8), a window shorter than two ramps, windows spanning the period
end, a period that does not divide the frame and a path enable change are
included.
Top-level behaviour is checked by the testbench in ``dv/tests``.
