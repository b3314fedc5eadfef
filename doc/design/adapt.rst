Adaptation engine design
========================

This page describes how the adaptation engine is built. The behaviour seen
at its ports is specified in the interface document, section "Adaptation
engine".

Engine top
----------

``dr_adapt`` connects the units as the hand-over table of the interface
specification lists them and adds only flops and one multiplexer.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Handling in ``dr_adapt``
   * - ``capture_tap``, ``obs_data``, ``obs_valid``, ``obs_overrange``,
       and ``dpd_status`` and ``protect`` for ``dr_cap``
     - One register for all of them, so the reference, the observation and
       the status that tags and rejects a capture keep their relative
       timing. The taps come from eight paths and the observation from the
       pins, so every long wire ends in a flop.
   * - ``path_cfg``
     - Registered once, then the TX_GAIN of every path is registered again.
       ``gain_change`` is a registered compare of the two, and ``gain_prev``
       holds the older value in the same cycle. A commit whose apply cycle
       is ``X`` (the cycle in which the path copies change) gives the pulse
       in ``X + 1``.
   * - ``dpd_status`` and ``protect`` for ``dr_loop``
     - Not registered. The loop reads the bank state in the cycle of an
       actuator answer, where the actuator promises it is already updated.
   * - ``dr_loop`` status
     - Registered once. ``dr_adapt_regs`` counts from this copy and
       ``event_pulse`` leaves from it, so the interrupt bit in ``dr_regs``
       and the counters change at the same edge.
   * - Solver requests
     - ``dr_corr``'s entries and ``dr_loop``'s ``DR_SOLVE_RUN`` beat share
       ``dr_solve``'s request port through a multiplexer that gives
       ``dr_corr`` the port whenever it is valid. The loop sends the run
       beat only after ``dr_corr`` has answered, so the two never meet, and
       an assertion checks that.
   * - ``obs_select``, ``obs_select_valid``
     - Registered, because they leave the chip. The settle time of the
       switch covers the extra cycle.
   * - ``hold`` of ``dr_cap``
     - A register beside the status copy, set while the loop phase is 2, 3
       or 4, so it moves in the same cycle as the phase that
       ``ADAPT_STATUS`` reads. An assertion checks that the two agree.

The loop's actuator port goes straight out to the arbiters in ``dr_path``.
We put no register slice on it, because the loop relies on the answer
coming exactly one cycle after acceptance.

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
bank has no cycle to spare during its writes. Writes therefore win, and
reads of ``dr_align`` must not overlap a capture (an assertion checks this).

Software reads never compete for a bank. While ``hold`` is high, ``dr_cap``
refuses every software read it takes and touches no bank. A read taken
while ``hold`` is low goes to its bank in the next cycle. An assertion
checks that ``hold`` is high in every cycle with a capture write or a
``dr_align`` read, in the two cycles before it and in the one after, so the
bank is always free for the read. A refused read still answers three cycles
after it was taken, so answers stay in order and ``sw_ready`` can stay high.
We refuse rather than wait because a read that waited for a free bank could
wait for a whole alignment and correlation, about 90,000 cycles, with the
AXI4-Lite read channel held all that time.

``dr_adapt`` derives ``hold`` from the loop phase, so the margin comes from
the loop's order of work. A capture request is taken no earlier than the
first cycle ``T`` of phase 2, and its first write is issued no earlier than
``T + 3``, while ``hold`` is high from ``T + 1``. At the other end the loop
leaves phase 4 only when it takes the response of ``dr_corr``, which comes
after the last pair that ``dr_align`` read.

Reference power
~~~~~~~~~~~~~~~

The four squares of a pair are 31 bits each, ``(-32768)^2 = 2^30`` being
the largest. Their sum takes two adder levels in one stage and is 33 bits.
The accumulator adds one pair sum per cycle, up to 4,096 of them, so it
needs 45 bits. The mean is the accumulator shifted right by ``L`` (a
four-way mux) and always fits 32 bits. The sum is cleared in the first run
cycle, so pairs of a previous rejected capture that are still in the
pipeline cannot reach it.

The floor is judged per quarter, so we keep a second, 43-bit accumulator
that restarts every ``N / 8`` pairs. Rather than divide each quarter sum, we
shift the floor left by ``L - 2`` when the capture is armed and compare the
quarter sum with it. The sum of a finished quarter is registered first and
compared one cycle later, so no stage holds more than one wide add or
compare. Any quarter below the floor sets a sticky flag, which the response
reads. The flag settles in the same cycle as the mean, so the drain stays
at four cycles.

The response of a complete capture comes a fixed six cycles after ``C``.
When ``D`` is 0 the last reference pair is in ``C`` itself, and it needs
three cycles to reach the accumulator and one more for the mean register.

Size
~~~~

Yosys (``read_slang -D SYNTHESIS``, ``synth -top dr_cap``, ``stat``, with
the macros read from their liberty views) gives the counts below. They are
generic gates before technology mapping, so they compare units with each
other but are not ASAP7 cell counts.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - Item
     - Count
   * - Cells, macros included
     - 9,420
   * - Flops
     - 825
   * - ``fakeram7_2048x39`` macros
     - 8

