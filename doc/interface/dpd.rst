Actuator
========

``dr_dpd_act`` is the look-up-table predistorter of one path. For each output
sample ``n`` it forms

.. code-block:: text

   y(n) = sum over enabled branches k of  x(n - m_k) * LUT_k[ b_k(n - l_k) ]

with up to eight branches (``CFG.branches``), sample delays ``m_k`` and bin
delays ``l_k`` from 0 to 15. The bin ``b_k`` is one of three magnitude
indices, chosen per branch by its index source: the own bin of the path,
the partner bin from the power of the other path of a dual-band pair, or
the joint bin from the mean power of both. Each branch has two banks of
coefficients and structure. The actuator reads from the active bank while
the other bank is loaded, and a commit swaps them between two output
samples.

Paths ``2k`` and ``2k + 1`` form pair ``k``. In pair mode (``pair`` high)
the two actuators exchange their powers and their pending flags, and every
bank swap is made by both in the same cycle.

Sample ``n`` counts composite samples, two per cycle: lane 0 of the pair on
``in`` in cycle ``t`` is sample ``2t`` and lane 1 is sample ``2t + 1``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 6 24 52

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and active-low asynchronous reset
   * - ``bypass``
     - in
     - 1
     - High when DPD is disabled on the path (``PATH_CTRL`` bit 0 low)
   * - ``frame_strobe``
     - in
     - 1
     - Frame strobe as registered at the port of ``dr_dfe``, applies a
       commit made with ``at_strobe`` set, or a pair swap
   * - ``pair``
     - in
     - 1
     - Pair mode of the path (``dr_path_cfg_t.pair``)
   * - ``pair_swap``
     - in
     - 1
     - Pair pulse of the loop, makes a pair swap in pair mode and is
       ignored otherwise
   * - ``pair_pending``
     - out
     - 1
     - Pending flag to the partner, from a flop
   * - ``partner_pending``
     - in
     - 1
     - The partner's ``pair_pending``, wired straight across
   * - ``partner_power``
     - out
     - ``dr_dpd_power_t``
     - Power of both gated lanes to the partner, from a flop
   * - ``partner_power_in``
     - in
     - ``dr_dpd_power_t``
     - The partner's ``partner_power``, wired straight across
   * - ``in``
     - in
     - ``dr_pair_t``
     - Actuator input, one pair per cycle
   * - ``out``
     - out
     - ``dr_pair_t``
     - Actuator output, ``DR_LAT_DPD`` (24) cycles after ``in``
   * - ``req_valid``, ``req_ready``, ``req``
     - in, out, in
     - 1, 1, ``dr_dpd_req_t``
     - LUT write, structure write or commit
   * - ``rsp_valid``, ``rsp``
     - out, out
     - 1, ``dr_dpd_rsp_t``
     - One response per accepted request, ``rsp.refused`` set when refused
   * - ``status``
     - out
     - ``dr_dpd_status_t``
     - Active bank, valid and pending flags per bank, pair wait
   * - ``saturation``
     - out
     - 1
     - High in a cycle in which a lane of ``out`` saturated

The request and response types are the type parameters ``req_t`` and
``rsp_t`` (defaults ``dr_dpd_req_t`` and ``dr_dpd_rsp_t``).

Window gating
-------------

The actuator first zeroes every input sample whose cycle has
``side.window`` low. We write ``x(n)`` for this gated sample. A window
starts in a cycle with ``side.window`` high in which either ``side.window``
was low in the cycle before, or ``side.window_seq`` differs from the cycle
before. Let ``s(n)`` be the first sample of the window that holds sample
``n``. A tap ``x(n - d)`` or ``b(n - d)`` is used only when sample ``n`` is
inside a window and ``n - d >= s(n)``. Any other sample tap reads zero, and
any other bin tap reads bin 0, whatever its index source. The window is
always the path's own.

At an on-edge every memory tap therefore reads zero, however short the gap
or the window before it was. Bin 0 is also the bin of a zero sample, and a
zero sample tap makes the branch product zero. For example, with
``m_0 = 15`` and only branch 0 enabled, the first 15 output samples of
every window are zero. Before the first cycle after reset, ``side.window``
counts as low.

Magnitude bins
--------------

