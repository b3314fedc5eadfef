Adaptation engine design
========================

This page describes how the adaptation engine is built. The behaviour seen
at its ports is specified in the interface document, section "Adaptation
engine". ``dr_cap``, ``dr_align``, ``dr_corr``, ``dr_solve`` and
``dr_loop`` exist so far.

dr_cap
------

``dr_cap`` is made of a sequencer that looks at one port cycle per clock,
two buffers (``dr_cap_buffer``) and a small power accumulator. The sequencer
decides in one cycle, for the pair that arrived one cycle earlier, whether
the capture has started, which buffers take the pair and whether any reject
cause holds. A reject and a write are decided in the same cycle, so the
pair that rejects is never written.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Work
   * - ``c``
     - Port values. The full-scale test of both observation lanes is done
       here and registered as two flags.
   * - ``c + 1``
     - Registered eight-way tap mux, the path's ``protect``,
       ``gain_change`` and ``active_bank``, the observation pair and the late
       lane of the pair before. The sequencer decides, and the write goes
       into the request registers of the buffers.
   * - ``c + 2``
     - The request registers drive the macros.
   * - ``c + 2`` to ``c + 4``
     - Reference power: four squares, the pair sum, the accumulator.

The request is taken into registers at the handshake. The tap mux only
follows the new path one cycle later, so the sequencer spends two cycles in
``S_ARM`` and ``S_PRIME`` before it trusts the previous flags of its edge
detector. It uses them to work out the compare values for the run: the last
pair index ``N / 2 - 1``, ``floor(D / 2)``, ``ceil(D / 2)`` and the last run
cycle.

.. list-table:: Sequencer states
   :header-rows: 1
   :widths: 20 80

   * - State
     - Waits for
   * - ``S_WAIT``
     - An on-edge of the window (``window`` rising, or ``window_seq``
       toggling with ``window`` held), for at most ``2^22`` cycles
   * - ``S_RAMP``
     - The first cycle without ``DR_RAMP_UP``
   * - ``S_OFFSET``
     - A down-counter loaded with ``trigger_offset - 1`` to reach zero. The
       same counter times out ``S_WAIT``
   * - ``S_RUN``
     - The run counter to reach the last cycle ``C``
   * - ``S_DRAIN``
     - Four cycles, for the last pair power to reach the mean
   * - ``S_RESPOND``
     - ``rsp_ready``

The run starts in the cycle in which the ramp ends (offset zero) or the
down-counter is at zero, so no cycle is lost between the trigger and the
first pair. From there one counter ``k`` gives every phase. The reference is
written while ``k <= N / 2 - 1``. The observation checks start at
``floor(D / 2)`` and its writes at ``ceil(D / 2)``. For an odd ``D`` the
even observation sample is the late lane of the previous cycle, so we keep
that lane in one extra register and write the pair (late lane of
``k - 1``, early lane of ``k``). The reference write address is ``k``
itself and the observation has its own address counter.

Buffers
~~~~~~~

Each buffer holds two banks of 4,096 x 32 bits behind ``dr_ram_1rw``. The
wrapper builds each bank from two ``fakeram7_2048x39`` macros, which have
the least area for that shape, so the unit has eight macros. A request
register sits in front of each bank, and the bank select of a read is
delayed twice to steer the macro output, which gives the two cycles of read
latency. The macro output goes through the wrapper's row mux and our bank
mux straight to ``rd_rsp``, and ``dr_align`` is expected to register it.

A capture writes both banks of a buffer in every cycle, so a single-port
bank has no cycle to spare during its writes. Writes therefore win, reads
of ``dr_align`` must not overlap a capture (an assertion checks this), and a
software read waits in a one-entry hold for a cycle in which neither
``dr_align`` nor the capture uses its buffer. The hold keeps ``sw_ready`` a
plain register output, at the cost of one software read per two cycles at
best.

Reference power
~~~~~~~~~~~~~~~

The four squares of a pair are 31 bits each, ``(-32768)^2 = 2^30`` being
the largest. Their sum takes two adder levels in one stage and is 33 bits.
The accumulator adds one pair sum per cycle, up to 4,096 of them, so it
needs 45 bits. The mean is the accumulator shifted right by ``L`` (a
four-way mux) and always fits 32 bits. The sum is cleared in the first run
cycle, so pairs of a previous rejected capture that are still in the
pipeline cannot reach it.

