=========================
Darter-DFE interface
=========================

Darter-DFE is one synchronous block on a single 368.64 MHz clock. Eight
transmit paths each turn up to four carrier streams into a 737.28 MS/s
composite, reduce its crest factor, predistort it and gate it to the DAC at
two samples per cycle. This document specifies what is seen at the ports and
registers, with the bit-exact arithmetic of every stage, so that the block
can be verified from it alone. The unit sections it includes give the
arithmetic of each stage.

Top-level ports
===============

The top module is ``dr_dfe``. Its only parameter is ``CFG`` of type
``dr_cfg_t`` from ``dr_pkg``, whose default ``DR_CFG_DEFAULT`` is the
product. Port widths below use ``P = CFG.paths`` and ``C = CFG.carriers``.

``CFG.rx_chains`` is 1 in the product, which builds a receive chain on every
path. With 0 the block is transmit only: the receive ports stay in place,
``rx_atten``, ``m_axis_rx_tvalid``, ``m_axis_rx_tdata`` and
``m_axis_rx_tuser`` are tied to zero, the ADC inputs are ignored and the
receive registers read zero.

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 368.64 MHz, the only clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous assert, released through ``dr_reset_sync``
   * - ``frame_strobe``
     - in
     - 1
     - One-cycle pulse at each radio frame boundary, registered once at the
       port (TDD timer, section "Frame time")
   * - ``s_axil_awvalid``, ``s_axil_awready``, ``s_axil_awaddr``
     - in, out, in
     - 1, 1, 18
     - AXI4-Lite write address (``awprot`` is not used)
   * - ``s_axil_wvalid``, ``s_axil_wready``, ``s_axil_wdata``, ``s_axil_wstrb``
     - in, out, in, in
     - 1, 1, 32, 4
     - AXI4-Lite write data
   * - ``s_axil_bvalid``, ``s_axil_bready``, ``s_axil_bresp``
     - out, in, out
     - 1, 1, 2
     - AXI4-Lite write response
   * - ``s_axil_arvalid``, ``s_axil_arready``, ``s_axil_araddr``
     - in, out, in
     - 1, 1, 18
     - AXI4-Lite read address
   * - ``s_axil_rvalid``, ``s_axil_rready``, ``s_axil_rdata``, ``s_axil_rresp``
     - out, in, out, out
     - 1, 1, 32, 2
     - AXI4-Lite read data
   * - ``irq``
     - out
     - 1
     - Level, OR of the enabled interrupt status bits, one cycle after the
       status and enable bits it combines
   * - ``s_axis_car_tvalid``, ``s_axis_car_tready``
     - in, out
     - ``[P-1:0][C-1:0]``
     - One AXI4-Stream per carrier per path
   * - ``s_axis_car_tdata``
     - in
     - ``[P-1:0][C-1:0][31:0]``
     - I in bits 15:0, Q in bits 31:16
   * - ``dac_data``
     - out
     - ``[P-1:0][1:0][31:0]``
     - Two samples per cycle, lane 0 is the earlier one, I in bits 15:0
   * - ``dac_valid``
     - out
     - ``[P-1:0]``
     - High in every cycle once the path is out of reset
   * - ``obs_select``, ``obs_select_valid``
     - out
     - 3, 1
     - Observation switch position and its valid level. For a pair capture
       it names the even path of the pair
   * - ``obs_data``
     - in
     - ``[1:0][31:0]``
     - Observation receiver 0, two samples per cycle, I in bits 15:0. It
       returns band A in a pair capture
   * - ``obs_valid``, ``obs_overrange``
     - in
     - 1, 1
     - Sample valid, and overrange covering both samples of the cycle
   * - ``obs1_data``
     - in
     - ``[1:0][31:0]``
     - Observation receiver 1, same format as ``obs_data``. It returns band
       B in a pair capture and is not used otherwise
   * - ``obs1_valid``, ``obs1_overrange``
     - in
     - 1, 1
     - As ``obs_valid`` and ``obs_overrange``, for receiver 1
   * - ``adc_data``
     - in
     - ``[P-1:0][1:0][31:0]``
     - Receive ADC of each path, two samples per cycle, lane 0 is the
       earlier one, I in bits 15:0
   * - ``adc_valid``, ``adc_overrange``
     - in
     - ``[P-1:0]``, ``[P-1:0]``
     - Sample valid of each path, and overrange covering both samples of
       the cycle
   * - ``rx_atten``
     - out
     - ``[P-1:0][5:0]``
     - Receive attenuator code of each path in steps of 0.5 dB, from a flop
   * - ``m_axis_rx_tvalid``, ``m_axis_rx_tready``
     - out, in
     - ``[P-1:0][C-1:0]``
     - One AXI4-Stream master per receive carrier per path
   * - ``m_axis_rx_tdata``
     - out
     - ``[P-1:0][C-1:0][31:0]``
     - I in bits 15:0, Q in bits 31:16
   * - ``m_axis_rx_tuser``
     - out
     - ``[P-1:0][C-1:0][1:0]``
     - Bit 0 receive-window flag, bit 1 frame-start flag

Reset
=====

There is one clock domain, so a reset resets the whole block. ``rst_n`` is
asserted asynchronously and released through a two-flop synchronizer. While
``rst_n`` is low, and until the third rising edge of ``clk`` at which
``rst_n`` is sampled high, every ``tready``,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready`` and every
``dac_valid`` is low, ``s_axil_bvalid`` and ``s_axil_rvalid`` are low and
``irq`` is low. A transfer offered in the first cycle in which the ready
signals are high is accepted normally. The register of ``frame_strobe``
samples the port from that same third edge on, so a strobe sampled high at
an earlier edge is never seen.

