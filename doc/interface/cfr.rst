Crest factor reduction
======================

``dr_cfr`` takes the DUC composite, runs it through two identical
peak-cancellation stages and then a polar hard clipper, and hands the result
to the actuator. Each stage finds peaks above its threshold, turns each peak
into a complex weight and subtracts the weight times a stored cancellation
pulse from the delayed signal. The pulse is built per path from the carrier
settings by a small builder and is held in two banks per stage, so a new
pulse can be written while the old one is in use.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and active-low asynchronous reset
   * - ``cfg``
     - in
     - ``dr_cfr_cfg_t``
     - Active CFR settings of the path
   * - ``shadow_carriers``
     - in
     - ``dr_duc_cfg_t``
     - Shadow carrier settings, read by the pulse build
   * - ``build_start``
     - in
     - 1
     - One-cycle pulse that starts or restarts a pulse build
   * - ``build_busy``
     - out
     - 1
     - A build is running, high already in the ``build_start`` cycle
   * - ``in``
     - in
     - ``dr_pair_t``
     - DUC composite, two samples every cycle
   * - ``out``
     - out
     - ``dr_pair_t``
     - Result, ``2 * DR_LAT_CFR_STAGE + DR_LAT_CLIP`` = 264 cycles after
       ``in``, sideband delayed unchanged
   * - ``dropped``
     - out
     - ``[1:0]``
     - Bit ``k`` is high in a cycle in which stage ``k`` dropped a peak
   * - ``pulse_valid``
     - out
     - ``[1:0]``
     - Bit ``k`` is high while the active pulse bank of stage ``k`` is valid

Stages are numbered 0 and 1 here (``CFR1_CFG`` and ``CFR2_CFG`` in the
registers). Samples are numbered in stream order, so sample ``n = 2t + l``
is lane ``l`` of the pair that entered the stage in cycle ``t``.

Settings and epochs
-------------------