The response of a complete capture comes a fixed six cycles after ``C``.
When ``D`` is 0 the last reference pair is in ``C`` itself, and it needs
three cycles to reach the accumulator and one more for the mean register.

Size
~~~~

The unit has 75 multipliers: 32 in the MACs, 24 in the stream
interpolator, three in ``dr_cmul3``, four in the fractional search (two
16 x 16 and two 16 x 5), six 15 x 15 for the search metric, two for the
lag metric and the four 12 x 12 of ``dr_fp_mul``. A quick Yosys run (not a
make target) that reads the unit with ``read_slang`` and maps it with
``synth -flatten`` and ABC to generic two-input gates, without a cell
library, gives 170,491 cells, 11,951 of them flip-flops. About 3,000 of the
flip-flops hold the correlation sums in ``dr_align_peak`` (one pass, the
13-sum history and the window) and 1,040 the pair FIFO. The same run with
``$mul`` cells kept counts the 75 multipliers.

Verification
~~~~~~~~~~~~

``align_numpy`` in ``dv/unit/align`` generates band-limited captures
(bandwidth 0.2 to 0.5 of the sample rate) with a known fractional delay,
complex gain and noise at 40 dB SNR, and a NumPy model written from the
interface document (``align_model.py``) computes everything that
``dr_align`` reports and streams. The testbench serves the read port from
its own copy of the buffers with a latency of two cycles and plays
``dr_corr`` on the pass side. The check requires:

* the response bit for bit equal to the model (failure flag, lag,
  fraction, ``g`` and ``|g|``),
* the delay ``lag + fraction/64`` within 1/64 sample of the true delay,
  and the integer peak equal to the rounded true delay unless that is
  within 0.05 of a half sample,
* ``g`` within ``2^-18`` (relative) of ``C / P`` computed in float64 from
  the model's integers, and within 2 % of the inverse of the true gain,
* every pair of every pass bit for bit equal to the model, ``last`` only on
  the final pair, the first pair at most 40 cycles after the pass
  handshake, and no gap while ``pair_ready`` is high,
* both cycle budgets.

The nine cases cover ``N`` of 1,024 to 8,192, delays near both ends of
the lag range (61.3, 63.6 and -64.3), an integer delay, a reference gain in
the request, backpressure on every other pass, a pass asked for in the
same cycle as the request (it must wait for the response), a request that
follows the previous response with no pass in between, a silent observation that must
fail, and a reset in the middle of the lag passes with the request offered
again in the first cycle after reset.

dr_corr
-------

``dr_corr`` is a basis generator (``dr_corr_basis``) feeding sixteen
complex MACs, with a small sequencer that plans the passes and an entry RAM
that keeps every sum at full width until the block exponents are known.

Basis generator
~~~~~~~~~~~~~~~

Each pair goes through a fixed pipeline. The squares of I and Q and their
sum take two stages. The bin is found one bit per stage over seven stages.
Each stage tries the next bit of ``b`` and keeps it when ``b^2 * 2^16`` is
still at or below ``|u|^2``. The powers of the bin centre come from a chain
of 14 stages, each a 16 x 8 multiply of the previous power by ``2 b + 1``
with rounding, so we need no power table. The sample and the power vector
then enter two 16-deep histories, which shift only when a pair arrives.
Every slot picks its sample tap ``m_k`` and its power tap ``l_k, p`` from
the histories, multiplies (two 16 x 17 products) and rounds. All 32 slots
are formed every pair, whether a pass uses them or not.

The histories are never cleared. Instead the first 15 pairs of every pass
are not accumulated, so every tap that reaches a sum belongs to the same
pass. This is also why a pass needs at least 16 pairs.

MACs and passes
~~~~~~~~~~~~~~~