Reset clears every configuration register, shadow and active, to the values
given in the register tables. Every counter, status bit and interrupt bit
reads zero. Both actuator banks of every path are invalid, so the actuator
is in bypass. Every CFR pulse bank is invalid, so both stages pass the
delayed signal. The TDD timer is unsynchronized and every window is closed,
so every DAC output is zero until a commit opens a window.

Samples
=======

Every sample is signed 16-bit I and Q with full scale at plus or minus 1, so
code ``k`` stands for ``k / 32768``. Power values are ``|x|^2 = I^2 + Q^2``,
an unsigned 32-bit code in units of ``2^-30``. Gains are unsigned 16-bit
codes in units of ``2^-14``, so ``0x4000`` is unity and the largest gain is
just below 4.

Rounding is round half up (add half an LSB, then shift right arithmetically)
and saturation clips to ``[-32768, 32767]`` unless a unit section says
otherwise.

Inside a path the stages hand each other a ``dr_pair_t`` every cycle: two
``dr_iq_t`` lanes and one ``dr_side_t`` sideband for the cycle. There is no
valid signal and no backpressure after the carrier FIFOs.

Sideband
--------

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Field
     - Width
     - Meaning
   * - ``window``
     - 1
     - The cycle is inside a TX window of this path
   * - ``window_seq``
     - 1
     - Toggles on the first cycle of every window and holds until the next
   * - ``epoch``
     - 1
     - Configuration epoch, toggles on the first cycle computed with a newly
       applied commit
   * - ``ramp``
     - 2
     - ``DR_RAMP_UP`` in the first ramp cycles of a window,
       ``DR_RAMP_DOWN`` in the last ramp cycles, otherwise ``DR_RAMP_NONE``
   * - ``ramp_log2``
     - 4
     - The ramp length of the table that made this window, ``R = 2^ramp_log2``
       samples, 0 for no ramp
   * - ``ramp_step``
     - 7
     - Cycle index inside the current ramp, 0 to ``R/2 - 1``

Path latency
============

The path latency is fixed, identical for every path and independent of every
run-time setting. A bypassed stage keeps its delay. The budget is fixed in
``dr_pkg`` and each unit pads to it exactly. Inside the CFR unit the clipper
needs more than its eight cycles, so the two stages give up part of their
delay to it. Only the CFR total is visible, and the CFR section gives the
split.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - CFR, two stages and the clipper (``2 * DR_LAT_CFR_STAGE + DR_LAT_CLIP``)
     - 264
   * - Actuator (``DR_LAT_DPD``)
     - 24
   * - Output stage (``DR_LAT_TXOUT``)
     - 8
   * - DUC output to DAC (``DR_LAT_DUC_TO_DAC``)
     - 296

A pair that leaves the DUC in cycle ``t`` reaches ``dac_data`` in cycle
``t + 296``. The latency from a carrier handshake to the DAC is given in the
DUC section.

Configuration and commit
========================

Configuration registers are shadowed. Software writes the shadows, then sets
``CTRL.COMMIT_ARM``. The TDD timer predicts each frame boundary from the last
strobe and the active frame length. The commit is decided once, in the cycle
at which the timer's look-ahead count reaches the next frame boundary, which
is 555 cycles before the predicted strobe (see the TDD section):

* If the commit is armed and every pulse build of every path has finished,
  the commit is taken. From this cycle on the window table of the commit
  makes the window flags, and shadow writes are held (their write response
  is delayed) until the commit has been applied. In the cycle after the
  predicted strobe every shadow copies to the active set, the epoch toggles
  and ``COMMIT_ARM`` clears.
* Otherwise an armed commit is deferred whole, the window table included, and
  ``EVENT_STATUS.COMMIT_DEFERRED`` is set. It is decided again at the next
  boundary.

A build starts on the ``COMMIT_ARM`` write that arms the commit and on every
``CAR_CFG`` or ``CAR_NCO`` write while it is armed. The decision sees the
builders through registers, and it counts a build as busy from the cycle
after its write until two cycles after the builder has finished. A build
that does not wait takes 551 cycles, so an arm or a carrier write that takes
effect in any cycle from 554 cycles before the decision cycle up to the
cycle before it defers the commit. One that takes effect 555 or more cycles
before the decision lets it through, unless another build is still busy. A
taken commit therefore always finds a valid pulse built from its own carrier
settings, and the pulse is switched in with the new epoch. The exact rule is
in the TDD section.

A commit armed in or after the decision cycle of a frame waits for the next
one.
While the timer is unsynchronized (after reset, until the first strobe) an
armed commit is applied whole in the second cycle after the first strobe,
and the windows of its table open from the following frame on.

The details of the timer, the strobe check and the pulse builds are in the
TDD and CFR sections.

Unit sections
=============

.. include:: interface/common.rst
.. include:: interface/registers.rst
.. include:: interface/tdd.rst
.. include:: interface/duc.rst
.. include:: interface/cfr.rst
.. include:: interface/dpd.rst
.. include:: interface/txout.rst
.. include:: interface/adapt.rst
.. include:: interface/pair.rst
.. include:: interface/rx.rst
.. include:: interface/orders.rst