The power of the gated sample is ``p(n) = I^2 + Q^2`` (unsigned, at most
``2^31``). The bin of a 32-bit unsigned power ``v`` is the largest ``k``
from 0 to 127 with ``k^2 * 2^16 <= v``. For ``p(n)`` this equals
``floor(128 * |x|)`` clipped to 127 exactly, with no rounding. Some edges as
examples:

.. list-table::
   :header-rows: 1

   * - Bin
     - Lowest power
     - Lowest ``|x|`` (full scale 1)
   * - 0
     - 0
     - 0
   * - 1
     - ``0x0001_0000``
     - 1/128
   * - 64
     - ``0x1000_0000``
     - 0.5
   * - 127
     - ``0x3F01_0000``
     - 127/128

Index sources
-------------

Every branch takes its bin from one of three indices, named by its index
source in the bank's structure. All three use the bin function above:

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Index
     - Source
     - Bin of
   * - Own ``b_O(n)``
     - 0 or 3
     - ``p(n)``
   * - Partner ``b_P(n)``
     - 1
     - ``P(n)``, the partner's power of sample ``n`` (32 bits)
   * - Joint ``b_J(n)``
     - 2
     - ``floor((p(n) + P(n)) / 2)``, with the sum exact in 33 bits

Here is an example. With ``p(n) = 0x1000_0000`` (bin 64) and ``P(n) =
0x0400_0001`` (bin 32), the joint power is ``0x0A00_0000`` and the joint
bin is 50, because ``50^2 * 2^16 = 0x09C4_0000`` and ``51^2 * 2^16 =
0x0A29_0000``.

Lane ``l`` of ``partner_power`` in cycle ``t + 3`` is ``p`` of lane ``l``
of the pair that was on ``in`` in cycle ``t``. ``partner_power_in`` is
registered on arrival, so ``P(n)`` of lane ``l`` of the pair on ``in`` in
cycle ``t`` is lane ``l`` of ``partner_power_in`` in cycle ``t + 3``, in pair mode or not. With the two
actuators of a pair wired straight across and both ``in`` ports carrying the
same sample time in the same cycle, ``P(n)`` is the partner's own ``p(n)``.
An unpaired path may still name the partner and joint sources, and then
simply sees its neighbour's signal, because the partner wires carry it in
every mode. Only the last path of a build with an odd path count has no
neighbour. It sees ``P(n) = 0``, so its partner bin is 0 and its joint bin
is the bin of ``floor(p(n) / 2)``.

Branch arithmetic
-----------------

A LUT entry is a ``dr_iq_t`` with signed Q2.14 I (bits 15:0) and Q
(bits 31:16), so ``0x4000`` is 1.0 and the range is -2 to just below 2.
For an enabled branch ``k`` of the bank in use, with tap sample ``A =
x(n - m_k)`` and entry ``L = LUT_k[b_k(n - l_k)]``, the product is exact:

.. code-block:: text

   re_k = A.i * L.i - A.q * L.q
   im_k = A.i * L.q + A.q * L.i

A disabled branch, and every branch at or above ``CFG.branches``,
contributes zero. The sums ``S_re`` and ``S_im`` over all branches are exact
(36 bits are enough). Each is rounded half up and saturated:

.. code-block:: text

   y.i = sat16( (S_re + 2^13) >>> 14 )
   y.q = sat16( (S_im + 2^13) >>> 14 )

where ``sat16`` clips to -32768 and 32767. The identity set is branch 0
enabled with ``m_0 = l_0 = 0``, own source and every entry ``0x4000``. It returns
``x(n)`` unchanged.

A lane saturates when ``y.i`` or ``y.q`` was clipped. ``saturation`` is high
in the cycle in which the saturated lane is on ``out``, only for a pair with
``out.side.window`` high and computed from the LUTs.

Output and latency
------------------

The pair on ``in`` in cycle ``t`` leaves on ``out`` in cycle ``t + 24``.
``out.side`` is ``in.side`` of cycle ``t``. Every output pair is computed in
one of two ways, chosen once per pair together with the bank (see below):

* LUT path, when ``bypass`` is low and the active bank is valid: ``y(n)``
  as above.
* Bypass otherwise: the gated input ``x(n)`` unchanged.

``out`` is zero in both lanes whenever ``out.side.window`` is low. During
reset and for the first 24 cycles after it, ``out`` is all zero, sideband
included.

