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
     - The committed receive settings of the path, read only in a cycle in
       which ``rx_switch`` is high
   * - ``rx_switch``
     - in
     - logic
     - The path's receive switch point, where ``cfg`` becomes active. Two
       pulses are at least 44 cycles apart, and ``side.frame_start`` is high
       with each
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

.. list-table:: ``dr_rx_path`` parameters
   :header-rows: 1
   :widths: 24 18 58

   * - Parameter
     - Default
     - Meaning
   * - ``CFG``
     - ``DR_CFG_DEFAULT``
     - Build configuration, whose ``carriers`` field sets ``C``
   * - ``ADC_PORT_DELAY``
     - 1
     - Registers between the converter and the ports of ``dr_rx_path``,
       counted over the ADC inputs and ``rx_atten`` together. The product
       registers the ADC inputs once at the top level and drives
       ``rx_atten`` straight from the flop of ``dr_rx_agc``, so it uses 1

``dr_rx_path`` holds the active copy of ``cfg``, loaded in the
``rx_switch`` cycle, and hands ``dr_rx_agc`` and ``dr_ddc`` their fields,
each with a ``commit`` pulse in the cycle in which the pair of the switch
point reaches the unit (see "In the receive path" below). ``dr_rx_agc``
passes ``dr_ddc`` one ``dr_rx_pair_t`` per cycle: the compensated 22-bit
samples (ADC full scale stays at ``2^15``) with the receive sideband of the
pair.

The outputs pass through ``dr_rx_path`` without a register, so each shows
its unit's value in the same cycle. ``rx_atten``, ``status`` and the AGC
fields of ``events`` come from ``dr_rx_agc``. ``fifo_drop`` and
``saturation`` of ``events``, the stream ports and ``nco_phase`` come from
``dr_ddc``.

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

The parameter ``PORT_DELAY`` (``D`` below, 0 by default) is the number of
registers that the ADC inputs and ``rx_atten`` pass together on their way
between this unit and the converter. It moves the compensation and the
hold-off so that both count from the top-level ports.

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
* ``H = cfg.analog_latency + D + 2^(B-1) + 7``, the hold-off in cycles,
* *trigger* when input cycle ``t`` is live and either a hit or the end of a
  high block,
* *close* when ``side.window`` was high in input cycle ``t - 1`` and is low
  in input cycle ``t``,

the first rule that applies is taken. The rules are applied in every cycle
out of reset. In the first six cycles after reset the input cycle ``t``
lies before the end of reset and is neither counted nor live, nor a close,
so only rules 1 to 3 can act there. For example, a commit of manual mode in
the first cycle after reset puts ``cfg.manual_code`` on ``rx_atten`` in the
second.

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
be made in cycle ``d + H`` at the earliest, with ``H`` from ``cfg`` of cycle
``d``. The hold-off keeps counting in every mode and through a commit, and
has run out after reset. A commit during the hold-off does not move its end,
even when it changes ``cfg.analog_latency`` or ``cfg.block_log2``. Because
the code reaches the ADC ``cfg.analog_latency`` cycles after it leaves, the
hold-off covers the analog latency with the port registers, one block of
full-rate input and the 7 cycles from input to ``rx_atten``.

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
cycle ``t - L - D``, where ``L`` is ``cfg.analog_latency`` in cycle ``t + 1``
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

With ``D = 0`` the testbench ADC applies code ``rx_atten`` of cycle
``t - L`` to the pair it puts on ``adc_data`` in cycle ``t``, so the switch
of the compensation
falls on exactly the first sample taken with the new attenuation. A change
of ``cfg.analog_latency`` at a commit moves this point at once, so software
changes it only while the code is steady, for example in manual mode.

The unit does not keep a code per cycle. It keeps a queue of the latest
changes of the code as the converter sees it, that is ``D`` cycles after
``rx_atten``, each with its age, and the *base code*, the code before the
oldest of them. Ages therefore count from the converter, and a change of
age 255 or more is seen by every analog latency. A change that finds the
queue full pushes the oldest change out, and the code after it becomes the
base code. The control rules bound how many changes any 255 consecutive cycles
can hold, provided ``commit`` pulses are at least 44 cycles apart, which
``dr_rx_path`` guarantees:

.. list-table:: Code changes in any 255 consecutive cycles
   :header-rows: 1
   :widths: 18 22 60

   * - Change
     - Most
     - Because
   * - Release
     - 33
     - Every release but the first needs a block end after the previous
       release. Block ends are at least 8 cycles apart, so 255 cycles hold
       at most 32 of them.
   * - Attack
     - ``floor(254 / (D + 15)) + 1``
     - Attack decisions are at least ``H >= D + 15`` cycles apart (15 with
       ``D = 0``, 17 with ``D = 2``).
   * - Manual code
     - 6
     - The code follows ``cfg.manual_code`` only from a ``commit`` cycle on,
       because ``cfg`` changes nowhere else, and commits are 44 cycles
       apart.

The queue holds the sum, 56 changes with ``D = 0`` and 54 with ``D = 2``
(the receive path). A change is therefore pushed out only after at least
254 cycles, when every analog latency already sees it, and the compensation
stays exact. Software reaches ``cfg.manual_code`` only through the shadow
registers, so in the product a manual code changes at most once per receive
switch point. Commits closer than 44 cycles at the unit's own ports can push
changes out earlier. Input cycle ``t`` then takes the base code left by the
changes that the converter sees up to cycle ``t`` whenever one of these
changes pushed out a change of ``rx_atten`` after cycle ``t - L - D``, the
cycle of its exact code. Every other input cycle keeps its exact
compensation. For example, after changes from 0 to 1 and from 1 to 2 have
both been pushed out, an input cycle whose exact code is 0 gets code 2.
With ``D = 2`` and ``L = 200``, commits in every cycle from 10 to 65 in
manual mode put codes 1 to 56 on ``rx_atten`` in cycles 11 to 66. The
converter sees changes 55 and 56 in cycles 67 and 68, which push out changes
1 and 2. Input cycle 66 keeps code 0, input cycle 67 gets code 1, input
cycles 68 to 213 get code 2 and input cycle 215 gets its exact code 3.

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

``dr_rx_path`` registers ``side``, ``adc_data``, ``adc_valid`` and
``adc_overrange`` once and loads its active copy of ``cfg`` at the end of the
``rx_switch`` cycle ``w``. The pair of the switch point therefore enters
``dr_rx_agc`` in cycle ``w + 1`` and leaves it on ``out`` in cycle ``w + 6``.
Each unit gets its ``commit`` in the cycle in which that pair reaches it, so
the pair is the first that either unit handles with the new settings.

.. list-table::
   :header-rows: 1
   :widths: 14 12 40 34

   * - Unit
     - Commit cycle
     - Settings
     - ``commit`` is high
   * - ``dr_rx_agc``
     - ``w + 1``
     - ``cfg.agc``, ``cfg.enable`` and ``cfg.timing.continuous``
     - When one of them differs from the copy it replaces
   * - ``dr_ddc``
     - ``w + 6``
     - ``cfg.ddc``, with every carrier ``enable`` cleared while
       ``cfg.enable`` is low
     - At every switch point

A frame whose AGC settings stay the same therefore keeps its measurement.
The carrier settings of cycle ``w`` wait in a staging register of
``dr_rx_path``, which loads ``cfg`` of ``dr_ddc`` at the end of ``w + 5``.
The committed copy in ``dr_regs`` is never read after ``w``, because it may
change again before ``w + 6``, and the staging register is free again long
before the next ``rx_switch``. In cycles ``w + 1`` to ``w + 5`` ``dr_ddc``
still handles the last five pairs before the switch point with the old
carrier settings.

