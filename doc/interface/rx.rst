Receive chain
=============

Every path has a receive chain, ``dr_rx_path``, when ``CFG.rx_chains`` is 1.
It takes the path's ADC at two complex samples per cycle, sets the ADC
attenuator, compensates the attenuation digitally and delivers up to four
carriers as AXI4-Stream masters at 30.72, 61.44 or 122.88 MS/s. It shares
only the clock, the TDD timer and the register file with the transmit side.

.. code-block:: text

   adc_data --> dr_rx_agc --------------> dr_ddc --> m_axis_rx x4
   adc_valid    block meter, attack,      NCOs, mixers, x3 and half-band
   adc_overrange release, compensation    decimators, gain, FIFOs
                   |
                   +--> rx_atten

Receive settings
----------------

Each path has one ``dr_rx_cfg_t`` of receive settings, written through its
receive register page, shadowed and committed with the rest of the
configuration. The committed settings of a path take effect at that path's
receive switch point, which the TDD timer marks (see "Receive window and
switch point" below), together with the committed window table.

.. list-table:: ``dr_rx_cfg_t``
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Meaning
   * - ``enable``
     - The path's receive chain runs. While it is low every carrier is
       disabled and the attenuator code is held
   * - ``timing``
     - ``dr_rx_timing_t``: ``continuous``, ``guard_tx_rx``,
       ``guard_rx_tx`` and the signed ``offset`` from DAC time to ADC time
   * - ``ddc``
     - ``dr_ddc_cfg_t``, the same fields as the DUC's carrier settings
       (``enable``, ``rate``, ``gain`` and ``nco_step`` per carrier, and the
       NCO phase load from another path)
   * - ``agc``
     - ``dr_agc_cfg_t``, see "Receive gain control"

Unit interfaces
---------------

.. list-table:: ``dr_rx_path`` ports
   :header-rows: 1
   :widths: 24 6 30 40

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and active-low asynchronous reset
   * - ``cfg``
     - in
     - ``dr_rx_cfg_t``
     - The committed receive settings of the path, stable in every cycle in
       which ``rx_switch`` is high
   * - ``rx_switch``
     - in
     - logic
     - The path's receive switch point, where ``cfg`` becomes active
   * - ``side``
     - in
     - ``dr_rx_side_t``
     - Receive sideband of the ADC pair of the same cycle
   * - ``adc_data``
     - in
     - ``[1:0]`` ``dr_iq_t``
     - Two ADC samples, lane 0 is the earlier one
   * - ``adc_valid``, ``adc_overrange``
     - in
     - logic
     - As at the top-level ports
   * - ``rx_atten``
     - out
     - ``[5:0]``
     - Attenuator code, from a flop
   * - ``nco_sync_phase``, ``nco_phase``
     - in, out
     - ``[3:0][31:0]``
     - NCO phase load between paths, as in the DUC
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tdata``,
       ``m_axis_tuser``
     - out, in, out, out
     - ``[C-1:0]``, ``[C-1:0]``, ``[C-1:0][31:0]``, ``[C-1:0][1:0]``
     - One AXI4-Stream master per carrier
   * - ``events``
     - out
     - ``dr_rx_event_t``
     - One-cycle event pulses, counted in the receive register page
   * - ``status``
     - out
     - ``dr_rx_status_t``
     - Attenuator code and the overload status bit

``dr_rx_path`` holds the active copy of ``cfg``, loaded in the
``rx_switch`` cycle, and hands ``dr_rx_agc`` and ``dr_ddc`` their fields with
a ``commit`` pulse in the cycle their settings change. ``dr_rx_agc`` passes
``dr_ddc`` one ``dr_rx_pair_t`` per cycle: the compensated 22-bit samples
(ADC full scale stays at ``2^15``) with the receive sideband of the pair.

Receive gain control (dr_rx_agc)
--------------------------------

``dr_rx_agc`` sets the ADC attenuator of one path and takes the attenuation
back out digitally, so that the carriers keep their level across a step. It
measures the ADC samples inside the receive window in blocks, raises the
attenuation at once when the ADC clips or a block peak is too high, and
lowers it by one step after a run of quiet blocks. Its output is one
compensated ``dr_rx_pair_t`` per cycle for ``dr_ddc``. Everything below is
exact, so a model that follows it reproduces every output bit and every
attenuator code.

Ports
~~~~~

.. list-table:: ``dr_rx_agc`` ports
   :header-rows: 1
   :widths: 24 6 26 44

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock and active-low asynchronous reset
   * - ``cfg``
     - in
     - ``dr_agc_cfg_t``
     - Active AGC settings, changed only in a ``commit`` cycle
   * - ``enable``
     - in
     - logic
     - The active ``enable`` of the path's receive settings, changed only in
       a ``commit`` cycle
   * - ``continuous``
     - in
     - logic
     - The active ``timing.continuous`` of the path, changed only in a
       ``commit`` cycle
   * - ``commit``
     - in
     - logic
     - High in the first cycle in which ``cfg``, ``enable`` or
       ``continuous`` carries a new value
   * - ``side``
     - in
     - ``dr_rx_side_t``
     - Receive sideband of the ADC pair of the same cycle
   * - ``adc_data``
     - in
     - ``[1:0]`` ``dr_iq_t``
     - Two ADC samples, lane 0 is the earlier one
   * - ``adc_valid``, ``adc_overrange``
     - in
     - logic
     - As at the top-level ports
   * - ``rx_atten``
     - out
     - ``[5:0]``
     - Attenuator code ``a`` (attenuation ``a * 0.5`` dB), from a flop
   * - ``out``
     - out
     - ``dr_rx_pair_t``
     - Compensated pair, from a flop
   * - ``events``
     - out
     - ``dr_rx_event_t``
     - One-cycle pulses on ``adc_overrange``, ``valid_drop``, ``attack``,
       ``release_step`` and ``overload``. The ``fifo_drop`` and
       ``saturation`` fields are always zero here.
   * - ``status``
     - out
     - ``dr_rx_status_t``
     - ``atten`` equals ``rx_atten``, and ``overload`` is the overload
       status bit

Timing
~~~~~~

Everything is stated per input cycle. The pair on ``adc_data`` in cycle
``t``, with ``side``, ``adc_valid`` and ``adc_overrange`` of the same cycle,
is input cycle ``t``. The unit treats each input cycle at fixed delays.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - What happens for input cycle ``t``
   * - ``t + 5``
     - Its compensated pair is on ``out``
   * - ``t + 6``
     - Its decision is made, with ``cfg``, ``enable``, ``continuous`` and
       ``commit`` of this cycle
   * - ``t + 7``
     - The result of the decision is on ``rx_atten``, ``status`` and
       ``events``

The latency from ``adc_data`` to ``out`` is therefore 5 cycles, and an
attack caused by input cycle ``t`` shows on ``rx_atten`` in cycle ``t + 7``.

Measurement
~~~~~~~~~~~

Input cycle ``t`` is *counted* when ``side.window`` and ``adc_valid`` are
both high in it. It is a *hit* when it is counted and ``adc_overrange`` is
high. It is *live* unless ``commit`` is high in one of the cycles ``t + 1``
to ``t + 6``. Only live input cycles take part in the measurement and in
attacks.

The power of a sample is ``p = I^2 + Q^2`` of the raw ADC sample (exact,
at most ``2^31``). With ``B = max(cfg.block_log2, 4)``, so 4 to 15, a block
is ``2^B`` samples, which are the two lanes of ``2^(B-1)`` counted live input
cycles. The cycles of a block need not be adjacent. Input cycles that are
not counted or not live are skipped, so a block can span a gap between
receive windows. The block ends with its last input cycle ``e``, and the
next block begins with the next counted live cycle. For the block that ends
at ``e``:

* ``P`` is the largest ``p`` of its ``2^B`` samples and ``S`` the sum of
  their ``p`` (at most 47 bits).
* The block is *high* when ``P > cfg.high_threshold``.
* The block is *quiet* when ``S < cfg.low_threshold * 2^B``, that is when
  ``floor(S / 2^B)`` is below ``cfg.low_threshold``.

Reset and every commit discard the block in progress. After a commit in
cycle ``k`` the input cycles ``k - 6`` to ``k - 1`` are not live, and the
first block starts with the first counted cycle from ``k`` on.

Control
~~~~~~~

The control state is the code ``a`` (shown on ``rx_atten``), a hold-off
counter, the quiet count ``q``, the due flag ``r`` and the overload status
bit ``o``. In the decision cycle ``d = t + 6`` of input cycle ``t``, with

* ``N = max(cfg.quiet_blocks, 1)``,
* ``H = cfg.analog_latency + 2^(B-1) + 7``, the hold-off in cycles,
* *trigger* when input cycle ``t`` is live and either a hit or the end of a
  high block,
* *close* when ``side.window`` was high in input cycle ``t - 1`` and is low
  in input cycle ``t``,

the first rule that applies is taken:

1. ``commit`` is high. ``q``, ``r`` and ``o`` are cleared. The code becomes
   ``cfg.manual_code`` when ``enable`` and ``cfg.manual`` are both high,
   and is kept otherwise.
2. ``enable`` is low. The code is kept, ``q`` and ``r`` are cleared.
3. ``cfg.manual`` is high. The code is ``cfg.manual_code``, ``q`` and ``r``
   are cleared.
4. Trigger. ``q`` and ``r`` are cleared. If the hold-off has run out, this
   is an attack decision. At a code below 63 the code becomes
   ``min(a + cfg.attack_step, 63)`` and ``attack`` pulses. At code 63 the
   code stays, ``overload`` pulses and ``o`` is set. A trigger within the
   hold-off does nothing more.
5. Otherwise, first the block. If input cycle ``t`` ends a block (which is
   then not high), a quiet block increments ``q`` and any other block
   clears it. When ``q`` reaches ``N`` it is cleared and ``r`` is set.
   Then the release. If ``r`` is now set and either ``continuous`` is high
   and input cycle ``t`` ends a block, or ``continuous`` is low and it is a
   close, ``r`` is cleared. If the code is above 0, the code becomes
   ``max(a - cfg.release_step, 0)``, ``release_step`` pulses and ``o`` is
   cleared. A due release at code 0 is dropped without an event.

The hold-off runs out ``H`` cycles after an attack decision. After an attack
decision in cycle ``d`` (taken or an overload) the next attack decision can
be made in cycle ``d + H`` at the earliest. The hold-off keeps counting in
every mode and through a commit, and has run out after reset. Because the
code reaches the ADC ``cfg.analog_latency`` cycles after it leaves, the
hold-off covers the analog latency, one block of full-rate input and the 7
cycles from input to ``rx_atten``.

Two event pulses do not depend on the control rules. In cycle ``t + 7``
``events.adc_overrange`` is high when input cycle ``t`` is a hit, and
``events.valid_drop`` when ``adc_valid`` is high in input cycle ``t - 1`` and
low in input cycle ``t``, each only when ``enable`` is high in cycle
``t + 6``. ``adc_valid`` counts as low before the end of reset.

A release is therefore never taken inside a burst in TDD operation. With the
receive window held open by ``continuous`` it is taken at the block end that
completes the ``N``-th quiet block. For example, with ``B = 6``,
``cfg.quiet_blocks = 4`` and the window held open, a signal that falls below
the low threshold gives one release every 128 counted cycles.

Compensation
~~~~~~~~~~~~

Each input cycle is compensated with the code that the attenuator had when
the samples were taken. For input cycle ``t`` that is ``c = rx_atten`` of
cycle ``t - L``, where ``L`` is ``cfg.analog_latency`` in cycle ``t + 1``
and ``rx_atten`` counts as 0 in every cycle before the end of reset. The
gain ``10^(c / 40)`` (``c * 0.5`` dB) comes from a constant table of a
16-bit mantissa ``m`` and a shift ``s``:

.. code-block:: text

   g    = 10^(c / 40),  c = 0 .. 63
   e    = floor(log2(g))
   m[c] = floor(g * 2^(15 - e) + 0.5)
   s[c] = 15 - e

computed in double precision. Every ``m`` lies from 32768 to 65381, every
``s`` from 10 to 15, and no entry lies within 0.008 of a rounding tie, so any
double-precision evaluation gives the same table. The committed table in
``rtl/rx/`` is generated by ``scripts/gen_rx_tables.py``. For example code 0
gives ``m = 32768, s = 15`` (unity), code 12 (6 dB) gives ``m = 65381,
s = 15`` and code 63 gives ``m = 38486, s = 10``.

With ``x`` each lane's ADC sample when input cycle ``t`` is counted, and
zero otherwise (``enable`` and live do not matter here), the output is

.. code-block:: text

   out.lane[j].i = (x.i * m[c] + 2^(s[c] - 1)) >>> s[c]
   out.lane[j].q = (x.q * m[c] + 2^(s[c] - 1)) >>> s[c]
   out.side      = side of input cycle t

with exact products and arithmetic shifts. The largest magnitude is
``32768 * 38486 / 1024 = 1231552``, which fits ``dr_rx_real_t``, so there
is no saturation. The compensated scale is the ADC scale times the
attenuation, with ADC full scale still at ``2^15``.

The testbench ADC applies code ``rx_atten`` of cycle ``t - L`` to the pair
it puts on ``adc_data`` in cycle ``t``, so the switch of the compensation
falls on exactly the first sample taken with the new attenuation. A change
of ``cfg.analog_latency`` at a commit moves this point at once, so software
changes it only while the code is steady, for example in manual mode.

Reset
~~~~~

Reset sets the code to 0, clears ``q``, ``r`` and ``o``, runs out the
hold-off and discards any block in progress. ``out``, ``rx_atten``,
``status`` and ``events`` are zero in reset and stay zero until the first
input cycle after reset reaches them. ``out`` is zero in cycles up to
``r + 4`` when ``r`` is the first input cycle after reset.

Simultaneous events
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - An attack in the cycle a release is due
     - The trigger wins. The attack is taken (or refused by the hold-off),
       the due release is dropped and the quiet count starts again. A
       trigger within the hold-off also drops a due release.
   * - An attenuation change in the cycle the receive window closes
     - Order free for the samples. Every input cycle is compensated with the
       code applied to it, in or out of the window, and input cycles
       outside the window are zero. A release taken at a close is decided
       on the first input cycle outside the window, so it reaches
       ``adc_data`` outside the window.
   * - A commit in the cycle of a decision
     - The commit wins. The decision is dropped with the rest of the
       measurement of the six input cycles before the commit.
   * - A hit at the end of a high block
     - One trigger, so at most one attack.

In the receive path
~~~~~~~~~~~~~~~~~~~

``dr_rx_path`` loads its active copy of ``cfg`` at the end of the
``rx_switch`` cycle ``w``. The ``commit`` of ``dr_rx_agc`` is high in cycle
``w + 1`` when ``cfg.agc``, ``cfg.enable`` or ``cfg.timing.continuous``
differs from the copy it replaces, and is low otherwise, so a frame whose
receive settings of the AGC stay the same keeps its measurement.