Banks
-----

Each bank holds, for every branch, a 128-entry LUT (stored as two copies,
one per lane) and the branch structure ``dr_dpd_struct_t``: the enable bits,
``sample_delay`` (``m_k``), ``bin_delay`` (``l_k``) and ``source``, a
``dr_index_source_e`` per branch (own 0, partner 1, joint 2, the reserved
value 3 reads the own bin). The structure swaps together with the LUTs, so
a change of enables, delays or sources is as hitless as a change of
coefficients. After reset both structures are zero, so every branch indexes
by its own bin.

.. list-table::
   :header-rows: 1

   * - State
     - Reset value
     - Meaning
   * - ``active_bank``
     - 0
     - The bank the actuator reads
   * - ``bank_valid[b]``
     - 0
     - Bank ``b`` holds a complete load
   * - ``bank_pending[b]``
     - 0
     - Bank ``b`` was committed and waits for the strobe, or for the pair
       swap in pair mode

A bank becomes valid when its structure is written. A LUT write to a bank
clears its valid flag, so the structure write is the last step of a load:
write every bin of every branch that the new structure enables, then the
structure, then commit. LUT entries that were never written since reset are
undefined, and a valid bank must not enable a branch whose LUT was not
fully written.

The choice of bank and of the LUT path is made for both lanes of a pair at
once, in the cycle in which the pair is 19 cycles from ``out``. The pair on
``out`` in cycle ``u`` is computed with the values of ``active_bank``,
``bank_valid`` and ``bypass`` of cycle ``u - 19``. Every branch product of
the pair comes from that one bank, and so do the enables and delays.

Requests
--------

``req_ready`` is high in every cycle once ``rst_n`` has been high for one
cycle, and low during reset. A request is accepted when ``req_valid`` and
``req_ready`` are both high. It is decided against the state at the start of
the cycle in which it is accepted, its effect is in place from the next
cycle, and its response (``rsp_valid`` high, ``rsp.refused``) comes exactly
one cycle after acceptance. There is no response backpressure.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - ``op``
     - Fields used
     - Accepted outcome
   * - ``DR_DPD_OP_LUT``
     - ``bank``, ``branch``, ``bin``, ``value``
     - Entry ``bin`` of branch ``branch`` in bank ``bank`` becomes
       ``value`` (both lane copies), ``bank_valid[bank]`` clears
   * - ``DR_DPD_OP_STRUCT``
     - ``bank``, ``structure``
     - The structure of bank ``bank`` becomes ``structure``,
       ``bank_valid[bank]`` sets
   * - ``DR_DPD_OP_COMMIT``
     - ``bank``, ``at_strobe``
     - ``at_strobe`` low and ``pair`` low: ``active_bank`` becomes ``bank``
       at once. ``at_strobe`` high, or ``pair`` high:
       ``bank_pending[bank]`` sets

A request is refused, and changes nothing, in these cases:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - ``op``
     - Refused when
   * - LUT or structure write
     - ``bank`` is the active bank, or ``bank`` is pending, or (LUT write
       only) ``branch`` is at or above ``CFG.branches``
   * - Commit
     - ``bank`` is the active bank, or ``bank`` is not valid, or any bank
       is pending
   * - Any other ``op``
     - Always

Enable bits at or above ``CFG.branches`` in a structure write are stored
but have no effect.

Frame strobe
------------

In a cycle with ``frame_strobe`` high and ``pair`` low, a bank that was
pending at the start of the cycle becomes the active bank and its pending
flag clears, both from the next cycle. A commit with ``at_strobe`` accepted
in the strobe cycle itself becomes pending and waits for the following
strobe. ``pair_swap`` has no effect while ``pair`` is low.

Pair swap
---------

In pair mode every swap is a pair swap. A committed bank becomes pending
whatever ``at_strobe`` says, and it swaps in only together with a pending
bank of the partner. Both actuators decide from the same two flags, each
one cycle old, so they swap in the same cycle. With ``pair``, ``pending``
(any ``bank_pending`` bit) and ``swap`` taken in cycle ``t``:

.. code-block:: text

   pair_pending(t + 1) = pair(t) and pending(t) and not swap(t)
   swap(t)             = pair(t) and pair_pending(t) and partner_pending(t)
                         and (frame_strobe(t) or pair_swap(t))