With ``E = w + 6`` in the rules of the downconverter, the new ``nco_step``
is first used for lane 1 of the switch-point pair, a carrier that starts
begins its run with that pair and marks its first written sample with the
frame-start bit, and a carrier that stops writes nothing from cycle
``w + 6`` on. For example, a 122.88 MS/s carrier enabled at the switch point
of a path with ``w = 1000`` has its run start in cycle 1006, and its first
sample has a reference cycle of 1006 or later.

``rx_atten`` of ``dr_rx_path`` is the flop of ``dr_rx_agc``, and
``dr_rx_path`` builds ``dr_rx_agc`` with ``D = ADC_PORT_DELAY + 1``, which
adds its own input register. In the product ``D`` is 2. At the top-level
ports this means that the pair on ``adc_data`` in cycle ``k`` is compensated
with the code on ``rx_atten`` in cycle ``k - L``, that it reaches ``dr_ddc``
in cycle ``k + 7``, and that an attack it causes shows on ``rx_atten`` in
cycle ``k + 9``.

Downconverter (dr_ddc)
----------------------

``dr_ddc`` splits the compensated ADC stream of one path into up to four
carriers. Each carrier is mixed down by its own NCO, decimated by 3 and then
by 2, 4 or 8, scaled by its gain, rounded to 16 bits and queued for its
AXI4-Stream master. The filters are the DUC's two prototypes run backwards:
one x3 engine serves the four carriers, and one half-band engine with fixed
per-carrier slots runs every pass. The chain never stops, so a carrier whose
consumer falls behind loses samples, and each loss is counted. Everything
below is exact, so a model that follows it reproduces every beat.

Ports
~~~~~

.. list-table:: ``dr_ddc`` ports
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
     - ``dr_ddc_cfg_t``
     - Active carrier settings, changed only in a ``commit`` cycle
   * - ``commit``
     - in
     - logic
     - High in the cycle in which ``cfg`` takes a committed value
   * - ``in``
     - in
     - ``dr_rx_pair_t``
     - Compensated pair and its receive sideband, lane 0 first
   * - ``nco_sync_phase``
     - in
     - ``[3:0][31:0]``
     - ``nco_phase`` of the path ``cfg.nco_sync_path``, delayed by exactly
       one register
   * - ``nco_phase``
     - out
     - ``[3:0][31:0]``
     - The NCO accumulators ``A[c]`` of this path
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - ``[C-1:0]``
     - One AXI4-Stream master per carrier, ``C = CFG.carriers``
   * - ``m_axis_tdata``
     - out
     - ``[C-1:0][31:0]``
     - I in bits 15:0, Q in bits 31:16
   * - ``m_axis_tuser``
     - out
     - ``[C-1:0][1:0]``
     - Bit 0 (``DR_RX_TUSER_WINDOW``) and bit 1
       (``DR_RX_TUSER_FRAME_START``), see "Output queue"
   * - ``fifo_drop``
     - out
     - ``[C-1:0]``
     - One-cycle pulse per sample lost by a carrier
   * - ``saturation``
     - out
     - ``[C-1:0]``
     - One-cycle pulse per sample clipped in the gain stage

Cycle numbering
~~~~~~~~~~~~~~~

The schedule counter ``s`` is 0 in the first cycle in which ``rst_n`` is high
and counts modulo 12 from there, as in the DUC. Cycle ``t`` is counted from
the same cycle. The pair on ``in`` in cycle ``t`` holds input samples
``x(2t)`` (lane 0) and ``x(2t+1)`` (lane 1), and ``side(t)`` is its
sideband. ``en[c]``, ``rate[c]``, ``gain[c]`` and ``step[c]`` are the fields
of ``cfg.carrier[c]`` in the cycle named. The unused rate code 3 is read as
code 0 (122.88 MS/s) everywhere. ``dr_ddc`` takes the lanes as given, and
``dr_rx_agc`` already delivers zeros outside the receive window.

Runs
~~~~