The four squarers of the power accumulator are about half of it (4,759
cells for the four alone in the same flow). The rest is the tap mux, the
buffer request registers and the sequencer. There is one ``dr_cap`` for all
eight paths, so we kept the exact squares rather than trade them for a
cheaper estimate of the power.

``make area AREA_TOP=dr_cap`` maps the unit to the ASAP7 slow-corner RVT
cells and times it at 2,713 ps before placement. It gives 9,869 cells and
28,195 um2, of which 26,831 um2 are the eight macros, and the worst setup
slack is +821 ps. The tap mux is steered by a one-hot copy of the path,
because in that run each bit of the binary path drove about 570 mux inputs
unbuffered and missed by 170 ps. The full flow (``make synth``) has not been
run on ``dr_cap``.

Verification
~~~~~~~~~~~~

``dr_cap`` has its own bench in ``dv/unit/cap``, which checks every port
in every cycle against ``dr_cap_model`` (test plan, section "Capture bench
checks"). The top-level engine tests check the capture through the loop and
the capture-buffer window.

dr_solve
--------

The solver is one sequencer around one complex floating-point
multiply-accumulate unit (``dr_fp_cmac``) and the shared reciprocal square
root (``dr_rsqrt``). Every step of the algorithm, from the trace to the last
back substitution, is an operation ``c + a * b`` or ``c - a * b`` with either
operand optionally conjugated. The sequencer only chooses where ``a``, ``b``
and ``c`` come from and where the result goes.

The RTL follows that split. ``dr_solve_seq`` holds the state machine and
issues one operation per cycle, encoded as a ``dr_solve_op_t`` from
``dr_solve_pkg`` (operand sources, conjugates, sign, destination, keep
register and both RAM addresses). ``dr_solve_datapath`` reads the operands,
runs the MAC and writes the result back by its tag. ``dr_solve`` itself keeps
only the request intake, the pivot unit and the root that the loop borrows.

.. list-table:: Blocks
   :header-rows: 1
   :widths: 25 75

   * - Block
     - Contents
   * - ``dr_fp_mul``
     - 24 x 24 significand product as four 12 x 12 partial products, then
       normalization and rounding. Four stages.
   * - ``dr_fp_add``
     - Order by magnitude, align with sticky bit, add and count leading
       zeros, normalize and round. Four stages.
   * - ``dr_fp_round``
     - The last stage of both: round to nearest even, pack, flush to zero
       and saturate. The valid of each unit is a ``dr_delay``.
   * - ``dr_fp_cmac``
     - Four ``dr_fp_mul`` for the real products, two ``dr_fp_add`` for the
       complex product and two for the accumulate. Twelve stages, one
       operation per cycle, no stall.
   * - Matrix RAM
     - ``dr_ram_1r1w``, 1,024 x 64 bits, one complex float per entry at
       address ``{row, col}``. Holds ``G``, then ``L`` below the diagonal
       and ``1 / L_jj`` on it.
   * - Accumulator RAM
     - ``dr_ram_1r1w``, 64 x 64 bits, one ``fakeregfile_64x64``
       (``PREFER_MACRO``). Entries 0 to 31 are the
       column accumulators of the factorization, 32 to 63 hold ``b``, which
       becomes ``y`` and then ``dc`` in place.
   * - ``dr_fp_from_int``
     - Signed integer to float in three stages (absolute value, leading
       zeros and shift, rounding to nearest even), with the width and the
       number of lanes as parameters. The solver intake, the gain sequencer
       of ``dr_align`` and the ratio unit of ``dr_loop`` all use it.
   * - ``dr_solve_intake``
     - Drops the imaginary part of a diagonal entry and turns both 32-bit
       mantissas into floats on a two-lane ``dr_fp_from_int``.
   * - ``dr_solve_pivot``
     - Floor test of the pivot and its reciprocal square root through
       ``dr_rsqrt`` (20 cycles).
   * - ``dr_solve_seq``
     - Trace chain, column rounds, substitutions and response beats. It
       counts the operations in flight and drains them between steps.
   * - ``dr_solve_datapath``
     - Operand registers and multiplexers, the MAC, both RAMs, the kept
       scalars (``lambda``, the absolute floor, the last ``1 / sqrt(d)``),
       the run's ``rho`` and ``1 / K``, and the output scaling.

We take the block exponents out when the entries are stored, so the solver
works on the integer mantissas and only the results are scaled by
``2^(vector_exp - matrix_exp)``. The internal numbers then stay within a few
powers of two of ``2^31``, far from both ends of the exponent range.

Operation pipeline
~~~~~~~~~~~~~~~~~~

An operation is chosen in cycle ``t`` and registered, and its RAM read
addresses are applied in ``t + 1``. The read data arrive in ``t + 2``, where
the operand multiplexers pick ``a``, ``b`` and ``c``, and are registered
again before the MAC. The MAC result is written back at the end of
``t + 15``, so a later operation that reads the same accumulator can be
chosen at ``t + 15`` at the earliest. The RTL keeps one cycle of margin and
spaces such operations by ``ROUND_MIN = 16`` cycles. This is the one hazard
the schedule has to respect. The issue register is there for
timing, so that the RAM read addresses leave a flop.

Schedule
~~~~~~~~

We use the left-looking Cholesky order. Column ``j`` needs

``acc_i = A_ij - sum_{k<j} L_ik conj(L_jk)`` for every row ``i >= j``,

and these ``K - j`` dot products are independent. The sequencer runs them
in rounds. Round ``k`` issues one operation per row, reading ``L_ik`` from
the matrix RAM and ``acc_i`` from the accumulator RAM. The first operation
of a round reads ``L_jk``, which is held as the ``b`` operand for the rest
of the round, so a round is ``K - j`` back-to-back cycles. When ``K - j`` is
below ``ROUND_MIN`` the round is padded with idle cycles, which only
happens in the last 15 columns.

Before the rounds, a load round copies column ``j`` of ``G`` into the
accumulators and adds ``lambda`` on the diagonal. After the rounds, the
pipeline drains and the pivot ``acc_j`` is read. It is tested against the
floor, and if it passes it goes to ``dr_rsqrt``. A float pivot
``d = s * 2^(E - 150)`` enters as ``s << 8`` for even ``E`` and ``s << 7``
for odd ``E``, so the input always lies in ``[2^30, 2^32)`` and the
remaining power of two has an even exponent. The square root of that power
is then a shift of the exponent. The scale round writes ``acc_i / L_jj`` as
``acc_i * rsqrt(d)`` into the matrix and ``rsqrt(d)`` onto the diagonal.

Forward substitution is done column by column. Step ``k`` first computes
``y_k = b_k * (1 / L_kk)``, waits for it, and then subtracts ``L_ik y_k``
from every ``b_i`` below in one round. Back substitution runs the same way
from the last row up, with ``conj(L_ki)``, and takes its rows in descending
order so the next row to be finished is the first one updated. The
reciprocal on the diagonal is used a second time here, so neither
substitution divides.

The trace, the mean ``trace / K``, ``lambda`` and the absolute floor are
computed on the same MAC before the first column, as a chain of dependent
operations. For ``K`` that is not a power of two the reciprocal of ``K``
comes from a table of rounded floats that the RTL builds at elaboration.

Cycle count
~~~~~~~~~~~

The count runs from the ``DR_SOLVE_RUN`` handshake to the handshake of the
last response beat, with ``rsp_ready`` held high.

.. list-table:: Measured in the unit test (seed 1)
   :header-rows: 1

   * - K
     - Cycles
     - Budget
   * - 1
     - 148
     -
   * - 4
     - 634
     -
   * - 8
     - 1,535
     -
   * - 32
     - 13,902
     - 60,000

For ``K = 32``, 6,512 cycles issue operations of the factorization and
3,280 are padding in the narrow columns. The rounds of the two
substitutions take 1,232 more. The remaining 2,878 cycles are pipeline
drains (the trace chain, each pivot and each substitution step), the
20-cycle latency of ``dr_rsqrt`` in every column and the response beats,
which take three cycles each.

Numerics
~~~~~~~~

Every operation rounds to nearest even, and the reciprocal square root is
truncated to 24 bits, so it carries up to four units of roundoff. The
factorization and substitutions are backward stable, which gives the
specified bound of ``8 * (K + 2) * u * kappa(A)``. In the unit test the
measured errors for ``K`` of 4 and above stay two orders of magnitude or
more below this bound, also at ``kappa`` near ``10^4``. For ``K = 1`` the
truncated reciprocal square root dominates, and the error has come within a
factor of about four of the bound.

A saturated operation sets a sticky flag that is reported with the
response. We do not stop the solve on overflow because the block exponents
keep the data far from the top of the range, and the flag is enough for
``dr_loop`` to reject the update.

Timing
~~~~~~

``make synth SYNTH_TOP=dr_solve FLOW_F=rtl/adapt/dr_engine.f`` runs the
stock flow to a mapped netlist and times it before placement (see the flow
notes, section "Synthesis and layout"). Every endpoint meets 2,713 ps. The
figures below were taken on the solver before it was split into
``dr_solve_seq`` and ``dr_solve_datapath``, and the flow has not been run
on the split RTL yet.

.. list-table:: dr_solve after synthesis, slow corner, data pins only
   :header-rows: 1

   * - Figure
     - Accumulators in flops
     - Accumulators in ``fakeregfile_64x64``
   * - Cells
     - 76,799
     - 54,568
   * - Area (um2, macros included)
     - 12,710
     - 9,851
   * - Accumulator RAM (um2)
     - 3,144
     - 237
   * - Worst setup slack (ps)
     - +926, from the ``req`` input port into ``dr_solve_intake``
     - +926, the same path
   * - Worst slack inside ``dr_fp_cmac`` (ps)
     - +1,193
     - +1,244

The 18.5 ns path that an earlier quick synthesis reported (no buffering at
all) was the read select of the accumulator RAM in flops, with about 1,600
loads. The flow's mapping buffers that net, and its worst endpoint then has
+2,053 ps, so the path was never real. We moved the accumulators into a
register file anyway, because that takes 2,900 um2 off the solver and
removes the net altogether. The largest part of the solver is now the
reciprocal square root (3,265 um2).

Verification
~~~~~~~~~~~~

``dv/unit/solve`` contains two tests.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - What it checks
   * - ``solve_fp``
     - ``dr_fp_cmac`` bit for bit against a Python model of the format
       built on exact fractions, on 20,000 operations: ordinary values,
       the whole exponent range (overflow and flush to zero), near
       cancellation, zeros with stray fraction bits and wide exponent gaps,
       with all conjugate and subtract combinations.
   * - ``solve_numpy``
     - ``dr_solve`` on random problems written by ``solve_cases.py``
       (``K`` of 1, 4, 5, 8, 16, 31 and 32): well conditioned, near singular,
       rank deficient, indefinite and above a high pivot floor. Entries are
       written in random order with stale values overwritten and upper
       entries ignored. The check compares each solution with
       ``numpy.linalg.solve`` and ``numpy.linalg.lstsq`` against the
       specified bound, the failure flag and column, the beat order, and
       the cycle count against the budget. One case is reset in the middle
       of its solve and then run again, offering its first beat in the
       first cycle after reset. Some cases apply random backpressure on
       both sides.

dr_align
--------

``dr_align`` is a read engine that walks the two capture buffers, an
observation line of the last 12 samples, and four datapaths hung off that
line: eight complex MACs for the correlations, a serial fractional search,
the stream interpolator and a small float sequencer for the gain. One
sequencer runs the phases in order: 18 lag passes, two energy passes, the
fractional search, one gain pass, the gain computation, the response, and then one stream pass
per pass request.

.. list-table:: Blocks
   :header-rows: 1
   :widths: 22 78

   * - Block
     - Contents
   * - ``dr_align``
     - Sequencer, read addresses, read tags, observation line, pair FIFO
       (16 entries) with its credit count
   * - ``dr_align_mac``
     - Eight lanes of ``a * conj(b)``, four 16 x 16 products, one add
       stage and a 45-bit accumulator each
   * - ``dr_align_peak``
     - Holds the eight sums of a pass, walks them in lag order through the
       lag metric, keeps the best lag and the 13 sums around it
   * - ``dr_align_frac``
     - Evaluates the 64 candidates tap by tap, scaling each sum and energy
       step to 16 bits as it is fetched, then the exact metric from 15-bit
       limbs, and compares metric over energy by two float cross products
   * - ``dr_align_taps``
     - The generated 64 x 12 table of 20-bit taps
   * - ``dr_align_interp``
     - 12-tap complex interpolator with 16-bit taps, four stages
   * - ``dr_align_gain``
     - Integer to float on one ``dr_fp_from_int`` lane (the power and the
       two correlation sums in turn), then ``g``, ``|g|`` and ``g_hat`` on
       one ``dr_fp_mul`` and one ``dr_fp_add``, with Newton reciprocal
       square roots seeded from ``dr_rsqrt_seed``
   * - ``dr_align_scale``
     - ``G * y'`` on ``dr_cmul3``, rounding and saturation, five stages

Read engine
~~~~~~~~~~~

Every pass is a run of consecutive reads. The reference address is the
sample index ``n`` and the observation address is ``n`` plus an offset, so
the line holds ``y(n + offset - 11)`` to ``y(n + offset)`` when ``u(n)``
arrives. In a lag pass the offset is the first lag of the pass plus 7 and
lane ``j`` of the MACs takes line entry ``4 + j``. An energy pass is a lag
pass whose lanes take line entry ``4 + j`` on both MAC inputs, so lane
``j`` sums ``|y|^2`` for one lag. In the gain and stream
passes the offset is ``lag + 6`` and the interpolator takes the whole line.
Seven (lag) or eleven (interpolator) reads before the first sample fill
the line. The reads carry a small tag (pass kind, sample, first, last)
through the two cycles of read latency, so the datapaths never look at the
sequencer state.

The stream pass issues a read only while the reads in flight plus the
pairs in the FIFO are fewer than 16. From read to FIFO the pipeline is 12
cycles deep, so 16 credits keep one pair per cycle flowing, and a stall on
``pair_ready`` stops the reads instead of losing data, because capture reads
cannot be held.

Fractional search
~~~~~~~~~~~~~~~~~

The budget allows 25,000 cycles, and filtering the observation for all 64
phases over 4,096 samples would take 262,144 MAC steps per lane. We avoid
that: interpolation is linear, so interpolating the 13 correlation sums
around the peak gives exactly the correlation with the interpolated
observation. The search is then 64 candidates of 12 taps, 768 cycles, and the
correlation window stays at the full 4,096 samples.

The search maximizes ``|R|^2`` divided by the energy of the interpolated
observation in the window, not ``|R|^2`` alone. When the delay moves, the
window edges take in and drop observation samples, and ``|R|`` follows
the energy of those few samples. For a signal as narrow as our four
carriers (80 MHz of the 737.28 MS/s, so the correlation peak is very
broad) that was enough to move the peak of ``|R|`` by up to 10/64 sample
between 1,024-sample captures of one signal. We found it by running the
bit-exact model and float versions of each step on captures of that
signal through a Saleh amplifier. The integer lag, the 12-tap
interpolation and the rounding all matched a float computation with
exact interpolation, which showed the same spread, while the least-squares
criterion (peak of ``|R|^2 / P``) cut the standard deviation from about
2.3/64 to 0.5/64 at 1,024 samples and left it near 0.4/64 at 8,192.

The energy is interpolated like the correlations. Two extra passes give
``p(l)``, the window energy at the lags around the peak, and because every
phase sums to one, only the steps ``p(l) - p(L)`` go through the taps, on a
third 16 x 16 and 16 x 5 pair. That keeps them at 16 bits with plenty of
precision, since the steps are small next to ``p(L)``. The ratio is never
formed. Each candidate is compared with the best one so far by the two
cross products in the solver float, on two ``dr_fp_mul`` after a two-lane
``dr_fp_from_int``, and the seven cycles of those fit between candidates,
which arrive every 12 cycles.

The peak of ``|R|`` is flat, so the search needs precise taps. Rounding a
tap to 16 bits leaves an error that differs from phase to phase and is as
large as the difference between neighbouring candidates near the peak, and
in our NumPy trials it moved the result by more than a step. With 20-bit
taps the search matched a float search. It therefore uses the 20-bit table, split into a
16-bit top and a 4-bit bottom so that each product stays a 16 x 16
multiply, and the stream uses the same table rounded to 16 bits. For the
same reason the lag passes reach from -70 to +73, so the 13 sums around any
peak from -64 to +64 are real correlations.

The interpolator is a least-squares design over ``|w| <= 0.6 pi``, that is
signals within 0.3 of the sample rate around DC, and the generator refuses
a table whose 16-bit stream taps deviate from the ideal delay by more than
-60 dB anywhere in that band. Signals wider than that lose accuracy in the
fraction and add interpolation error to the pairs.

Gain
~~~~

``C`` and ``P`` come from lanes 0 and 1 of the MACs in one more pass
through the interpolator, over the same samples as the stream passes. We
first measured them on the middle half, like the correlations. The phase
of ``g`` then differed from the least-squares phase of the streamed pairs
by about 4e-4 rad on the ``adapt_lstsq`` capture, and the update fitted
that rotation as amplifier error, which cost 0.8 dB against
``numpy.linalg.lstsq``. Solving the bit-exact pairs of the model in
float64 reproduced the hardware's residual within 0.05 dB, while pairs
through the same 12-tap table but with the gain taken over the pair range
came within 0.03 dB of ``numpy.linalg.lstsq``. The interpolator itself is
therefore accurate enough for this signal. The float steps run one after another, each
waiting for its result. This is slow but happens once per alignment. We
first used ``dr_solve_pivot`` for the two reciprocal square roots, but a
``dr_rsqrt`` is about 28,000 cells, far too much for two results per
alignment. Two Newton steps from its seed table on the multiplier and
adder that the gain needs anyway cost 16 more float operations and a
192-entry table.

Cycle counts
~~~~~~~~~~~~

.. list-table:: Measured by ``make test-align_numpy`` (seed 1)
   :header-rows: 1

   * - N
     - Integer lag (cycles)
     - Fraction and gain (cycles)
     - Budget
   * - 8,192
     - 73,855
     - 17,467
     - 75,000 and 25,000
   * - 4,096
     - 36,991
     - 9,260
     -
   * - 1,024
     - 9,343
     - 3,116
     -

The integer lag is counted from the request handshake to the last lag
read, and the rest up to ``rsp_valid``. The lag passes are 18 x 4,103
reads, so the margin to the budget is about 1,100 cycles. Of the
fractional part, 8,206 cycles are the reads of the two energy passes and
8,043 those of the gain pass, and the search and the float steps take the
remaining 1,218.

A stream pass offers its first pair 25 cycles after the pass handshake,
and then one pair per cycle. In the unit test the first transfer came 25
cycles after the handshake with ``pair_ready`` high and up to 27 with
random backpressure. With
8,032 pairs per pass the 35 passes of ``dr_corr`` take about
35 x 8,057 = 282,000 cycles plus its own overhead of about 740, inside its
290,000.

Size
~~~~

The unit has 85 multipliers: 32 in the MACs, 24 in the stream
interpolator, three in ``dr_cmul3``, six in the fractional search (three
16 x 16 and three 16 x 5), six 15 x 15 for the search metric, two for the
lag metric, the four 12 x 12 of the gain's ``dr_fp_mul`` and eight more in
the two of the search. A quick Yosys run (not a
make target, run before the energy passes were added) that reads the unit with ``read_slang`` and maps it with
``synth -flatten`` and ABC to generic two-input gates, without a cell
library, gives 170,491 cells, 11,951 of them flip-flops. About 3,000 of the
flip-flops hold the correlation sums in ``dr_align_peak`` (one pass, the
13-sum history and the window) and 1,040 the pair FIFO. The same run with
``$mul`` cells kept counts the 75 multipliers. That run was made before
the fractional search fetched its sums through one shifter instead of
scaling all 13 at once, which removed 24 of 26 barrel shifters.

The same netlist mapped to the ASAP7 slow-corner RVT cells (``dfflibmap``
and ABC with a 2,713 ps target, no buffering or sizing) and timed in
OpenSTA at 2,713 ps with an ideal clock failed by 23.7 ns, on a 490 ps
logic path into an unbuffered net with 2,340 loads. The largest fanout was
the shared shift of those 26 shifters (2,688 loads on one bit), which the
change above removes, and 17 other nets, apart from the clock, have 300 to
2,340 loads. This run is not a make target, and the design has not been
through the layout flow, which has to buffer these nets and confirm the
timing.

``make area AREA_TOP=dr_align`` gives 166,360 cells and 23,231 um2 with the
same cells. Its worst path misses 2,713 ps by 6,108 ps, on the enable that
clears and loads the 1,196 flops of the correlation history in
``dr_align_peak`` (flow notes, section "Quick area and timing"). The peak
search takes its start from a register one cycle after the request, which
is long before its first sums arrive, so no cycle count changes.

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

Twelve more cases are consecutive 1,024-sample captures of one signal, 0.11
of the sample rate wide like the four carriers, clipped at 7.5 dB,
compressed by a Saleh amplifier (AM/AM and AM/PM) and delayed by a known
amount, at 50 dB SNR. They are checked bit for bit like the others, and the
reported delays must have a standard deviation of at most 1/64 sample and
a span of at most 3/64, with their mean within 1/64 of the true delay.
The limits come from the float least-squares delay, which has a standard
deviation near 0.5/64 and spans 1/64 to 2/64 on such captures. A delay
error of ``delta`` samples costs an NMSE of about ``(2 pi f_rms delta)^2``,
with ``f_rms`` about 0.033 of the sample rate here, so 1/64 alone is about
-50 dB. The old peak of ``|R|`` failed these limits with a standard
deviation of 2.0/64 and a span of 8/64 on the seed-1 captures.

dr_corr
-------

``dr_corr`` is a basis generator (``dr_corr_basis``) feeding sixteen
complex MACs, with a small sequencer that plans the passes and an entry RAM
that keeps every sum at full width until the block exponents are known.

.. list-table:: Blocks
   :header-rows: 1
   :widths: 22 78

   * - Block
     - Contents
   * - ``dr_corr``
     - Request intake and slot map, the sequencer, both pass configuration
       banks and their fill, the entry RAM, the block exponents and the
       read-out with its FIFO and credit count
   * - ``dr_corr_basis``
     - Bin search, power chain, sample and power histories and the 32 slot
       products
   * - ``dr_corr_mac``
     - Operand selection, the sixteen ``dr_cmul3`` MACs and their
       accumulators, the two energy sums, and the hold register that writes
       the sums of a pass into the entry RAM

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

The power select is the widest multiplexer of the unit (240 inputs of 16
bits per slot). Slots are filled branch by branch from power 0, so slot
``t`` never holds a power above ``t``, and slots 0 to 13 only get the
powers they can reach. That removes 105 of the 480 power inputs, and an
assertion checks that no slot asks for more.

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
entry RAM (``dr_ram_1r1w``, 560 x 96 bits for the 528 matrix and 32 vector
entries, ten ``fakeregfile_128x64``) one per cycle, while the next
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

The loop is eight modules, and ``dr_loop`` only connects them and builds the
status. ``dr_loop_visit`` is the sequencer: it visits paths, talks to
``dr_cap``, ``dr_align``, ``dr_corr`` and ``dr_solve``, and raises the
events. ``dr_loop_judge`` keeps the NMSE records, convergence runs and
``G_ref`` of every path, and gives the verdict on each capture.
``dr_loop_paths`` keeps the per-path request flags (identity, software set,
protection trip, gain rescale), the visit timers and the round-robin pick.
``dr_loop_sets`` keeps the slot pointers, structure and committed bank of
every path, and turns a request (housekeeping, accept, rollback, identity,
update) into builds and a load. ``dr_loop_regen`` holds the coefficient RAM
and does all the vector work on its MAC, from set builds to Horner
evaluation. ``dr_loop_writer``, inside ``dr_loop_regen``, rounds the final
Horner sums to LUT codes, queues them and sends the LUT, structure and
commit requests, so it is the only block that talks to the actuators. It
also ends every job. ``dr_loop_ratio``, inside ``dr_loop_judge``, computes
the NMSE and the ``G_ref`` rescale.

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
     - ``dr_ram_1r1w``, 32 x 64 bits in a ``fakeregfile_64x64``, filled
       from the solve beats. In flops, one read-address bit drove over
       2,000 mux inputs.
   * - MAC
     - One ``dr_fp_cmac``, shared by set builds, Horner steps and the scalar
       products of the NMSE and the ``G_ref`` rescale
   * - Reciprocal square root
     - None of its own. ``dr_loop_ratio`` borrows the one of ``dr_solve``
       for ``1 / E_u`` and ``1 / gain``
   * - Integer to float
     - One ``dr_fp_from_int`` lane in ``dr_loop_ratio``, 49 bits wide with
       a zero on top, because the energies are unsigned
   * - LUT converter
     - Two stages in ``dr_loop_writer``: shift to Q2.14 with a rounding
       bit, then round, negate and saturate
   * - Entry FIFO
     - ``dr_fifo`` in ``dr_loop_writer``, 32 entries of branch, bin and
       LUT code, ahead of the actuator requests

Visits and housekeeping
~~~~~~~~~~~~~~~~~~~~~~~

``dr_loop_paths`` forms ``visit_allowed`` for every path from its enables,
the loop enable, ``protect`` and the pending bits of ``dpd_status``. The
round-robin pick at the idle point takes a path that is allowed, due (not
converged, or past its tracking interval) and whose ``TX_GAIN`` on
``path_cfg`` is nonzero. ``dr_adapt`` registers ``path_cfg`` once for the
loop and forms ``gain_change`` from that copy, so the loop sees a new gain
one cycle before the pulse. A cut to zero therefore keeps the path out from
the cycle in which the loop first sees it. The rescale at the next idle
point clears ``G_ref``. When the gain returns, the rescale from a zero old
gain leaves ``G_ref`` as it is, so unless software has written it, the first
accepted capture measures it again.

After the pick, ``dr_loop_visit`` looks at ``visit_allowed`` once more, at
the last solve beat, and drops the update of a path that can no longer be
visited. The gain is not part of ``visit_allowed``, so a capture taken
before a cut still commits its update.

Housekeeping runs in ``dr_loop_sets``. The state ``T_HOUSE`` takes the first
item that applies (identity, structure remap, software set, reload of the
active set), runs its builds and load, and comes back once the load is
committed. With nothing left the request is done and the visit goes on to
the settle step. ``T_HOUSE`` does not look at the enables or at protection,
so clearing the loop enable during a long identity load leaves the visit
running to its solve. A trip meanwhile is met by ``dr_cap``, which rejects
the capture with ``DR_CAP_PROTECT``. Housekeeping ends a visit only through
a refused load, and a bank that software made pending after the pick
refuses the next load at its first request.

The identity and software-set flags in ``dr_loop_paths`` clear when
``T_HOUSE`` takes their item. A path whose adaptation enable falls and rises
again during its identity load is marked again and loads the identity once
more. A ``COEFF_LOAD`` apply is used up by its load even when an enable is
cleared during it. Assertions check that a request to ``dr_loop_sets`` ends
refused only after a refused load and that no visit starts at zero gain.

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
cycles for 32 terms. An enabled branch of order zero still takes one step
with a zero coefficient (144 cycles). Its 128 bins are then written as
zeros, because the committed structure enables the branch and the
actuator's LUT entries are undefined until they are written. The actuator
writer needs two cycles per request (the response comes one cycle after
acceptance), so 1,024 LUT writes take about 2,048 cycles and overlap with
the evaluation. For small orders the writer is the limit.

.. list-table:: Measured by ``make test-loop_unit`` (seed 1), from the last solve beat to the commit response
   :header-rows: 1

   * - Terms
     - Branches
     - Cycles
     - Budget
   * - 6
     - 2
     - 1,199
     -
   * - 32
     - 8
     - 4,800
     - 30,000

Judgement and rescale
~~~~~~~~~~~~~~~~~~~~~

The NMSE needs a ratio. We turn both energies into floats, take
``1 / sqrt(E_u)`` from ``dr_solve_pivot``, square it and multiply by
``E_e`` on the MAC. With the limit product, the judgement takes about 80
cycles. The ``G_ref`` rescale uses the same chain with the two gains. It
runs only at the loop's idle point, where the MAC is free.

A gain commit during a visit leaves the rescale pending in
``dr_loop_paths`` until the idle point, and ``dr_loop_visit`` reads that
flag in two places. At the end of the settle step it ends the visit instead of
arming, and at a capture response it ends the visit instead of retrying or
aligning. Judged against the old ``G_ref``, a capture taken after a 6 dB
cut reads as an NMSE of about -6 dB and rolls back a good set. Rescaling on
the spot and aligning the capture anyway goes wrong when the commit lands
between the end of the capture and its response, because the samples then
belong to the old gain. So we drop the capture and lose one turn of the
path instead. A per-path ``rescaled`` flag, set when the rescale is made and
cleared at the next judgement, makes that judgement treat ``newer`` as
clear, so a commanded gain cut is not counted as a divergence.

``dr_loop_sets`` keeps an identity flag for the last good set beside the
one for the active set. An accept copies the active flag across and a
rollback copies it back, and an assertion checks that the two agree whenever
both pointers name the same slot. Without the second flag a rollback onto
the identity set left the flag clear, and the next capture above the ceiling
reloaded the identity over itself.

The root is the one inside ``dr_solve``, which we borrow through its
``root_*`` ports, so the loop and the solver share one ``dr_rsqrt``. This is
safe because both ratios fall where the solver is idle. The judgement comes
after the ``dr_corr`` response and before ``DR_SOLVE_RUN``, and the rescale
runs at the idle point between visits. ``dr_solve`` marks a borrowed root as
pending so that its result goes back to the loop and never reaches the
factorization, and an assertion checks that no request is taken meanwhile.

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

Timing
~~~~~~

Most of the loop's logic is wide words picked by path, and three changes
keep those selects and enables off single nets of several hundred loads.

``dr_loop_writer`` ends every job with ``job_done`` and, in the same cycle,
with a copy of it for the job's path in ``job_done_path``. The pointers,
flags, structure and bank of a path in ``dr_loop_sets`` are enabled by that
path's copy. With ``job_done`` alone the enable reached about 840 flops on
one net. The job chaining itself still uses ``job_done``.

``dr_loop_visit`` and ``dr_loop_sets`` keep a one-hot copy of their current
path beside the binary one (``current_select``), and every word of the
current path is selected with it. A binary index built mux trees in which
one bit of ``current`` drove over 600 inputs.

``dr_loop_judge`` forms the verdict (diverged, reload, below target,
converged) from the ratio outputs in the cycle that ``measured`` and
``limit`` are taken, and registers it. The judgement step in the next cycle
uses the register, so the float compares no longer sit in front of the
record enables. The records behind the verdict cannot change between the
two cycles, and an assertion compares the register with the verdict formed
again from ``measured`` and ``limit``.

Assertions check that each copy agrees with what it copies.

.. list-table:: ``make area AREA_TOP=dr_loop`` (ASAP7 cells, no buffering)
   :header-rows: 1

   * - RTL
     - Area (um2)
     - Worst slack (ps)
     - Failing endpoints
   * - Before these changes
     - 10,627
     - -2,054
     - 1,228 of 11,312
   * - After
     - 10,580
     - -94
     - 55 of 11,321

The endpoints that still fail are in two units that failed by about as
much before: 54 in ``dr_loop_regen`` at -94 ps (47 at -74 ps before) and one
in ``dr_loop_ratio`` at -60 ps (the same before). The estimate does not
buffer, so the flow's own synthesis of ``dr_loop`` still has to give the
figure that counts. The run was made before ``dr_loop_writer`` was split
out of ``dr_loop_regen`` and has not been repeated since.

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
retries, gain changes during a rejected capture, an accepted capture and a
settle step (each must end the visit and align the next capture with the
rescaled ``G_ref``), a software set with ``COEFF_LOAD``, an identity reload
from the ceiling, a rollback onto the identity set that must not reload it, a
structure change from 6 to 32 terms that remaps both sets, a
protection trip on a converged path with a newer set, a pending bank that
keeps the path out, and a software bank swap that makes the loop reload its
set. Two update loads are then abandoned, one by a refused LUT write and one
by a bank that software made pending just as the load started. We check that
no request follows the refusal or reaches the pending path, that no update is
made, and that the next visit reloads the active set. The last case is a
software set whose values reach 200 (for example 3 + 3r on branch 0), so
every LUT code of branches 0 to 3 saturates at -32,768 or 32,767. At the
end the loop enable is cleared during a visit, and ``obs_select_valid`` must
stay high until the cycle after ``status.busy`` falls. The
assertions in the loop modules check the handshakes, that only the idle bank
is written and that at most one actuator request is outstanding.

``formal/loop/dr_loop.sby`` proves the idle-bank rule on ``dr_loop_regen``
and its ``dr_loop_writer`` with two paths, by bounded model checking to
depth 24. The harness models the actuator banks as specified and lets
software commit a bank, or make one pending, on any path whose lock is low,
in any cycle. The MAC and RAM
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
decodes the address when it accepts the request and works in one of three
ways:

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
       and answers with its data, or with ``SLVERR`` when ``dr_cap`` refuses
       the read. Buffer writes answer ``SLVERR`` at once.

The decode is registered as one-hot selects, one flop per register and
per path, set at the accept and high only in the access cycle. Reads and
writes have separate selects, and the read select of a counter is its clear
flop. Each select drives one word of the read multiplexer (an AND-OR) or
the enables of one register. With a single registered select the decode of
one register group drove about 240 multiplexer inputs unbuffered and missed
timing by 180 ps in ``make area AREA_TOP=dr_adapt_regs``. With the one-hot
selects the same run gives 15,316 cells and 2,186 um2 (from 14,355 and
2,141) and a worst setup slack of +956 ps, on a path from the ``cmd_ready``
input.

The settings are flops that feed ``dr_loop`` directly as ``dr_adapt_cfg_t``.
``dr_loop`` snapshots them when it arms a capture, so they need no shadow.
The snapshot also clamps the ``CAP_LENGTH`` code to 10 to 13, so
``dr_cap``, ``dr_align`` and ``dr_corr`` all work on the same length. The
register itself keeps the code as written.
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
200 buffer reads with a random ``sw_ready`` and a quarter of them refused,
and ``SLVERR`` for holes,
buffer writes, unaligned addresses and the paths a build does not have. It
runs with eight paths (``adapt_regs``) and two (``adapt_regs_p2``). The
same folder holds ``dpd_arb``, which drives ``dr_dpd_arb`` with a streaming
loop, a toggling lock and an actuator that drops ``req_ready`` at random.
Software either waits for each answer, as ``dr_regs`` does, or offers its
next request at once. The bench keeps its own copy of the holding register
and checks the ready in every cycle, the cycles in which the held request is
offered, the refusal in the first locked cycle, the loop's priority and
that every answer reaches its requester in the cycle after the acceptance
or refusal. The traffic mix changes every 400 cycles, with phases without
loop requests, without lock changes and with an actuator that is always
ready.