Stage 0, stage 1 and the clipper each keep their own copy of the settings
they use. A copy is loaded from ``cfg`` when the first pair of a new epoch
(``side.epoch`` different from the previous pair's) enters that unit, and it
is used for that pair and every later pair until the next epoch change. So
the settings of a commit apply exactly from the first pair of its epoch in
every unit. Reset clears every copy to zero and the remembered epoch to 0.

Stage ``k`` is active for a pair when ``k < stages`` in its copy (a value of
3 acts as 2). The effective half window is ``W = min(max(half_window, 16),
32)``. A clip threshold of zero turns the clipper off.

After reset ``dr_cfr`` behaves as if every pair before the first one were
zero with an all-zero sideband. The output is therefore zero for the first
264 cycles.

Power and threshold
-------------------

For every sample ``P = I^2 + Q^2`` (32-bit unsigned, see Samples). With the
stage threshold ``T`` (16-bit magnitude code), a sample is above the
threshold when ``P > T^2``, computed exactly. A threshold of ``0xFFFF`` can
never be exceeded.

Peak rule
---------

A pair is enabled in stage ``k`` when the stage is active for it and the
stage's active pulse bank, as seen by that pair (see Pulse banks), is valid.
Sample ``n`` is a peak when all of these hold:

* its pair is enabled,
* ``P(n) > T^2`` with the ``T`` of its pair,
* ``P(n) > P(n - d)`` for every ``d`` from 1 to ``W``, with the ``W`` of the
  pair of ``n``,
* ``P(n) >= P(m)`` for every later sample ``m = n + d`` with ``d`` from 1 to
  the ``W`` of the pair of ``m``.

Samples before reset count as ``P = 0``. The strict and non-strict compares
give ties to the earlier sample, so with a constant ``W`` two peaks are more
than ``W`` samples apart and there is at most one peak per cycle. Note that a
sample outside the window can be a peak only if it is nonzero, which the DUC
never produces.

Example with ``W = 16``: samples 100 and 110 have equal power, larger than
everything else near them. Sample 100 is a peak because 110 is not larger,
and 110 is not because 100 is not smaller. If the second sample were at 117
instead, both would be peaks, because neither lies within 16 samples of the
other.

Weight
------

For a peak ``x = (I, Q)`` with power ``P`` the weight is
``w = x (1 - T/|x|)``, the part of the sample above the threshold. It is
computed through ``dr_rsqrt`` (section "Shared blocks"), which returns ``Y``
and ``s`` for ``P``. ``P > T^2 >= 0`` so ``P`` is never zero.

.. code-block:: text

   Yh = floor(Y / 2^8)                        16-bit, in (2^14, 2^15]
   R  = floor(T * Yh * 2^s / 2^15)            T/|x| in units of 2^-15, R < 2^15
   g  = 2^15 - R                              1 to 32768
   w.i = floor((I * g + 2^14) / 2^15)         round half up
   w.q = floor((Q * g + 2^14) / 2^15)

``w.i`` and ``w.q`` always fit 16 bits signed. With ``T = 0`` the weight is
the sample itself.

Generators
----------

Each stage has six generators, numbered 0 to 5. A peak goes to the
lowest-numbered free generator, which latches the weight, the lane of the
peak, the ``window_seq`` of the peak's pair and the pulse bank that was
active for that pair. A generator that takes the peak of a pair that
entered in cycle ``a`` is free again for peaks of pairs that entered in
cycle ``a + 129`` or later. When all six are busy the peak is dropped and
nothing else happens. For a peak whose pair entered ``dr_cfr`` in cycle
``a``, ``dropped[0]`` is high in cycle ``a + 48`` if stage 0 drops it, and
``dropped[1]`` in cycle ``a + 167`` if stage 1 drops it.

Every peak is either assigned to exactly one generator or dropped.

Pulse playback
--------------

The stored pulse has 255 taps ``p[-127]`` to ``p[127]``, complex 16-bit
signed with unity at ``2^14``, and ``p[0] = 2^14 + 0j``. Taps outside that
range are zero. A generator holding a peak at sample ``n`` corrects every
sample ``m`` from ``n - 127`` to ``n + 127`` with the tap ``p[m - n]``. It
plays two taps per cycle for 128 cycles:

.. list-table::
   :header-rows: 1

   * - Peak lane
     - First pair corrected
     - Taps in pair ``j`` (lane 0, lane 1), ``j`` from 0 to 127
   * - 0 (``n = 2a``)
     - ``a - 64``
     - ``p[2j - 128]``, ``p[2j - 127]``
   * - 1 (``n = 2a + 1``)
     - ``a - 63``
     - ``p[2j - 127]``, ``p[2j - 126]``

The centre tap therefore lands on the peak itself. The contribution of a
generator to sample ``m`` is the exact complex product of its weight and the
tap, rounded to sample units:

.. code-block:: text

   c.i = floor((w.i * p.i - w.q * p.q + 2^13) / 2^14)
   c.q = floor((w.i * p.q + w.q * p.i + 2^13) / 2^14)

A generator contributes to a sample only if the sample's pair has
``window = 1`` and the same ``window_seq`` that the generator latched, and
the pair is enabled in the stage. Otherwise its contribution is zero, so a
pulse tail never crosses a TX gap into the next window.

Stage output
------------

For every sample of an enabled pair the stage output is

.. code-block:: text

   y = sat16(x - sum of the contributions of the six generators)

with ``sat16`` applied to I and Q separately. A pair that is not enabled
(the stage is inactive, or its active pulse bank is invalid) leaves the
stage unchanged, and the sideband always leaves with its samples.

The two stages and the clipper together delay every pair by exactly
``2 * DR_LAT_CFR_STAGE + DR_LAT_CLIP`` = 264 cycles, of which each stage
takes 119 and the clipper 26. Only the total can be seen at the ports,
because every setting follows the epoch rather than the cycle.

Clipper
-------

The clipper works on each sample alone. With the clip threshold ``C`` of its
copy and ``P = I^2 + Q^2``, a sample with ``C = 0`` or ``P <= C^2`` passes
unchanged. Otherwise the clipper takes a short reciprocal square root of
``P``, which is never larger than ``1/sqrt(P)``. ``P`` is first normalized
by whole bit pairs, ``P' = P * 4^s`` in ``[2^30, 2^32)``, and its top bits
give a seed and one Newton step. All values are unsigned integers.

.. code-block:: text

   k   = floor(P' / 2^25)                     seed index, 32 to 127
   y0  = largest integer with y0^2 * (2k + 1) <= 2^26
   u   = floor(P' / 2^17) + 1                 P' rounded up, 2^13 < u <= 2^15
   v   = ceil(y0^2 / 2^4)
   f   = 3 * 2^16 - ceil(u * v / 2^13)        Newton factor, 130,075 or more
   Yh  = floor(y0 * f / 2^12)                 1/sqrt(P') in units of 2^-30

   q   = floor(C * Yh * 2^s / 2^14)           C/|x| in units of 2^-16, q < 2^16
   y.i = sign(I) * floor(|I| * q / 2^16)      truncated toward zero
   y.q = sign(Q) * floor(|Q| * q / 2^16)

``y0`` approximates ``2^9 / sqrt(P' / 2^32)`` at the middle of the seed
interval. The Newton step never overshoots, and every rounding in it makes
``Yh`` smaller, so ``Yh <= 2^30 / sqrt(P')`` and ``Yh`` falls short of it by
less than 2e-4 of its value. For example ``P = 2^30`` gives ``s = 0``,
``k = 32``, ``y0 = 1016``, ``u = 8193``, ``v = 64516``, ``f = 132084`` and
``Yh = 32763``, against the exact 32,768. Because ``Yh`` is a lower bound
and both products are truncated toward zero, ``q / 2^16 <= C/|x|`` and
``y.i^2 + y.q^2 <= C^2`` always. The clipper keeps the sign of each
component and never raises a magnitude.

Pulse build
-----------

A build computes the pulse of the enabled carriers in ``shadow_carriers`` as
sampled in the ``build_start`` cycle. A carrier ``c`` contributes its gain
``g_c`` (unsigned 16-bit, unity ``2^14``) times the prototype ``h_r`` of its
rate ``r``, modulated to its NCO frequency. The prototypes are real,
symmetric, 255-tap lowpass filters at 737.28 MS/s with integer taps
``h_r[k]`` for ``k`` from -127 to 127. They are listed under Pulse
prototypes. A carrier with rate code 3 adds nothing.

The centre values scale with the square root of the channel bandwidth, so
the pulse spectrum follows the carriers' power spectral density and the
cancellation noise divides evenly between carriers of equal power.

The modulation uses a 4096-entry cosine and sine table:

.. code-block:: text

   theta_c(k) = (k * nco_step_c) mod 2^32             for k >= 0
   i          = floor(theta_c(k) / 2^20)              top 12 bits
   COS[i]     = round(32767 * cos(2 pi i / 4096))
   SIN[i]     = round(32767 * sin(2 pi i / 4096))

No table value lies on a rounding tie, so any round-to-nearest gives the
same integers.

For ``k`` from 0 to 127 and each enabled carrier (a disabled carrier adds
zero):

.. code-block:: text

   a_c(k)   = floor((g_c * h_r[k] + 2^15) / 2^16)         16-bit signed
   acc.i(k) = sum over c of a_c(k) * COS[i_c(k)]          exact
   acc.q(k) = sum over c of a_c(k) * SIN[i_c(k)]          exact

The centre sum ``D = acc.i(0)`` is real and below ``2^32``. If ``D = 0`` (no
enabled carrier with a gain large enough) the build still writes every tap
but leaves the bank invalid. Otherwise ``dr_rsqrt`` of ``D`` gives ``Y`` and
``s``, and for ``k`` from 1 to 127:

.. code-block:: text

   Yh    = floor(Y / 2^8)
   Rh    = floor((Yh^2 + 2^14) / 2^15)                    1/D, 16-bit
   Ah    = sat16(floor(acc(k) * 4^s / 2^17))              I and Q separately
   p[k]  = sat16(floor((Ah * Rh + 2^13) / 2^14))          I and Q separately
   p[-k] = conj(p[k])
   p[0]  = 2^14 + 0j

The centre tap is written as exactly unity rather than computed, because
the reciprocal is exact only to about one part in ``2^14`` and a computed
centre could be one LSB off.

Pulse banks
-----------

Each stage has two pulse banks, a valid flag per bank, an active bank
pointer and a ready flag. Reset clears both valid flags, the ready flag and
the pointer. The pulse of a stage's active bank is used for every pair in
which a peak is found and decides whether a pair is enabled.

A build writes the same pulse into the idle bank of both stages. When its
first tap is written it clears the ready flag and the idle bank's valid
flag of both stages. When its last tap is written it sets the ready flag of
both stages and sets the idle bank's valid flag if ``D`` was nonzero. A
``build_start`` during a build restarts it from the new shadow settings and
the partly written bank stays invalid.

A restart can fall in any cycle of a build, because every ``CAR_CFG`` or
``CAR_NCO`` write while the commit is armed restarts the build of its path.
A ``build_start`` in the cycle of the first tap write does not stop that
write, so the ready flag and the idle bank's valid flag of both stages are
cleared at the end of that cycle. A ``build_start`` in the cycle of the last
tap write keeps the flags from being set. In both cases the flags stay clear
until the restarted build writes its own last tap.

When the first pair of a new epoch enters a stage and the stage's ready flag
is set, the active bank pointer flips and the ready flag clears, so that
pair and every later one use the new pulse. An epoch change without a
finished build keeps the current bank. Peaks found before the swap keep the
bank they latched, so their pulses play out unchanged across the swap.

The first tap a build writes is the centre, 33 cycles after
``build_start``, and the build holds that write as long as either of these
is true:

* stage 1 still has a finished build waiting for an epoch change that
  stage 0 has already seen (stage 1 ready, stage 0 not ready),
* a stage swapped banks less than 178 cycles ago. Generators that took a
  peak before the swap read the old bank for up to 176 cycles, and the old
  bank is the one the build is about to write.

The hold is checked on the registered flags, so a stage that swaps in
cycle ``E`` lets the write go in cycle ``E + 178`` at the earliest. Stage 1
sees an epoch change 119 cycles after stage 0. A build started right after
a commit was applied therefore writes its first tap about 297 cycles after
the new epoch entered ``dr_cfr``, and ``build_busy`` stays high for about
810 cycles. A build that starts after the new epoch's first pair has
entered stage 0, or less than 33 cycles before it, never overwrites a
committed pulse. The register block only starts builds after a commit has
been applied, so this always holds.

``build_busy`` is high from the ``build_start`` cycle itself and falls in
the cycle after the last tap is written. A build that does not wait, started in
cycle ``S``, clears the flags at the end of cycle ``S + 33``, sets them at
the end of cycle ``S + 550`` and has ``build_busy`` low again from cycle
``S + 551``. A build that waits shifts all three by the length of the
wait. ``pulse_valid[k]`` is the valid flag of the active bank of stage
``k``, taken from the registers.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Cycles
   * - ``in`` to ``out``
     - 264
   * - Peak pair at ``in`` to ``dropped[0]``
     - 48
   * - Peak pair at ``in`` to ``dropped[1]``
     - 167
   * - ``build_start`` to the first write (flags cleared)
     - 33
   * - ``build_start`` to ``build_busy`` low, without a wait
     - 551

.. include:: cfr_proto.rst