A carrier *starts* in cycle ``E`` when ``en[c]`` is high in ``E`` and
``en[c]`` was low in ``E-1``, or ``E`` is the first cycle after reset, or
``rate[c]`` differs from its value in ``E-1``. A carrier *stops* in cycle
``E`` when ``en[c]`` was high in ``E-1`` and ``en[c]`` is low in ``E`` or
``rate[c]`` changes in ``E``. A rate change is therefore a stop and a start
in the same cycle. A start begins a new *run* at ``E``, which lasts until
the next stop. Every filter context of the carrier is cleared for the run:
the run sees its mixer output ``u(n)`` as zero for every ``n < 2E``, so no
sample from before the start reaches its output.

NCO and mixer
~~~~~~~~~~~~~

The NCO is the DUC's. Each carrier has a 32-bit accumulator ``A[c]``, reset
to zero and running whether or not the carrier is enabled, with
``A[c](t+1) = A[c](t) + 2 * step[c](t)`` modulo ``2^32``. When in cycle
``E`` ``commit`` is high, ``en[c]`` rises and ``cfg.nco_sync_enable`` is
high, the accumulator is loaded in cycle ``E+1`` instead of advanced:
``A[c](E+2) = nco_sync_phase[c](E+1) + 4 * step[c](E+1)``. Running carriers
are never loaded. ``nco_phase[c]`` is ``A[c]``.

The phase of ``x(2t)`` is ``A[c](t)`` and the phase of ``x(2t+1)`` is
``A[c](t) + step[c](t)``. Its top 12 bits give ``(C, S)`` from the DUC's
octant table (Upconverter, section "NCO"). The mixer multiplies by
``exp(-j phase)``, so a carrier at ``+step / 2^32 * 737.28`` MHz moves to DC,
and rounds back to the input scale:

* ``u(n).i = sat22((x(n).i * C + x(n).q * S + 2^14) >> 15)``
* ``u(n).q = sat22((x(n).q * C - x(n).i * S + 2^14) >> 15)``

Here ``>>`` is the arithmetic shift and ``satW`` clips to
``[-2^(W-1), 2^(W-1) - 1]``. The products are exact (three multipliers per
lane). The clip can act only on inputs beyond the compensated range, because
a compensated sample has ``|I|`` and ``|Q|`` below ``2^20.3``, so its
magnitude and every rotation of it stay below ``2^21``.

Decimation
~~~~~~~~~~

I and Q are filtered separately with the same integer coefficients, ``g``
and ``b`` of the Upconverter, section "Interpolation". Every value below is a
function of the sample index ``n`` of its newest input sample, for the
carrier and run in question.

The x3 stage, at 245.76 MS/s, has no clip, because the sum of ``|g|`` is
below ``2^17``:

``W(n) = (sum over i = 0..20 of g[i] * u(n-i) + 2^16) >> 17``

Each half-band pass halves the rate. Its centre tap is ``2^15``, applied as
a shift:

* ``H1(n) = sat22((sum over j = 0..23 of b[j] * W(n-6j) + 2^15 * W(n-69) + 2^15) >> 16)``
* ``H2(n) = sat22((sum over j = 0..23 of b[j] * H1(n-12j) + 2^15 * H1(n-138) + 2^15) >> 16)``
* ``H3(n) = sat22((sum over j = 0..23 of b[j] * H2(n-24j) + 2^15 * H2(n-276) + 2^15) >> 16)``

The carrier's decimated value ``y`` is ``H1``, ``H2`` or ``H3`` at the
reference index ``n = 2r + 1`` (lane 1 of its *reference cycle* ``r``):

.. list-table:: Reference cycles ``r`` (values of ``s``)
   :header-rows: 1

   * - Rate
     - ``y``
     - Carrier 0
     - Carrier 1
     - Carrier 2
     - Carrier 3
   * - 122.88 MS/s
     - ``H1``
     - 2, 5, 8, 11
     - 0, 3, 6, 9
     - 1, 4, 7, 10
     - 0, 3, 6, 9
   * - 61.44 MS/s
     - ``H2``
     - 2, 8
     - 3, 9
     - 4, 10
     - 0, 6
   * - 30.72 MS/s
     - ``H3``
     - 8
     - 9
     - 10
     - 0

