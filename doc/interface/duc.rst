Upconverter (dr_duc)
====================

``dr_duc`` takes up to four carrier streams of one path, scales each by its
gain, interpolates it to 737.28 MS/s, mixes it to its NCO frequency and adds
the carriers into the composite. It produces one ``dr_pair_t`` in every cycle.
Everything below is exact, so a model that follows it reproduces every output
bit.

Ports
-----

.. list-table::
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
     - ``dr_duc_cfg_t``
     - Active carrier settings, changed only in a ``commit`` cycle
   * - ``commit``
     - in
     - logic
     - High in the cycle in which ``cfg`` takes a committed value
   * - ``frame_strobe``
     - in
     - logic
     - The frame strobe as registered at the port of ``dr_dfe``, used by
       the restart rule
   * - ``nco_sync_phase``
     - in
     - ``[3:0][31:0]``
     - ``nco_phase`` of the path ``cfg.nco_sync_path``, delayed by exactly
       one register
   * - ``nco_phase``
     - out
     - ``[3:0][31:0]``
     - The NCO accumulators ``A[c]`` of this path
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - ``[C-1:0]``
     - One AXI4-Stream per carrier, ``C = CFG.carriers``
   * - ``s_axis_tdata``
     - in
     - ``[C-1:0][31:0]``
     - I in bits 15:0, Q in bits 31:16
   * - ``side``
     - in
     - ``dr_side_t``
     - Sideband from the TDD timer
   * - ``out``
     - out
     - ``dr_pair_t``
     - Composite, two samples per cycle, lane 0 first
   * - ``underflow``
     - out
     - ``[C-1:0]``
     - One-cycle pulse per underflow
   * - ``combiner_sat``
     - out
     - logic
     - The pair in ``out`` was saturated in the combiner inside the window

Cycle numbering
---------------

The schedule counter ``s`` is 0 in the first cycle in which ``rst_n`` is high
and counts modulo 12 from there. Every rule below is stated for a cycle
``t`` and uses the values of ``cfg``, ``commit`` and the inputs in that cycle.
``en[c]``, ``rate[c]``, ``gain[c]`` and ``step[c]`` are the fields of
``cfg.carrier[c]``. The unused rate code 3 is read as code 0 (122.88 MS/s)
everywhere, so a change between the two is no rate change.

Carrier FIFO and pulls
----------------------

Every carrier has an 8-entry FIFO, a debt counter ``debt[c]`` (8 bits,
saturating at 255) and a state that is ``OFF``, ``FILL`` or ``RUN``. After
reset every carrier is ``OFF`` with an empty FIFO and zero debt.

A carrier *starts* in cycle ``t`` when ``en[c]`` is high and one of these
holds:

* ``en[c]`` was low in cycle ``t-1``, or ``t`` is the first cycle after reset,
* ``rate[c]`` differs from its value in cycle ``t-1``,
* ``frame_strobe`` was high in cycle ``t-1`` and the last pull slot of the
  current run in ``RUN`` was an underflow.

A start empties the FIFO, clears the debt, puts the carrier in ``FILL`` and
begins a new *run* whose first cycle is ``t``. A carrier whose ``en[c]`` is
low is ``OFF``, its FIFO is empty and its debt is zero.

``s_axis_tready[c]`` is high in cycle ``t`` exactly when ``en[c]`` is high, the
carrier does not start in ``t`` and the FIFO holds fewer than 8 samples at
the start of ``t``. An accepted sample is discarded when ``debt[c]`` is above
zero in that cycle or the carrier underflows in that cycle, and the debt
then drops by one. Otherwise it is written to the FIFO and can be pulled
from cycle ``t+1`` on.

Each carrier index owns fixed pull slots in the schedule, which depend only
on its own rate:

.. list-table:: Pull slots (values of ``s``)
   :header-rows: 1

   * - Rate
     - Carrier 0
     - Carrier 1
     - Carrier 2
     - Carrier 3
   * - 122.88 MS/s
     - 2, 5, 8, 11
     - 0, 3, 6, 9
     - 1, 4, 7, 10
     - 0, 3, 6, 9
   * - 61.44 MS/s
     - 1, 7
     - 2, 8
     - 3, 9
     - 5, 11
   * - 30.72 MS/s
     - 0
     - 1
     - 2
     - 4

A pull slot of an enabled carrier that does not start in the same cycle
produces one carrier sample ``x``:

