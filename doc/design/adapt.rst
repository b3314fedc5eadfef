Adaptation engine design
========================

This page describes how the adaptation engine is built. The behaviour seen
at its ports is specified in the interface document, section "Adaptation
engine". ``dr_corr`` and ``dr_solve`` exist so far. ``dr_cap``,
``dr_align`` and ``dr_loop`` are not built yet.

dr_solve
--------

The solver is one sequencer around one complex floating-point
multiply-accumulate unit (``dr_fp_cmac``) and the shared reciprocal square
root (``dr_rsqrt``). Every step of the algorithm, from the trace to the last
back substitution, is an operation ``c + a * b`` or ``c - a * b`` with either
operand optionally conjugated. The sequencer only chooses where ``a``, ``b``
and ``c`` come from and where the result goes.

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
   * - ``dr_solve_intake``
     - Three stages turn each 32-bit mantissa into a float (absolute value,
       leading zeros and shift, rounding).
   * - ``dr_solve_pivot``
     - Floor test of the pivot and its reciprocal square root through
       ``dr_rsqrt`` (20 cycles).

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

We checked the float units with a quick synthesis (Yosys and ABC on the
ASAP7 slow-corner RVT cells, no placement, no buffering) and OpenSTA at
2,713 ps. The worst register-to-register path is 1,963 ps in ``dr_fp_add``
and 1,640 ps in ``dr_fp_mul``. The same run on all of ``dr_solve`` reports a
path of 18.5 ns, but nearly all of it is one unbuffered net with a fanout of
about 1,600, the read select of the 64-word accumulator RAM, which is built
from flops. The logic on that path is a few gates and the read multiplexer,
and the layout flow is expected to buffer the net. This has to be confirmed
by a real synthesis and layout, which has not been run for these units.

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

Correlation and solve together
------------------------------

``corr_solve_lstsq`` connects ``dr_corr`` to ``dr_solve`` as ``dr_loop``
will, with the testbench sending the run beat (``rho = 10^-6``) once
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
