=============
Shared blocks
=============

The shared blocks are the small pieces every unit builds on: the reset
synchronizer, the FIFO, the delay line, the one-hot multiplexer, the two RAM
wrappers, the complex multiplier and the reciprocal square root. Their ports
and exact arithmetic are in the interface specification, section Shared
blocks. This page explains how they are built and why.

Reset synchronizer
==================

``dr_reset_sync`` is two flops with an asynchronous clear, fed with a constant
one. Reset reaches the logic at once when ``rst_n`` falls and is released on
the second clock edge after it rises, so every flop of the block leaves reset
in the same cycle. It is the only place where ``rst_n`` meets a flop's data
input.

FIFO and delay line
===================

``dr_fifo`` keeps its words in a flop array with a read and a write pointer and
a level counter. We drive ``out_data`` straight from the array, which saves a
register stage, and we refuse a write when the FIFO is full even if it pops in
the same cycle, so ``in_ready`` never depends on ``out_ready`` and no
combinational path crosses the FIFO. A FIFO of depth 2 or more streams at one
word per cycle. Note that the FIFO takes (and drops) a word offered during
reset, because the level is zero then. Units whose ports must refuse transfers
in reset gate ``in_ready`` themselves.

``dr_delay`` is a plain shift register. Use ``RESET = 1`` only where a stale
value would reach an output, because the reset costs area in every stage.

``dr_onehot_mux`` is an AND-OR multiplexer for a one-hot select. We use it
wherever a select register would otherwise drive a wide binary multiplexer:
the FIFO's read pointer, the block-sum ring of the power meter and the tap
multiplexer of ``dr_cap``. Each select bit then gates one word, so its
fanout is the word width.

RAM wrappers
============

The flow refuses an inferred memory over 4,096 bits, so the wrappers decide
between flops and ASAP7 macros at elaboration. An array of 4,096 bits or less
is a flop array with a registered read, unless the two-port wrapper is built
with ``PREFER_MACRO = 1``. A larger one, or a smaller one that prefers a
macro, is tiled from the macro
that gives the smallest total footprint, counting every macro's LEF area plus
its 2 um placement halo. The halo term matters. Without it sixteen
``fakeram7_256x32`` would beat two ``fakeram7_2048x39`` for a 4096 x 32 buffer,
at eight times the macro count. The known users map as follows:

.. list-table::
   :header-rows: 1

   * - User
     - Array
     - Implementation
   * - Capture buffer bank
     - 4096 x 32, single port
     - Two ``fakeram7_2048x39`` in depth
   * - CFR main-path delay
     - 128 x 64, 1R1W
     - One ``fakeregfile_128x64``
   * - Actuator LUT, one per branch and lane, both banks in a word
     - 128 x 64, 1R1W with write mask
     - One ``fakeregfile_128x64``
   * - Solver accumulators
     - 64 x 64, 1R1W, ``PREFER_MACRO``
     - One ``fakeregfile_64x64``
   * - Small tables
     - 128 x 32
     - Flops

Both wrappers hand a macro build to ``dr_ram_tiles``, which holds the whole
grid. It picks the single-port or the register-file cell from the macro
kind, so the tiling exists once. A single-port tile takes the write address
in a write cycle and the read address otherwise, and the single-port wrapper
never enables both in a cycle.
Tiles are stacked in depth by the upper address bits and placed side by side
in width, with unused data bits tied to zero. Only the addressed row of tiles
is enabled, and the row number is registered with the read so the output mux
follows the macro by one cycle. The single-port macros have no write mask, so
every write replaces the whole word. The register files have one.
``dr_ram_1r1w`` ties it to all ones, and ``dr_ram_1r1w_mask`` passes it on
(``dr_ram_1r1w`` is that wrapper with the mask tied high).

A macro is worth it well below the flop limit. A 64 x 64 array costs about
1,200 um2 of flops plus its read multiplexer, against 229 um2 for a
``fakeregfile_64x64``, and its read select drives every word. We set
``PREFER_MACRO`` where an array sits on a critical path or where its area
matters, and leave small tables in flops, where a macro's halo and placement
cost more than they save.