* In ``RUN``, the FIFO head is popped. If the FIFO is empty the carrier
  underflows: ``x`` is zero, ``debt[c]`` rises by one and ``underflow[c]`` is
  high in the next cycle.
* In ``FILL``, when the run is at least 12 cycles old and the FIFO holds at
  least 4 samples, the head is popped and the carrier goes to ``RUN``.
  Otherwise ``x`` is zero and nothing is counted.

An underflow and a discard in the same cycle leave the debt unchanged. While
the debt is above zero the FIFO is empty, so a source that falls behind and
then delivers its backlog in a burst stays on its own timeline. A source that
loses samples for good and then resumes at the carrier rate never catches
up. Every arrival is then discarded against the debt of the pull before it,
so every pull underflows, and the carrier restarts in the cycle after the
next frame strobe.

For example, a 122.88 MS/s carrier 1 enabled at ``t = 0`` (a cycle with
``s = 0``) whose source delivers one sample in each cycle ``1, 4, 7, ...``
has four samples by cycle 11. Its slot at ``t = 12`` pulls the first sample,
and from then on every slot finds four samples in the FIFO.

Gain
----

The pulled sample is scaled with the gain of the pull cycle:
``x' = sat16((x * gain[c] + 2^13) >> 14)``, for I and Q alike, where ``>>`` is
the arithmetic shift and ``sat16`` clips to ``[-32768, 32767]``. The values
``x'`` of the pull slots of a run, zeros included, form the carrier sequence
``x1[k]``, where ``k = 0`` is the first pull slot after the start cycle.

Interpolation
-------------

The sequence passes through one, two or three half-band passes (122.88, 61.44
and 30.72 MS/s) and then the x3 interpolator, for an overall factor of 6, 12
or 24. Every pass starts a run with all of its history at zero. I and Q are
filtered separately with the same integer coefficients.

A half-band pass turns ``x[n]`` into ``y`` at twice the rate:

* ``y[2n] = sat16((sum over j = 0..23 of b[j] * x[n-j] + 2^14) >> 15)``
* ``y[2n+1] = x[n-11]``

.. list-table:: Half-band coefficients ``b[j]``, ``b[23-j] = b[j]``
   :header-rows: 1

   * - j
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
   * - ``b[j]``
     - -13
     - 38
     - -89
     - 179
     - -327
     - 557
     - -904
     - 1423
     - -2227
     - 3601
     - -6597
     - 20739

The x3 interpolator turns the 245.76 MS/s sequence ``w[k]`` into ``z`` at
737.28 MS/s. For ``r`` from 0 to 2:

``z[3k+r] = sat16((sum over j = 0..6 of g[3j+r] * w[k-j] + 2^14) >> 15)``

.. list-table:: x3 coefficients ``g[i]``, ``g[20-i] = g[i]``
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
   * - ``g[i]``
     - 33
     - 234
     - 567
     - 454
     - -925
     - -3158
     - -3447
     - 1838
     - 13116
     - 25226
     - 30492

The half-band is a 47-tap equiripple design with its pass edge at 0.2 and
its stop edge at 0.3 of its output rate. The x3 filter is a 21-tap
equiripple design with its pass edge at 49.2 MHz and its stop edge at 196.56
MHz. Both come from ``scripts/gen_duc_tables.py``.

.. list-table:: Quantized filter responses
   :header-rows: 1

   * - Filter
     - Stopband
     - Passband ripple
   * - Half-band
     - -78.3 dB
     - 0.0011 dB
   * - x3
     - -81.8 dB
     - 0.0061 dB

NCO
---

Each carrier has a 32-bit accumulator ``A[c]``, reset to zero, that runs
whether or not the carrier is enabled. In every cycle
``A[c](t+1) = A[c](t) + 2 * step[c](t)`` modulo ``2^32``, so a new step is
used from its commit cycle on and the phase stays continuous across a
retune. ``nco_phase[c]`` is ``A[c]``.

The sync load is the only exception. When in cycle ``E`` ``commit`` is high,
``en[c]`` rises and ``cfg.nco_sync_enable`` is high, then in cycle ``E+1``
the accumulator is loaded instead of advanced:

``A[c](E+2) = nco_sync_phase[c](E+1) + 4 * step[c](E+1)``

Because ``nco_sync_phase[c](E+1)`` is the source accumulator of cycle ``E``,
both accumulators are equal from cycle ``E+2`` on while the two carriers use
the same step. Running carriers are never loaded.

