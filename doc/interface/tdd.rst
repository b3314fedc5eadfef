TDD timer
=========

One timer serves every path. It locks to the frame strobe, predicts the next
strobe from the active frame length and stamps each path's sideband at the
DUC input, early enough that the flags reach the DAC together with their
samples. This section defines every sideband field to the cycle, and the
cycles in which a commit is decided and applied.

Frame time
----------

``frame_strobe`` is registered once where it enters ``dr_dfe``, so the
block sees each strobe one cycle after it is high at the port. In this
specification *the strobe*, and the cycle of a frame strobe, mean this
registered strobe. Every rule counts from it: the commit decision and apply
cycles, the DUC restart, the actuator's strobe swap and the receive switch
point. The register is cleared by reset, so a strobe at the port while the
block is in reset is never seen.

The pair that appears on ``dac_data`` in the cycle of a frame strobe, one
cycle after ``frame_strobe`` was high at the port, is at frame position 0,
and the pair ``k`` cycles later is at position ``k``. All window times in
the table are positions in cycles of this DAC time. With the
sideband registered once inside ``dr_duc`` and 296 cycles from the DUC output
to the DAC, the timer needs to know a pair's window state 297 cycles ahead.
It works 554 cycles ahead. The extra 257 cycles are a 256-cycle view of the
coming flags, which places the ramp-downs and drops windows that are too
short, and one output register.

.. list-table:: Timer constants
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``LOOKAHEAD``
     - 554
     - Timer cycle ``t`` makes the window flag of the pair on ``dac_data`` in
       cycle ``t + 554``
   * - Decision lead
     - 555
     - The commit decision is taken 555 cycles before the predicted strobe
   * - ``FRAME_MIN``
     - 1024
     - Smallest frame length with which the timer synchronizes
   * - Ramp limit
     - 8
     - ``ramp_log2`` values above 8 are used as 8

Timer state
-----------

The timer holds a flag ``sync``, a flag ``live``, a look-ahead count ``c``,
a period count ``q`` and its own copy of the window table and the path
enables (the *timer table*). ``F``, ``P``, the windows and ``ramp_log2``
below are fields of the timer table. After reset ``sync`` and ``live`` are
low and the timer table is all zero.

In every cycle ``t`` the timer moves to cycle ``t+1`` as follows.

While ``sync`` is low, the cycle of a frame strobe is a *first strobe*. It sets ``c = 555`` and ``q = 0``, clears ``live`` and sets ``sync``
when ``F`` is at least ``FRAME_MIN``. If an armed commit is taken at this
strobe (see below), the timer table is loaded first and its ``F`` decides.
Without a first strobe nothing changes.

While ``sync`` is high:

* If ``c = F - 1``, then ``c`` and ``q`` become 0 and ``live`` is set. This
  is the *boundary* cycle, in which the commit is decided.
* Otherwise ``c`` counts up by one, and ``q`` counts up by one or becomes 0
  when ``q = P - 1``. The pattern therefore restarts at every frame position
  0, and when ``P`` does not divide ``F`` the last period of the frame is cut
  short. With ``P = 0`` the pattern never repeats inside a frame.
* The strobe is predicted in the cycle with ``c = 554``. A strobe in any
  other cycle is a *mismatch*: it sets ``c = 555`` and ``q = 0`` and clears
  ``live``, as a first strobe does. A predicted cycle without a strobe is a
  *missing* strobe. The timer keeps counting on its prediction. A mismatch
  in a boundary cycle sets the count as above, but the commit is still
  decided in that cycle.
* When a commit taken in a boundary cycle brings an ``F`` below
  ``FRAME_MIN``, ``sync`` and ``live`` clear.

A commit taken in a boundary cycle is applied once, in the cycle after the
strobe that follows, and that strobe never takes it again. This holds also
when the commit has cleared ``sync``, so that the strobe is a first strobe
while ``COMMIT_ARMED`` still reads 1.

Because ``live`` clears at a first strobe and at a mismatch, every window
stays closed until the next frame position 0 after the timer has locked.

Window flag
-----------

In timer cycle ``t`` the raw flag is high when ``sync`` and ``live`` are high
and ``q`` lies inside one or more enabled windows. Window ``w`` contains
``q`` when:

* ``start < stop`` and ``start <= q < stop``, or
* ``start > stop`` and ``q >= start`` or ``q < stop``. Such a window spans the
  end of the period and continues at the start of the next one.

A window with ``start = stop`` is empty. Overlapping windows merge into one.
The flag of path ``p``, ``f(k)``, for the pair on ``dac_data`` in cycle
``k = t + 554``, is the raw flag ANDed with path ``p``'s enable in the timer
table.

Sideband fields
---------------