A pass configuration names the row and column of each of the 16 MACs. It is
kept in two banks, and every sample carries the bank it was taken with, so
a new pass can start streaming while the previous one is still in the
pipeline. The next bank is filled one entry per cycle by walking the entry
order (diagonal, lower triangle, vector). The fill waits until the last
sample of the pass that used that bank has left the accumulators, to avoid
changing a configuration under its own samples. A pass never mixes matrix
and vector entries. The first vector pass also accumulates the two
energies.

Each MAC is a ``dr_cmul3`` on 17-bit operands (the conjugate of ``phi_s``
can be ``+2^15``) and a 48-bit accumulator. The pass tag that marks the
sixteenth pair clears the accumulator, and the one that marks the last pair
copies the 16 sums into a hold register. From there they are written to the
entry RAM (``dr_ram_1r1w``, 1,024 x 96 bits) one per cycle, while the next
pass runs, and their magnitudes are ORed into one word for the matrix and
one for the vector.

Output
~~~~~~

After the last pass has drained, the highest set bit of each OR word gives
the shift of its block. The entries are read back in entry order, rounded
to 32 bits and pushed through a four-entry ``dr_fifo`` to ``solve_req``.
Reads are issued against a credit count, so backpressure from ``dr_solve``
never overflows the FIFO and a beat goes out every cycle when it is taken.

Cycle count and size
~~~~~~~~~~~~~~~~~~~~

.. list-table:: Measured in the unit test (seed 1), pairs and beats never stalled
   :header-rows: 1

   * - K
     - Pairs per pass
     - Passes
     - Cycles
     - Budget
   * - 32
     - 8,192
     - 35
     - 287,458
     - 290,000
   * - 17
     - 16
     - 12
     - 643
     -

For ``K = 32`` the 35 passes of 8,192 pairs take 286,720 cycles, so the
overhead of setup, pass handshakes, pipeline and the 560 output beats is
738 cycles. The margin to the budget is small (about 2,500 cycles), and a
slower pass handshake on the ``dr_align`` side uses it up quickly.

The unit holds 64 multipliers for the basis products, 14 small ones in the
power chain, seven 7-bit squarers in the bin search, 48 in the MACs and four
for the energies. That is large, but there is only one ``dr_corr`` for all
eight paths.

Verification
~~~~~~~~~~~~

``corr_numpy`` in ``dv/unit/corr`` compares every beat, both exponents and
both energies bit for bit with ``corr_model.py``, a NumPy model written from
the interface document. The cases cover ``K`` of 0, 1, 10, 17 and 32 with
random delays, passes of 16 to 8,192 pairs, random gaps in the pair stream
and backpressure on the beats, and two resets (one in the middle of a pass
and one near the end of a correlation). After each reset the request is
offered in the first cycle after reset. The full-size case also checks the
cycle budget.

dr_loop
-------

The loop is five modules. ``dr_loop`` is the sequencer: it visits paths,
talks to ``dr_cap``, ``dr_align``, ``dr_corr`` and ``dr_solve``, judges each
capture and raises the events. ``dr_loop_paths`` keeps the per-path request
flags (identity, software set, protection trip, gain rescale), the visit
timers and the round-robin pick. ``dr_loop_sets`` keeps the slot pointers,
structure and committed bank of every path, and turns a request
(housekeeping, accept, rollback, identity, update) into builds and a load.
``dr_loop_regen`` holds the coefficient RAM and does all the vector work,
and it is the only block that talks to the actuators. ``dr_loop_ratio``
computes the NMSE and the ``G_ref`` rescale.

.. list-table:: Blocks
   :header-rows: 1
   :widths: 25 75

   * - Block
     - Contents
   * - Coefficient RAM
     - ``dr_ram_1r1w``, ``P x 4 x 32`` words of 64 bits (one complex
       float), at address ``{path, slot, t}``. Slots 0 to 2 hold the loop's
       sets, slot 3 the software set. For eight paths that is 64 kbit, so
       it maps onto register-file macros.
   * - ``dc`` buffer
     - ``dr_ram_1r1w``, 32 x 64 bits (flops), filled from the solve beats
   * - MAC
     - One ``dr_fp_cmac``, shared by set builds, Horner steps and the scalar
       products of the NMSE and the ``G_ref`` rescale
   * - Reciprocal square root
     - One ``dr_solve_pivot`` (``dr_rsqrt`` inside) in ``dr_loop_ratio``,
       for ``1 / E_u`` and ``1 / gain``
   * - Integer to float
     - Two stages in ``dr_loop_ratio``: leading-zero count and shift, then
       rounding
   * - LUT converter
     - Two stages: shift to Q2.14 with a rounding bit, then round,
       negate and saturate
   * - Entry FIFO
     - ``dr_fifo``, 32 entries of branch, bin and LUT code, ahead of the
       actuator writer

