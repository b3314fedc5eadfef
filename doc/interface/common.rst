Shared blocks
-------------

The shared blocks are used inside the units and have no ports of their own at
the top level. Every block is clocked on ``clk`` and reset by the active-low
asynchronous ``rst_n``. Control state is reset, datapath registers are not, so
a result is only meaningful when its valid (or the caller's own valid, for the
blocks without one) says so.

dr_reset_sync
~~~~~~~~~~~~~

A two-flop synchronizer. ``rst_n_sync`` falls asynchronously with ``rst_n``
and rises on the second rising edge of ``clk`` after ``rst_n`` rises.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``rst_n_sync``
     - out
     - 1
     - Reset for the logic, asserted with ``rst_n``, released after two edges

dr_fifo
~~~~~~~

``dr_fifo #(type T, int unsigned DEPTH)`` is a first-in first-out queue in
flops with a valid/ready handshake on both sides. A word moves when valid and
ready are both high at a rising edge. ``out_data`` is driven from the storage
array, so a word written at an edge can be read from the next cycle on. A full
FIFO takes no input, even in a cycle that pops, so ``in_ready`` depends only on
the FIFO's own state and never on ``out_ready``. The FIFO sustains one transfer
per cycle on each side whenever ``DEPTH`` is 2 or more.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``in_valid``, ``in_ready``, ``in_data``
     - in, out, in
     - 1, 1, ``T``
     - Write side. ``in_ready`` is high while fewer than ``DEPTH`` words are held
   * - ``out_valid``, ``out_ready``, ``out_data``
     - out, in, out
     - 1, 1, ``T``
     - Read side. ``out_valid`` is high while at least one word is held

Reset empties the FIFO, so ``out_valid`` is low during reset. Note that
``in_ready`` is high during reset and a word offered then is dropped. A unit
whose port must refuse transfers in reset gates ``in_ready`` with its own
reset state. The assertions require the writer to hold ``in_valid`` and
``in_data`` steady while ``in_ready`` is low, and check the same for the read
side.

dr_delay
~~~~~~~~

``dr_delay #(type T, int unsigned DEPTH, bit RESET)`` delays ``in_data`` by
exactly ``DEPTH`` cycles in flops. ``DEPTH = 0`` is a wire. With ``RESET = 1``
every stage is cleared by reset, so ``out_data`` is zero until the first input
after reset has travelled through.

dr_onehot_mux
~~~~~~~~~~~~~

``dr_onehot_mux #(int unsigned WIDTH, int unsigned COUNT)`` is a
combinational multiplexer. ``out_data`` is the OR over ``k`` of
``in_data[k]`` wherever ``select[k]`` is 1, so a one-hot select picks one
word and an all-zero select gives zero. ``select`` is ``COUNT`` bits wide,
``in_data`` holds ``COUNT`` words of ``WIDTH`` bits and ``out_data`` one.

dr_ram_1rw, dr_ram_1r1w and dr_ram_1r1w_mask
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dr_ram_1rw #(DEPTH, WIDTH)`` is a single-port RAM and
``dr_ram_1r1w #(DEPTH, WIDTH, PREFER_MACRO)`` has one write port and one read
port. ``dr_ram_1r1w_mask`` has the same parameters and ports as
``dr_ram_1r1w`` plus a write mask. All of them have one cycle of read
latency. Address widths are ``$clog2(DEPTH)`` (at least 1). ``PREFER_MACRO``
(0 by default) changes only the implementation, as described in the design
document, section "RAM wrappers".

.. list-table::
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``en``, ``we``, ``addr``, ``wdata``
     - in
     - 1, 1, A, ``WIDTH``
     - ``dr_ram_1rw`` access. ``en`` with ``we`` writes, ``en`` without ``we`` reads
   * - ``rdata``
     - out
     - ``WIDTH``
     - ``dr_ram_1rw`` read data, valid in the cycle after a read
   * - ``wr_en``, ``wr_addr``, ``wr_data``
     - in
     - 1, A, ``WIDTH``
     - ``dr_ram_1r1w`` write port
   * - ``wr_mask``
     - in
     - ``WIDTH``
     - ``dr_ram_1r1w_mask`` only. A write changes exactly the bits whose mask
       bit is 1 and keeps the others
   * - ``rd_en``, ``rd_addr``
     - in
     - 1, A
     - ``dr_ram_1r1w`` read port
   * - ``rd_data``
     - out
     - ``WIDTH``
     - ``dr_ram_1r1w`` read data, valid in the cycle after a read

The read data is defined only in the cycle after a read. At other times it can
change, for example after a write to the single-port RAM. A read of
``dr_ram_1r1w`` in the cycle of a write to the same address returns the old
word, and the same holds for ``dr_ram_1r1w_mask``. Contents are not reset.
Addresses at or above ``DEPTH`` are illegal and the assertions flag them.

dr_ram_2r1w
~~~~~~~~~~~

``dr_ram_2r1w #(DEPTH, WIDTH)`` has the write port of ``dr_ram_1r1w`` and two
read ports, with ``rd_en``, ``rd_addr`` and ``rd_data`` as two-element packed
arrays that follow the same rules. The macros have one read port, so this
wrapper is always flops and takes arrays of at most 4,096 bits.

dr_cmul3
~~~~~~~~

``dr_cmul3 #(A_W, B_W)`` multiplies two signed complex numbers with three real
multipliers. The result is exact at full precision, with ``P_W = A_W + B_W + 1``
bits per part, and appears exactly 3 cycles after the operands. There is no
valid, so the caller delays its own qualifier by 3 cycles.

::

   p_re = a_re * b_re - a_im * b_im
   p_im = a_re * b_im + a_im * b_re

dr_rsqrt
~~~~~~~~

``dr_rsqrt #(type tag_t)`` computes a reciprocal square root for one input per
cycle. The result and ``in_tag`` leave exactly 20 cycles after the input, with
``out_valid`` following ``in_valid``. Reset clears the valid pipeline, so an
input in flight during reset is lost.

.. list-table::
   :header-rows: 1
   :widths: 20 8 8 64

   * - Port
     - Dir
     - Width
     - Description
   * - ``in_valid``, ``in_power``, ``in_tag``
     - in
     - 1, 32, ``tag_t``
     - Input ``P``, unsigned
   * - ``out_valid``, ``out_tag``
     - out
     - 1, ``tag_t``
     - Result valid and the tag given with its input
   * - ``out_y``
     - out
     - 24
     - Mantissa ``Y``, from ``2^22`` to ``2^23``
   * - ``out_shift``
     - out
     - 4
     - Normalization shift ``s``, 0 to 15
   * - ``out_zero``
     - out
     - 1
     - ``P`` was zero

For ``P > 0``, ``s`` is the number of whole leading-zero bit pairs of ``P``, so
that ``P' = P * 4^s`` lies in ``[2^30, 2^32)``. ``Y`` is the largest integer
with ``Y^2 * P' <= 2^76``. Then ``1/sqrt(P) = Y * 2^s * 2^-38``, truncated. For
``P = 0`` the outputs are ``Y = 2^23``, ``s = 0`` and ``out_zero = 1``.

For example ``P = 2^30`` gives ``s = 0`` and ``Y = 2^23``, which is
``2^-15 = 1/sqrt(2^30)``. ``P = 1`` gives ``s = 15``, ``P' = 2^30`` and the same
``Y``, so ``1/sqrt(1) = 2^23 * 2^15 * 2^-38 = 1``.