The sideband of each pair is a function of the sequence ``f`` and of ``H``,
the ramp length in cycles: ``H = 2^(ramp_log2 - 1)`` for ``ramp_log2`` from
1 to 8, and ``H = 0`` for ``ramp_log2 = 0``. ``ramp_log2`` here is the value
in the timer table of timer cycle ``k - 554``.

A *rising edge* is a cycle ``k0`` with ``f(k0) = 1`` and ``f(k0 - 1) = 0``.
Let ``k1`` be the first cycle after ``k0`` with ``f(k1) = 0``, so the run is
``n = k1 - k0`` cycles long. The run becomes a window when ``n >= 2H``, that
is when both ramps fit. A shorter run is dropped and leaves every field at
its idle value. For a window, with ``H`` and ``ramp_log2`` taken at ``k0``:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value at the DAC cycle ``k``
   * - ``window``
     - 1 for ``k0 <= k < k1``
   * - ``window_seq``
     - Toggles at ``k0`` and holds until the next window
   * - ``ramp``
     - ``DR_RAMP_UP`` for ``k0 <= k < k0 + H``, ``DR_RAMP_DOWN`` for
       ``k1 - H <= k < k1``, otherwise ``DR_RAMP_NONE``
   * - ``ramp_step``
     - ``k - k0`` in the up ramp, ``k - (k1 - H)`` in the down ramp,
       otherwise 0
   * - ``ramp_log2``
     - ``ramp_log2`` inside the window, 0 outside

The idle values are ``window = 0``, ``ramp = DR_RAMP_NONE``,
``ramp_step = 0`` and ``ramp_log2 = 0``. Before the first window after reset
``window_seq`` is 0. ``epoch`` is given under the commit rules below.

For example, with ``ramp_log2 = 3`` (``H = 4``), a window table entry from
100 to 110 and a strobe in cycle ``S``, the run covers DAC cycles
``S + 100`` to ``S + 109``. Cycles ``S + 100`` to ``S + 103`` carry the up
ramp with steps 0 to 3, ``S + 104`` and ``S + 105`` no ramp, and
``S + 106`` to ``S + 109`` the down ramp with steps 0 to 3. An entry from 100
to 107 would give a run of 7 cycles, shorter than 8, and no window.

A run that is cut by a frame boundary, a new table or a mismatch is handled
by the same rules, because they only look at ``f``. A window that spans the
end of the period runs on into the next period without an edge. A window
open across a frame boundary with a table change keeps the ``H`` it started
with.

Commit decision and apply
-------------------------

The commit is decided once per frame, in the boundary cycle ``D`` (the cycle
with ``c = F - 1``), which is 555 cycles before the predicted strobe
``S = D + 555``. A commit is *armed* in cycle ``D`` when
``STATUS.COMMIT_ARMED`` reads 1 and ``STATUS.COMMIT_TAKEN`` reads 0 in that
cycle.

* If it is armed and no pulse build of any path is busy, it is taken. The
  shadow window table, period, frame length, ramp length and path enables
  load into the timer table at the end of ``D``, so they make the flags from
  frame position 0 of the frame that starts at ``S``. Shadow writes are held
  from cycle ``D`` on.
* If it is armed and a build is busy, it is deferred whole and
  ``EVENT_STATUS.COMMIT_DEFERRED`` is set. It is decided again at the next
  boundary.

The decision sees every path's build through three registers, two on the
way to ``dr_cfr`` and one on the way back, and ``dr_regs`` registers the OR
of the paths once more. For a build requested by a write that takes effect
at the end of cycle ``w`` (the ``COMMIT_ARM`` write or a carrier write while
armed), ``dr_cfr`` sees ``build_start`` in ``w + 2``. With its
``build_busy`` low again from cycle ``f`` on, the decision counts the build
as busy in every cycle from ``w + 1`` to ``f + 1``. ``dr_regs`` covers the
cycles ``w + 1`` to ``w + 3``, before the path's flag can show the build, by
counting the cycles since its own request. A build that does not wait has
``f = w + 553``, so:

.. list-table:: Decision in cycle ``D`` after a build request in ``w``
   :header-rows: 1

   * - ``D - w``
     - Outcome
   * - 0
     - An arm misses the decision (see below). A carrier write is held if
       the commit is taken, and lands in the apply cycle for the next commit
   * - 1 to 554
     - Deferred
   * - 555 or more
     - Taken, unless another build is busy

A taken commit is applied in cycle ``X = S + 1``. In that cycle the active
copy of every shadow register is in use in every path, ``dr_duc`` sees its
``commit`` pulse, ``STATUS.COMMIT_ARMED`` and ``STATUS.COMMIT_TAKEN`` read 0,
``STATUS.EPOCH`` has toggled and ``IRQ_STATUS.COMMIT_APPLIED`` is set. Held
shadow writes take effect from ``X`` on. The apply cycle follows from the
decision alone, so a missing or mismatched strobe does not move it.