A swap in cycle ``t`` makes the pending bank active and clears the pending
flag, both from cycle ``t + 1``, exactly as a strobe does out of pair mode.
The loop commits both paths and then sends its pulse, and software commits
both paths and waits for the frame strobe. Both events swap a pair whose
two flags are set, so a strobe that falls between the loop's commits and
its pulse makes the swap itself, and the pulse then finds nothing pending.
A pulse or strobe that finds only one flag set changes nothing. For the
pulse to swap, it must reach the actuators at least two cycles after the
later of the two commits was accepted.

The pair bit is judged in every cycle. A bank made pending in pair mode that
is still pending when ``pair`` falls swaps at the next strobe, alone. A bank
made pending with ``at_strobe`` before ``pair`` rose waits for the partner
like any other.

Here is an example. Paths 0 and 1 are in pair mode, and software commits
bank 1 on path 0 in cycle 100 and on path 1 in cycle 110, both with
``at_strobe`` low. The next frame strobe is in cycle 500.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - Path 0
     - Path 1
   * - 100
     - Commit of bank 1 accepted
     -
   * - 101
     - ``bank_pending[1]`` set, response
     -
   * - 102
     - ``pair_pending`` and ``pair_wait`` high
     -
   * - 110
     -
     - Commit of bank 1 accepted
   * - 111
     -
     - ``bank_pending[1]`` set, response
   * - 112
     - ``partner_pending`` high
     - ``pair_pending`` high, ``pair_wait`` stays low
   * - 113
     - ``pair_wait`` low
     -
   * - 500
     - Strobe, swap
     - Strobe, swap
   * - 501
     - ``active_bank`` 1, nothing pending, ``pair_pending`` low
     - The same
   * - 520
     - First output pair from bank 1
     - First output pair from bank 1

Orders
------

These cases meet on the bank state. Each has one outcome.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Case
     - Outcome
   * - Write aimed at the active bank
     - Refused
   * - Write aimed at the pending bank
     - Refused, until the strobe has made it active (then refused as
       active)
   * - Commit of the already active bank
     - Refused
   * - Commit while another commit is pending
     - Refused, the pending commit stands
   * - Write in the cycle of an immediate swap (the cycle after the
       commit was accepted)
     - Decided against the new state, so a write to the bank that was
       just released is accepted
   * - Write in the cycle of the strobe that applies a pending commit
     - Decided against the old state, so both banks refuse it
   * - Commit with ``at_strobe`` in the cycle of a frame strobe
     - Pending until the next strobe
   * - Commit of a bank whose LUTs were written after its structure
     - Refused, the bank is not valid
   * - Commit in pair mode, on one path of the pair
     - Pending until the partner also has a pending bank and a strobe or
       pair pulse follows
   * - Commit in the cycle of a pair swap
     - Refused, a bank is pending at the start of the cycle
   * - Frame strobe and pair pulse in the same cycle
     - One swap
   * - Pair pulse or strobe with only one path of the pair pending
     - No change, the bank stays pending
   * - ``pair`` falls while a bank is pending
     - The bank swaps alone at the next strobe

Timing examples
---------------

An immediate commit accepted in cycle ``r`` makes ``active_bank`` change in
cycle ``r + 1``. The first pair on ``out`` computed from the new bank leaves
in cycle ``r + 20``, and every pair before it is wholly from the old bank.
That first pair entered ``in`` in cycle ``r - 4``.

A pending commit applied by a strobe in cycle ``f`` likewise gives the
first pair from the new bank on ``out`` in cycle ``f + 20``.

After reset both banks are invalid, so the actuator is in bypass whatever
``bypass`` says. A first load goes to bank 1 (bank 0 is active). For
example, software loads the identity set into bank 1 with 128 LUT writes to
branch 0, one structure write with only branch 0 enabled and zero delays,
and a commit of bank 1.

Status
------

``status.active_bank``, ``status.bank_valid`` and ``status.bank_pending``
show the state registers, so a request's effect is visible in ``status`` in
the cycle of its response. ``status.pair_wait`` shows that a bank is pending
in pair mode and the partner's flag was low. It is a register, so it lags
by one cycle:

.. code-block:: text

   pair_wait(t + 1) = pair(t) and pending(t) and not swap(t) and not partner_pending(t)