``rtl/sim`` contains our own behavioural models of the macros, with the
macros' module and pin names. They read the old word when a read and a write
meet on one address, and they are never synthesized.

Complex multiplier
==================

``dr_cmul3`` uses three products instead of four:

::

   k1 = b_re * (a_re + a_im)
   k2 = a_re * (b_im - b_re)
   k3 = a_im * (b_re + b_im)
   p_re = k1 - k3
   p_im = k1 + k2

The pre-additions, the products and the post-additions each take one register
stage, so the latency is 3. The pre-added operands are one bit wider, so a
16 x 16 complex product uses three 17 x 16 multipliers. Every intermediate is
kept at full width, and the result is exact. In simulation an assertion
compares every output with the four-multiplier product of the inputs three
cycles back.

Reciprocal square root
======================

``dr_rsqrt`` returns ``Y``, the largest integer with ``Y^2 * P' <= 2^76``,
where ``P'`` is the input shifted left by whole bit pairs into
``[2^30, 2^32)``. It has no divider. A seed table gives about eight good bits,
two Newton steps bring the estimate within one of ``Y``, and a last step makes
it exact by testing the neighbours of the estimate.

The pipeline is 20 stages long, at most one 16 x 16 product or two additions
per stage:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stages
     - Work
   * - 1 and 2
     - Count the leading zero bit pairs (``s``), shift ``P`` into ``P'``
   * - 3
     - Seed ``y0 = round(2^15 / sqrt(i + 0.5))`` from the top 8 bits ``i`` of
       ``P'``, a 192-entry table written by ``scripts/gen_rsqrt_seed.py``
   * - 4 to 8
     - First Newton step on the top 16 bits of ``P'``, giving a 16-bit ``y1``
       at a scale of ``Y / 2^7``
   * - 9 to 14
     - Second Newton step as a correction, ``y1 * (2^62 - P' * y1^2)`` scaled,
       with ``P' * y1^2`` formed exactly from four 16 x 16 products, giving
       the estimate ``E``
   * - 15 to 19
     - ``Q = E * P'`` and ``E^2 * P'`` modulo ``2^64`` from 16-bit pieces, and
       the offsets ``2dQ + d^2 P'`` for ``d`` from -2 to 2
   * - 20
     - ``Y = E + d`` for the largest ``d`` with ``E^2 P' + 2dQ + d^2 P' <= 2^76``

The last step works modulo ``2^64`` because ``2^76 - E^2 P'`` is far below
``2^63`` in magnitude once ``E`` is within a few units of ``Y``. An assertion
checks that the answer lies inside the tested window, and two more check that
the Newton intermediates stay in the ranges the truncations assume. The unit
test runs with these assertions on, so an estimate that strays outside the
window fails it even where the final result happens to be right.

The block is not small. Synthesized alone for ASAP7 at the slow corner
(``make synth SYNTH_TOP=dr_rsqrt FLOW_F=rtl/common/common.f``) it comes to
about 28,000 cells and 3,730 um2, of which about 2,000 are flops. A unit that
needs roots at a low rate should share one instance rather than place several.

Tests
=====

The unit tests are in ``dv/unit/common`` and check every block against an
expectation computed independently in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - What it checks
   * - ``common_rsqrt``
     - 20,685 inputs (zero, all ones, every power of four and its neighbours,
       every seed-table boundary and random inputs of every size) against a
       bit-by-bit search in 128-bit arithmetic, the latency, the tag, and a
       reset in mid-traffic
   * - ``common_cmul3``
     - 20,000 products at 16 x 16 and 18 x 12 bits with the extreme values
       frequent, against 64-bit products
   * - ``common_fifo``
     - Depths 1, 3 and 4 under random valid and ready, filling and draining,
       a reset in mid-traffic and traffic right after it, against a queue
   * - ``common_ram``
     - Both wrappers in flop and macro builds, tiled in depth and width, reads
       against a word map, including reads of a word written in the same cycle
   * - ``common_delay``
     - Delays of 0, 1 and 5 with and without reset, and the reset synchronizer
       under random reset pulses, some shorter than a cycle