While ``sync`` is low, the decision is taken in the cycle of a first strobe
``S0`` with the same rules, and a taken commit is applied in ``X = S0 + 2``.
Its windows open from the following frame on, because ``live`` is low for
the rest of the first frame.

A commit that becomes armed while ``sync`` is high and ``c <= 554`` (between
a boundary and the strobe it predicts) has missed that boundary. It waits
for the next one, and ``EVENT_STATUS.TABLE_LATE`` is set.

The sideband ``epoch`` of every path is 0 after reset and toggles once per
applied commit. The first pair carrying the new value leaves ``dr_duc`` in
cycle ``X + 9``, which is the first output cycle that uses the new NCO step
(see the DUC section).

Status and interrupts
---------------------

Each event sets its bit in ``EVENT_STATUS`` and in ``IRQ_STATUS`` at the end
of the cycle named here, so the bits read 1 from the next cycle.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
     - ``EVENT_STATUS``
     - ``IRQ_STATUS``
   * - Commit deferred
     - ``D``, or a first strobe
     - 0
     - 9
   * - Window table late
     - The first cycle in which ``COMMIT_ARMED`` reads 1
     - 1
     - 10
   * - Strobe mismatch
     - The strobe cycle
     - 2
     - 11
   * - Strobe missing
     - The predicted cycle
     - 3
     - 12
   * - Commit applied
     - ``X - 1``
     - none
     - 8

``STATUS.SYNCHRONIZED`` reads ``sync``.

Receive window and switch point
-------------------------------

Each path also has a receive window and a receive switch point in ADC time.
The ADC sees the air a fixed time after the DAC drives it, and we describe
that with the signed offset ``o`` of the path's committed receive timing
(``RX_OFFSET``). The pair on ``adc_data`` in cycle ``k`` belongs to the
frame position of the pair on ``dac_data`` in cycle ``k - o``. With a
positive offset the ADC lags the DAC. The ADC frame boundary of a strobe
``S`` is therefore the pair on ``adc_data`` in cycle ``S + o``.

The top level registers the ADC inputs once, so ``dr_rx_path`` sees the pair
from ``adc_data`` cycle ``k`` in cycle ``k + 1``, together with the
``rx_side`` of that pair. All cycles below are cycles at ``dr_rx_path``.
``rx_side`` and ``rx_switch`` leave flops of ``dr_tdd``.

.. list-table:: Receive constants
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - Switch lead
     - 556
     - The switch point of boundary ``B`` is cycle ``B + 556 + o``
   * - Offset range
     - -512 to 468
     - ``RX_OFFSET`` values from 469 to 511 act as 468

Switch point
~~~~~~~~~~~~

Every boundary cycle ``B`` of the synchronized timer (``c = F - 1``, see
"Timer state") makes one switch point on every path, in cycle
``n = B + 556 + o``. Here ``o`` is the offset committed before ``B``, so a
commit taken in ``B`` moves the switch points of later boundaries, not this
one. The pair seen in cycle ``n`` is the one that was on ``adc_data`` in
cycle ``S + o``, where ``S = B + 555`` is the strobe that ``B`` predicts.
Over the legal offsets the switch point lies from ``B + 44`` to
``B + 1024``, always before the receive settings can change again.

In the cycle ``n`` of a switch point:

* ``side.frame_start`` is 1. It is 0 in every other cycle.
* The path becomes *receive live* if it was not, after reset or a
  resynchronization.