The phase of lane 0 in cycle ``u`` is ``A[c](u)`` and the phase of lane 1 is
``A[c](u) + step[c](u)``. Outside a sync load, every sample's phase is
therefore the previous sample's phase plus the step of that previous
sample's cycle, and lane 1 of the commit cycle is the first sample one new
step ahead. Only the top 12 bits ``P`` of a phase are used.
With ``o = P[11:9]``, ``i = P[8:0]`` and ``i' = 511 - i``, the cosine and
sine ``(C, S)`` come from a 512-entry octant table

``Tc[i] = round(32767 * cos(2 * pi * (i + 0.5) / 4096))``,
``Ts[i] = round(32767 * sin(2 * pi * (i + 0.5) / 4096))``

(rounded half up) as follows:

.. list-table::
   :header-rows: 1

   * - ``o``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``C``
     - ``Tc[i]``
     - ``Ts[i']``
     - ``-Ts[i]``
     - ``-Tc[i']``
     - ``-Tc[i]``
     - ``-Ts[i']``
     - ``Ts[i]``
     - ``Tc[i']``
   * - ``S``
     - ``Ts[i]``
     - ``Tc[i']``
     - ``Tc[i]``
     - ``Ts[i']``
     - ``-Ts[i]``
     - ``-Tc[i']``
     - ``-Tc[i]``
     - ``-Ts[i']``

Phase truncation spurs reach about -70 dBc. The carrier moves up by
``step / 2^32 * 737.28`` MHz, and a step above ``2^31`` moves it down.

Mixer and combiner
------------------

Every output cycle ``t`` takes, for each carrier, two consecutive samples
``z[m]`` and ``z[m+1]`` (lane 0 and lane 1) and the NCO phases of cycle
``t-9``. The mixer product is exact, ``p = z * (C + jS)``, and is rounded to
``v = (p + 2^14) >> 15`` in I and Q with no saturation, which always fits
17 bits.

A carrier contributes ``v`` to cycle ``t`` when ``en[c]`` is high in cycle
``t-12`` and the carrier does not start in that cycle. The contribution then
comes from the run that contains cycle ``t-12``. Otherwise it is zero. A
run whose first pull slot ``k = 0`` is at cycle ``p0`` places ``z[m]`` at
output cycle ``p0 + D + floor(m/2)``, lane ``m mod 2``, with ``D`` from the
latency table below. Samples ``z[m]`` with ``m < 0`` are zero.

The combiner adds the contributions of the four carriers lane by lane and
clips the sum with ``sat16``.

Output
------

``out.side`` in cycle ``t`` is ``side`` of cycle ``t-1``. The lanes of ``out``
are the combiner result when that registered ``side.window`` is high and zero
otherwise. ``combiner_sat`` is high in cycle ``t`` when a lane of ``out`` was
clipped by the combiner and the registered ``side.window`` is high.

Latency
-------

The latency ``D`` runs from the pull slot of sample ``x1[k]`` to the output
cycle that holds ``z`` of index ``L*k`` in lane 0, where ``L`` is the overall
interpolation factor. It is the same for every carrier index.

.. list-table::
   :header-rows: 1

   * - Rate
     - ``L``
     - ``D`` in cycles
   * - 122.88 MS/s
     - 6
     - 22
   * - 61.44 MS/s
     - 12
     - 29
   * - 30.72 MS/s
     - 24
     - 36

A pulled sample therefore reaches ``dac_data`` ``D + 296`` cycles after its
pull slot (318, 325 or 332 cycles). The time a sample spends in the FIFO
before its pull depends on the FIFO level, which the prefill sets to about
four samples for a source paced at the carrier rate.

A new configuration reaches the output as follows, for a commit in cycle
``E``:

.. list-table::
   :header-rows: 1

   * - Setting
     - First output cycle that uses it
   * - ``gain``
     - The samples pulled from cycle ``E`` on
   * - ``nco_step``
     - ``E + 9``
   * - ``enable`` rising, ``rate``
     - ``E + 12`` (zero until the first pulled samples arrive)
   * - ``enable`` falling
     - ``E + 12`` is the first zero contribution

Reset
-----

Reset clears the FIFOs, debts, states, NCO accumulators, the schedule counter
and the output register. ``s_axis_tready`` is low during reset and the
filter histories are cleared at every start, so no unknown value reaches
``out``.