The chain's gain at DC before the gain stage is ``98368 / 2^17``, about
0.7505, set by the x3 shift. A full-scale compensated carrier therefore
passes every stage without a clip. The half-band clips are there for
arbitrary inputs, because the sum of the magnitudes of a half-band's taps
is 2.74 times its gain, so a waveform shaped against the taps can exceed the
22-bit range even when every sample of it is inside.

The x3 prototype attenuates every band that folds onto a carrier's band by
81.8 dB and the half-band by 78.3 dB, with ripple below 0.01 dB, which
leaves margin for the customer's figures, which the chain must meet from
the ADC port to each carrier's stream:

.. list-table:: Receive chain figures
   :header-rows: 1

   * - Figure
     - Target
   * - Per-carrier EVM, NumPy carriers at their rates beside a blocker
     - 1 % rms or less
   * - A tone in each alias band of a carrier, in the carrier's output
     - 60 dB or more below the carrier
   * - Carrier level across an attenuation step
     - Within 0.1 dB

``make test-rx_numpy`` measures them on ``dr_rx_path`` with the gain
control in manual mode. ``make test-rx_numpy_agc`` measures the EVM and the
level with the gain control in automatic mode, while a blocker comes and
goes, TDD windows open and close and the consumers apply backpressure. With
the gain control at work we define the two figures as follows:

* The EVM counts every symbol whose FFT window depends only on ADC samples
  that lie inside the receive window and were not clipped. A symbol across a
  window edge sees the zeros that enter the chain outside the window, and a
  clipped sample cannot be restored by any receiver, so such symbols are
  left out.
* The level across a step compares up to 64 output samples on each side of
  the first ADC sample taken with the new code. Each block is fitted against
  the carrier's own symbols through the measured channel. When one side
  holds fewer than 8 clean samples, for example just after a clipped
  stretch, its block reaches across the neighbouring steps.

.. list-table:: ``make test-rx_numpy_agc``, seed 1
   :header-rows: 1

   * - Figure
     - Measured
   * - EVM, carrier 0 at 122.88 MS/s (386 of 444 symbols)
     - 0.225 %
   * - EVM, carrier 1 at 30.72 MS/s (81 of 111 symbols)
     - 0.140 %
   * - EVM, carrier 2 at 61.44 MS/s (181 of 222 symbols)
     - 0.179 %
   * - EVM, carrier 3 at 61.44 MS/s (181 of 222 symbols)
     - 0.170 %
   * - Largest level change across a step, 47 steps on each carrier
     - 0.016 dB
   * - Attacks checked, on overrange and on a high block peak
     - 4 and 17
   * - Releases checked, at a window close and at a block end
     - 5 and 21
   * - Overloads at code 63, and due releases dropped at code 0
     - 36 and 82
   * - Overrange cycles outside the receive window, and attacks they caused
     - 32,004 and 0

Seeds 2 to 8 give EVM from 0.116 to 0.231 % and level changes of at most
0.016 dB.

Gain and output sample
~~~~~~~~~~~~~~~~~~~~~~

A sample of carrier ``c`` with reference cycle ``r`` reaches the output
queue in its *write cycle* ``w = r + D - 2``, with ``D`` from the latency
table below at ``rate[c]`` of cycle ``w``. It is *offered* when ``en[c]`` is
high in ``w`` and the carrier's current run started in a cycle ``E <= r``.
Other samples are discarded silently: they belong to no run or to a run
that has stopped. The offered value is

``q = sat16((y * gain[c] + 2^13) >> 14)``

in I and Q, with ``gain[c]`` of cycle ``w - 2`` read as unsigned (``2^14``
is a gain of one, so 21831 gives the chain a DC gain of one).
``saturation[c]`` is high in ``w`` when an offered sample was clipped in I
or Q, whether or not the queue takes it.

Output queue
~~~~~~~~~~~~