* The receive table takes effect: the timer table as it stands after ``B``
  (frame length, period, windows and the path's enable bit) and the path's
  committed receive timing (guards, continuous bit and offset).
* If a commit has been taken since the path's previous switch point,
  ``rx_switch`` is 1 and ``side.epoch`` toggles. The pair of cycle ``n`` is
  the first with the new epoch and the first that ``dr_rx_path`` handles
  with the new ``cfg``.

A boundary cycle whose strobe mismatches, or whose commit clears ``sync``,
makes no switch point. A missing strobe changes nothing, because the timer
keeps counting on its prediction.

Receive window
~~~~~~~~~~~~~~

The period position ``r`` of the path is 0 in the switch point cycle and
counts up by one per cycle. It becomes 0 after ``M - 1``, where ``M = P``
for a period ``P`` other than 0 and ``M = F`` for ``P = 0``, both from the
receive table. When the offset changes, the ADC frame between two switch
points is longer or shorter than ``F`` by the change, and ``r`` simply keeps
counting through it.

A window ``w`` of the receive table is *used* when it is enabled, its start
differs from its stop and the path's enable bit is set. Its length is
``L = stop - start`` when ``start < stop``, and ``L = stop - start + M``
otherwise. With ``g1 = guard_tx_rx`` and ``g2 = guard_rx_tx`` the guarded
window starts at ``lo = (start - g2) mod M`` and is ``E = L + g1 + g2``
positions long. Position ``r`` lies inside it when ``E >= M`` (it covers the
whole period) or when ``(r - lo) mod M < E``.

The receive window field of the pair in cycle ``m`` is 1 when the path is
receive live and one of these holds:

* the continuous bit is set,
* no window of the receive table is used, so the path has no TX windows,
* ``r`` lies inside no guarded window.

So the window opens ``g1`` positions after the end of each TX window and
closes ``g2`` positions before the start of the next. For example, with
``P = 1000``, one window from 100 to 200, ``g1 = 20``, ``g2 = 10`` and
``o = 300``, the guarded window covers positions 90 to 219. The receive
window is open from position 220 to 999 and from 0 to 89 of every period,
and the first pair of the open stretch after the strobe ``S`` is the one on
``adc_data`` in cycle ``S + 300 + 220``.

The guarded windows follow the table's windows, not the sideband, so a TX
run dropped because its ramps do not fit still closes the receive window.
The rule holds for used windows with start and stop at most ``M``. For other
tables the receive window is not specified.

Closed window
~~~~~~~~~~~~~

After reset every path is not receive live, ``side.epoch`` is 0 and no
switch point is pending. A resynchronization in cycle ``t`` (a first
strobe, a mismatching strobe, or a taken commit whose frame length clears
``sync``) cancels every switch point of every path from ``t + 3`` on. The
next switch point of each path comes from the first boundary of the newly
synchronized timer, and commits taken in the meantime stay pending for it.

What happens to the window in the meantime depends on the continuous bit of
the receive table in effect in cycle ``t + 2``:

* A path whose bit is clear (a TDD path) is not receive live from
  ``t + 3`` until its next switch point. The receive side has no
  look-ahead, so unlike the TX windows it closes at once instead of at the
  ADC time of the strobe.
* A path whose bit is set (held open for continuous reception) stays
  receive live, so its window field stays 1 in every cycle. Its samples
  keep flowing with the settings of its last switch point, because the
  realignment is a timing event of the transmit side that does not concern
  it. Only its switch points are cancelled, so ``side.frame_start`` stays 0
  and ``side.epoch`` keeps its value until the first switch point of the
  new timer, where switch points, epoch changes and the frame-start flag
  resume as usual.
* A path that is not receive live, after reset or a resynchronization,
  stays so until its next switch point, whatever the bit of a pending
  commit.

For example, a path committed with the continuous bit set and switch
points every frame sees a mismatching strobe. Its window field stays 1 and
no pair is dropped. A commit taken in the cycle before the mismatch (which
clears the continuous bit and retunes a carrier) stays pending, the path
keeps receiving with the old settings and the continuous bit, and both
take effect together at the first switch point of the resynchronized
timer, where ``side.epoch`` toggles and the window follows the new table
from then on.

Resynchronizations that follow each other closer than three cycles apart,
for example two mismatching strobes in consecutive cycles, each apply this
rule from their own cycle. The earliest one therefore decides: with
resynchronizations in ``t`` and ``t + 1``, every switch point from ``t + 3``
on is cancelled and every TDD path is not receive live from ``t + 3``. A
later one never reopens a window or brings back a switch point, and never
closes a continuous path. A switch point in ``t + 2`` or earlier still
happens, so the path is receive live in that cycle, and the continuous bit
that it applies decides whether the path closes in ``t + 3``.

Receive commit
~~~~~~~~~~~~~~

The receive pages (``dr_regs_rx``, behind ``dr_regs``) hold a committed
copy of each path's receive settings (``dr_rx_cfg_t``) beside the shadow
copy. They copy the shadow at the end of every cycle in which a commit is
taken (the decision cycle ``D``, or a first strobe that takes it), and this
copy drives ``cfg`` of ``dr_rx_path`` and the receive timing input of the
timer. ``cfg`` therefore
changes only at the end of a taking cycle, so it is stable from ``D + 1``
until the next take, which comes no earlier than the next boundary.

The receive side of a commit taken in ``D`` switches at the switch point of
``D`` itself, cycle ``D + 556 + o``, with ``o`` the offset committed before
it. This is the ADC frame boundary of the strobe ``S = D + 555`` whatever
the sign of the offset. With a negative offset the receive side switches
before the apply cycle ``X = D + 556`` of the transmit side, with ``o = 0``
in ``X`` and with a positive offset after it. Shadow writes are held from
``D`` to ``X`` as for every shadow register.

A commit taken at a first strobe switches at the switch point of the first
boundary of the timer, which also opens the receive window. If another
commit is taken in that boundary cycle, the switch point carries the later
commit only, just as the TX windows of the first commit never appear.
