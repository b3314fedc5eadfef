Downconverter design
====================

``dr_ddc`` is the DUC run backwards. Every carrier has its own NCO and mixer
at the composite rate, and then shares one x3 engine and one half-band engine
with the others. Both engines run fixed 12-cycle tables in which each carrier
index owns its slots, so a carrier can be enabled, disabled or re-rated
without moving a single bit of its neighbours. The bit-exact behaviour is in
the interface document, section "Downconverter (dr_ddc)". This page explains
how the RTL gets there.

.. code-block:: text

   in --> dr_cmul3 x 8 --> dr_ddc_x3 --> dr_ddc_halfband --> dr_ddc_out[c] --> m_axis[c]
          (Q+jI)(C+jS)    3 units,      3 units, 12 pass    gain, sat16,
          round, sat22    2 out per     lines (even, odd)   queue of 9
              ^           3 cycles
   dr_duc_nco-+

Files
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``dr_ddc.sv``
     - Schedule counter, starts and stops, clear timing, NCO, mixers,
       sideband delay line and the per-carrier output stages
   * - ``dr_ddc_x3.sv``
     - The x3 engine with its per-carrier histories
   * - ``dr_ddc_halfband.sv``
     - The half-band engine, its pass lines and the per-carrier output
       register of the last pass
   * - ``dr_ddc_out.sv``
     - One carrier: gain, rounding, queue, drain and the stream master
   * - ``dr_ddc_schedule_check.sv``
     - Simulation checks of the engine schedules, one op per carrier and
       cycle in both engines and two per three cycles in the x3 engine
   * - ``dr_ddc_pkg.sv``
     - Widths, the x3 unit table and the even-line masks

The NCO (``dr_duc_nco``), the coefficient tables (``dr_duc_tables_pkg``) and
the half-band op table (``dr_duc_pkg::build_unit_table``) are the DUC's own.
``rtl/rx/dr_ddc.f`` lists only the files above, so a build also needs
``rtl/common/common.f`` and the DUC files.

The schedule
------------

We describe everything in the *local slot* ``l = s - d (mod 12)`` of a
carrier, where ``d`` is the DUC's carrier offset (3, 4, 5 and 7). Every
carrier then runs the same program, shifted by its offset, which is why the
latency does not depend on the carrier index.

.. list-table:: One carrier's program
   :header-rows: 1

   * - Local slot
     - Work
   * - ``l = 1 (mod 3)``
     - x3 output whose newest sample is lane 0 of the mixer register
   * - ``l = 2 (mod 3)``
     - x3 output whose newest sample is lane 1, and the pass 1 op
   * - ``l = 1 (mod 6)``
     - Pass 2 op
   * - ``l = 0``
     - Pass 3 op

Both engines have a five-stage pipeline: tap select, symmetric pre-add,
multiply, and two adder-tree stages of two levels each. A result is written
at the end of the fifth stage and can be read by the next op one cycle
later. The pass 1 op at ``l = 2`` therefore finds the x3 output issued six
cycles earlier as its newest input. Pass 2 and pass 3 wait two and five
cycles for their newest inputs, because their slots are the DUC's.

The x3 engine needs eight outputs per three cycles on three units. The unit
table (``build_x3_table``) fills units in carrier order and comes out as
3, 2 and 3 outputs in the three phases. A unit's tap select is a small
multiplexer, because each unit sees at most three (carrier, lane) cases.

Half-band lines
---------------

A decimating half-band needs the even inputs ``w[2k-2j]`` for its 24
products and one odd input ``w[2k-23]`` for the centre tap. We keep two
shift registers per carrier and pass: an even line of 24 and an odd line of
12, and a write goes to one or the other. The write that an op takes as its
newest input is even. For pass 1 that is the second x3 output of the pair.
For passes 2 and 3 it is the result of the previous pass's op at ``l = 5
(mod 6)`` and ``l = 1``, which ``even_masks`` marks. Compared with one
47-entry history this saves 11 entries per line.

The centre tap is ``2^15``, so it is added as a shift, together with the
rounding half (``(w + 1) << 15``), in the multiply stage.

Clearing at a start
-------------------

Histories and lines are not reset. A start in cycle ``E`` clears all of the
carrier's histories and lines at ``E + 5``, which is the cycle in which the
mixer register holds the samples of ``E - 1``. So the first sample that
survives is ``x(2E)``, as the specification states. The engines still hold
five cycles of work that read the old contents, and their results are
written as zeros in cycles ``E + 6`` to ``E + 10`` (the ``quiet`` window).
Every such result has its newest input before ``2E``, so the model's value
for it is zero as well, and the run is exact from its first sample.

Which decimated samples are offered is decided at the write cycle by the
age of the run. A sample is offered when the run is at least ``D - 2``
cycles old, which is the same as a reference cycle at or after ``E``. After a
rate change the age starts again, so the old rate's last results, still in
the pipeline, are never offered.

Output stage
------------

The gain multiply and the round and clip take two cycles after the last
pass's output register. The queue is a ``dr_fifo`` of 8 with the output
register in front, which holds the presented beat. Keeping the beat out of
the FIFO is what lets a stop drain the FIFO one entry per cycle (a
``fifo_drop`` pulse each) while the beat stays on the bus as AXI4-Stream
requires. A drain is over within 8 cycles, well before the first sample of a
new run arrives 20 or more cycles after the start, and an assertion checks
that the two never meet.

The window and frame-start flags come from one delay line of the input
sideband, tapped at ``D - 2`` for the carrier's rate, and the frame-start
flag waits in a pending bit when its sample is dropped.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Rate
     - Newest input to last op
     - Last op to write
     - ``D``
   * - 122.88 MS/s
     - 12
     - 8
     - 22
   * - 61.44 MS/s
     - 20
     - 8
     - 30
   * - 30.72 MS/s
     - 31
     - 8
     - 41

The first column is six cycles of mixer (two to meet the table lookup,
three of ``dr_cmul3`` and the round) and six of x3 engine, plus the waits of
passes 2 and 3. The second is the five engine stages, the output register,
the gain and the round. ``D`` adds two cycles through the queue.

Area and timing
---------------

``dr_ddc`` has 170 multipliers: 24 in the mixers (22 x 17 at most), 66 in the
x3 engine and 72 in the half-band engine (23 x 16) and 8 for the gains
(22 x 17). The widest multiplier exceeds 16 x 16 by six bits, which we leave
in one stage because the tree depth grows by one level only. Storage is
about 45,000 flops, of which the half-band lines are 19,000 and the engine
pipelines about 17,000. The mixer samples keep the ADC's LSB and the 22-bit
range, so a compensated full-scale sample never clips, and the x3 shift of 17
gives the chain a DC gain of 0.75, which the carrier gain takes back.

Verification
------------

The unit bench ``dv/unit/ddc`` steps the transaction-level model in every
cycle and compares every beat, ``tuser``, drop and saturation pulse and the
NCO phases. ``ddc_random`` commits enables, re-rates and disables in
mid-traffic with random ``tready`` and some samples at the 22-bit limits,
``ddc_held`` disables and re-rates carriers whose beat is held, and
``ddc_reset`` resets the block in mid-traffic and commits in the first cycle
after it. The NumPy measurement of the chain is ``make test-rx_numpy``.