Each carrier has a queue of 9 samples in front of its AXI4-Stream master,
a FIFO of 8 behind the register that holds the presented beat. The queue is
empty after reset.

* An offered sample is written at the end of ``w`` when the queue holds
  fewer than 9 samples at the start of ``w``. Otherwise it is dropped and
  ``fifo_drop[c]`` is high in ``w``. A beat taken in ``w`` does not make room
  for it.
* The head of the queue is presented (``m_axis_tvalid`` high, its data on
  ``m_axis_tdata`` and ``m_axis_tuser``) from cycle ``w + 2`` on, where ``w``
  is its write cycle, and leaves the queue at the end of a cycle in which
  ``m_axis_tvalid`` and ``m_axis_tready`` are both high.
* Bit 0 of ``m_axis_tuser`` is ``side(r).window``.
* Bit 1 marks the first written sample whose reference cycle is at or after
  a frame boundary. Each carrier has a pending flag, cleared by reset and at
  every start. In each cycle ``w`` the flag is set when ``side.frame_start``
  was high in cycle ``w - D + 2``, with ``D`` at ``rate[c]`` of ``w``. A
  sample written in ``w`` carries bit 1 high when the flag is set or is
  being set in ``w``, and its write clears the flag.

When the carrier stops in cycle ``E`` its queue stops taking the old run's
samples. A beat presented in ``E`` stays presented, unchanged, until it is
taken. Every other sample in the queue is discarded, one per cycle from
``E`` on in queue order, with ``fifo_drop[c]`` high in each cycle that
discards one. This includes a sample written in ``E - 1``, which is not yet
presented in ``E`` even when no other beat is. The queue holds at most 8
such samples, and the first sample of a new run arrives at least
``D - 2 = 20`` cycles after the start, so a drain and a write never meet.
``m_axis_tvalid`` stays low once the old beat is taken, until the first
sample of a new run is presented behind it.

Latency
~~~~~~~

``D`` runs from the reference cycle ``r`` of a sample, the cycle in which its
newest input sample is on ``in``, to the first cycle in which it can be
presented. It is the same for every carrier index and does not depend on the
other carriers.

.. list-table::
   :header-rows: 1

   * - Rate
     - Decimation
     - ``D`` in cycles
   * - 122.88 MS/s
     - 6
     - 22
   * - 61.44 MS/s
     - 12
     - 30
   * - 30.72 MS/s
     - 24
     - 41

At the ports of ``dr_rx_path`` the latency of ``dr_rx_agc`` comes on top.

A new configuration committed in cycle ``E`` takes effect as follows:

.. list-table::
   :header-rows: 1

   * - Setting
     - First use
   * - ``nco_step``
     - Lane 1 of cycle ``E``
   * - ``gain``
     - Samples written from ``E + 2`` on
   * - ``enable`` rising, ``rate``
     - The run starts at ``E``, and its first sample is the one with the
       first reference cycle at or after ``E`` in the table above
   * - ``enable`` falling
     - Nothing is written from ``E`` on

Reset
~~~~~

Reset clears the queues, the pending flags, the runs, the NCO accumulators
and the schedule counter. ``m_axis_tvalid``, ``fifo_drop`` and
``saturation`` are low during reset, and no beat is presented before the
first sample of a run reaches the queue, so no transfer happens in reset
and no unknown value reaches a port.

Simultaneous events
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - A full queue in the write cycle of a frame-start sample
     - The sample is dropped and counted, and the frame-start flag stays
       pending, so bit 1 goes with the next written sample of the carrier.
   * - A rate change at a commit with samples in the queue
     - The presented beat stays until taken, the rest of the queue is
       discarded and counted one per cycle, and the samples of the new run
       queue behind the old beat.
   * - A beat taken in a stop cycle
     - The beat completes normally. It is not counted as dropped.
   * - A full queue and a beat taken in the same cycle
     - The offered sample is dropped, as stated above.
   * - A start in a cycle that would set the pending frame-start flag
     - The start wins and the flag stays clear, because the boundary lies
       before the first reference cycle of the new run.