Slots
~~~~~

Each path has three loop slots. ``dr_loop_sets`` keeps two 2-bit pointers
per path, active and last good, which may be equal. A new set is always built
into the slot that neither pointer names, so the active set is never
overwritten while it is live, and a refused load leaves both sets intact.
A rollback only moves the active pointer. A structure change with two
different sets needs two builds: the active set goes into the spare slot,
then the last good set goes into the old active slot.

Builds walk every branch and power (8 x 15 steps) and issue one MAC
operation for each slot that exists in the new structure. The operation is
``c + mu * dc`` for an update and ``c + 0 * 0`` for a copy, a remap or the
identity, so every build takes the same path through the RAM and the MAC.
A build takes about 140 cycles.

Horner regeneration
~~~~~~~~~~~~~~~~~~~

The MAC has a latency of twelve cycles, so one bin at a time would leave it
idle most of the time. We interleave sixteen bins instead. For each branch
and each group of sixteen bins, each Horner step fetches one coefficient
from the RAM (two cycles) and issues sixteen operations, one per bin. The
partial sums come back into sixteen lane registers before the same lane is
issued again 18 cycles later. The final step of a group goes through the LUT
converter into the entry FIFO. A group only starts its final step when the
FIFO has room for sixteen entries, so the MAC never has to stall.

A branch of order ``P_k`` takes ``8 x 18 x P_k`` cycles, which is 4,608
cycles for 32 terms. The actuator writer needs two cycles per request (the
response comes one cycle after acceptance), so 1,024 LUT writes take about
2,048 cycles and overlap with the evaluation. For small orders the writer
is the limit.

.. list-table:: Measured by ``make test-loop_unit`` (seed 1), from the last solve beat to the commit response
   :header-rows: 1

   * - Terms
     - Branches
     - Cycles
     - Budget
   * - 6
     - 2
     - 1,139
     -
   * - 32
     - 8
     - 4,797
     - 30,000

Judgement and rescale
~~~~~~~~~~~~~~~~~~~~~

The NMSE needs a ratio. We turn both energies into floats, take
``1 / sqrt(E_u)`` from ``dr_solve_pivot``, square it and multiply by
``E_e`` on the MAC. With the limit product, the judgement takes about 80
cycles. The ``G_ref`` rescale uses the same chain with the two gains. It
runs only at the loop's idle point, where the MAC is free.

The bank for a load is chosen at its first request rather than when the
load starts. The lock is raised when the load starts, so by the first
request any software request that was already on its way has taken effect
and no further one can pass.

The engine sees ``dpd_status`` through registers in ``dr_adapt`` and
``dr_dfe``, so right after a commit the status can still show the old bank.
The writer therefore waits four cycles after an accepted commit before it
reports the load done. Without this wait the next housekeeping check would
read the stale bank as a software swap and load the set again. The unit
bench delays the status by two registers and holds back about one actuator
request in four, as an arbiter would.

Verification
~~~~~~~~~~~~

``loop_unit`` in ``dv/unit/loop`` runs ``dr_loop`` on path 0 against
behavioural models of ``dr_cap``, ``dr_align``, ``dr_corr``, ``dr_solve``
and the actuator banks. The correlation model holds its response until the
test gives the NMSE of that capture, so each step of the test judges a known
set. After each step the LUTs and structure of the active bank are compared
with a model in real arithmetic, within one LSB. The test covers the
identity load, the first update with ``G_ref`` fixed from ``|g|``, a
rollback, convergence, a failed solve, a gain change, rejected captures with
retries, a software set with ``COEFF_LOAD``, an identity reload from the
ceiling, a structure change from 6 to 32 terms that remaps both sets, a
protection trip on a converged path with a newer set, a pending bank that
keeps the path out, and a software bank swap that makes the loop reload its
set. The assertions in the loop modules check the handshakes, that only the idle
bank is written and that at most one actuator request is outstanding.

``formal/loop/dr_loop.sby`` proves the idle-bank rule on ``dr_loop_regen``
with two paths, by bounded model checking to depth 24. The harness models
the actuator banks as specified and lets software commit a bank, or make
one pending, on any path whose lock is low, in any cycle. The MAC and RAM
outputs are cut free, because they do not decide which bank is written.
With the idle bank replaced by the active one in a copy of the RTL, the
proof fails at step 6.

Correlation and solve together
------------------------------

``corr_solve_lstsq`` connects ``dr_corr`` to ``dr_solve`` as ``dr_loop``
does, with the testbench sending the run beat (``rho = 10^-6``) once
``dr_corr`` has answered. The capture comes from a PA model with
compression, AM/PM and a short memory, and the check compares the NMSE of
the residual ``e - Phi dc`` with that of ``numpy.linalg.lstsq`` on the same
capture. It uses a float64 basis with exact bin centres, so the rounding of
the powers and of the basis is part of what is measured. The requirement
allows 0.5 dB.

.. list-table:: Measured (seed 1)
   :header-rows: 1

   * - K
     - Pairs per pass
     - Correlation and solve (cycles)
     - lstsq NMSE (dB)
     - Design NMSE (dB)
   * - 32
     - 8,192
     - 301,357
     - -50.60
     - -50.50
   * - 8
     - 2,048
     - 9,863
     - -43.59
     - -43.59

Engine registers
----------------

``dr_adapt_regs`` takes one forwarded access at a time from ``dr_regs``. It
decodes the address when it accepts the request into a small select
(register, path, index) and works in one of three ways:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Access
     - Handling
   * - Any register, holes included
     - The write or the read-data multiplexer runs in the next cycle, and
       the response is registered, so it comes two cycles after the
       handshake. Read-clear counters clear in that cycle.
   * - ``COEFF_LOAD`` (either bit) and ``PATH_REF_GAIN`` writes
     - The access offers a ``dr_loop_cmd_t`` and answers once ``dr_loop``
       has taken it. A ``COEFF_LOAD`` with both bits sends the coefficient
       first and the apply second. ``COEFF_ADDR`` steps after the
       coefficient command is taken.
   * - Capture-buffer reads
     - The access offers the sample address on ``dr_cap``'s software port
       and answers with its data. Buffer writes answer ``SLVERR`` at once.

The settings are flops that feed ``dr_loop`` directly as ``dr_adapt_cfg_t``.
``dr_loop`` snapshots them when it arms a capture, so they need no shadow.
``PATH_REF_GAIN`` is the one register that does not read back what was
written. A write becomes a command, and a read returns the loop's ``G_ref``
from the status.

The counters are ``dr_regs_counter`` instances, eight for the events of all
paths and four per path. They count ``status.event_pulse`` as ``dr_adapt``
registers it, and ``dr_regs`` sets the ``IRQ_STATUS`` bits from the same
register, so the bit and the counts move at the same edge. A per-path
counter counts an event when ``event_path`` names its path.

``dv/unit/adapt_regs`` checks the block against the register table with
stand-ins for ``dr_loop`` and ``dr_cap``: reset values, read-back of every
settings field and its place in ``dr_adapt_cfg_t``, status fields, 300
random events with the all-path and per-path counts and their clearing,
coefficient and reference-gain commands under a stalling ``cmd_ready``,
200 buffer reads with a random ``sw_ready``, and ``SLVERR`` for holes,
buffer writes, unaligned addresses and the paths a build does not have. It
runs with eight paths (``adapt_regs``) and two (``adapt_regs_p2``). The
same folder holds ``dpd_arb``, which drives ``dr_dpd_arb`` with a streaming
loop, a software source that waits for each answer, a toggling lock and an
actuator that drops ``req_ready`` at random. It checks the refusals under
the lock, the loop's priority and that every answer reaches its requester
one cycle after acceptance.
