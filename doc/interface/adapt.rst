Adaptation engine
=================

One adaptation engine serves all eight paths. An iteration works on one path
at a time. ``dr_loop`` points the observation switch at the path, ``dr_cap``
records the actuator input of that path (the reference ``u``) and the
observation ``y`` side by side, ``dr_align`` lines the two up and normalizes
the gain, ``dr_corr`` builds the normal equations of the least-squares fit,
``dr_solve`` solves them, and ``dr_loop`` applies a damped update, rebuilds
the path's look-up tables in the idle bank and commits them. The units hand
over through valid/ready request and response structs from ``dr_pkg``.

The engine is one module, ``dr_adapt``, instanced once in ``dr_dfe``, and
every unit below is built.

Flow of one iteration
---------------------

#. ``dr_loop`` picks the next enabled path in round robin. It skips a path
   that is disabled, has DPD off, has PA protection latched or has a bank
   swap pending. A pair is visited as one unit in the slot of its even path
   (see `Pair visits`_).
#. It sets ``obs_select`` to the path, raises ``obs_select_valid`` and
   waits ``SWITCH_SETTLE`` cycles.
#. It arms ``dr_cap``, which records both streams inside the TX window. A
   rejected capture is retried up to ``CAP_RETRIES`` times, then the path is
   left for this round.
#. ``dr_align`` finds the integer and fractional delay and the gain, and
   streams aligned pairs.
#. ``dr_corr`` accumulates the Gram matrix ``G`` and the vector ``b``, and
   the two energies that give the NMSE of the set that was active during the
   capture. ``dr_loop`` judges that set as described in its section below.
#. ``dr_solve`` returns the update ``dc``, or fails.
#. ``dr_loop`` forms ``c + mu * dc``, evaluates every enabled branch at the
   128 bin centres, writes the idle bank and commits it.

.. list-table:: Cycle budget, N = 8,192 samples and K = 32 coefficients
   :header-rows: 1

   * - Phase
     - Unit
     - Budget (cycles)
   * - Integer lag
     - ``dr_align``
     - 75,000
   * - Fractional lag, gain and phase
     - ``dr_align``
     - 25,000
   * - Gram matrix and vector
     - ``dr_corr``
     - 290,000
   * - Solve
     - ``dr_solve``
     - 60,000
   * - Update, LUT regeneration and commit
     - ``dr_loop``
     - 30,000
   * - End of capture to commit
     - all
     - 600,000 required, 480,000 planned

Model and basis
---------------

The predistorter is a generalized memory polynomial in look-up-table form.
Branch ``k`` has a sample delay ``m_k``, a bin delay ``l_k`` and an order
``P_k``, and the orders of the enabled branches add up to at most 32. The
basis functions are

``phi(k,p)(n) = u(n - m_k) * r(n - l_k)^p`` for ``p`` from 0 to ``P_k - 1``

where ``r(n)`` is the centre of the actuator bin of ``u(n)``, that is
``r = (b + 1/2) / 128`` with ``b`` the actuator's bin of ``|u(n)|``. Because
the magnitude is quantized exactly as the actuator quantizes it, the fitted
model is what the actuator applies, up to the rounding of the powers of
``r`` to 16 bits (see `dr_corr`_). The coefficients are numbered
branch by branch, lowest branch first and lowest power first within a
branch, giving the index ``t`` from 0 to ``K - 1``.

A set ``c`` is loaded into branch ``k`` as ``LUT_k[b] = sum_p c(k,p) * r_b^p``
for every bin ``b``. The identity set has ``c(0,0) = 1`` on branch 0 with
``m_0 = l_0 = 0`` and every other coefficient zero, so ``LUT_0`` is 1.0
(``0x4000``) in every bin.

dr_solve
--------

``dr_solve`` solves ``(G + lambda I) dc = b`` for ``K`` unknowns, ``K`` from
1 to 32. ``G`` is ``K x K`` Hermitian and is delivered as its lower triangle.
The regularization is ``lambda = rho * trace(G) / K``. The solver factors
``A = G + lambda I = L L^H`` in place (Cholesky), then solves ``L y = b`` and
``L^H dc = y``. It runs in floating point on one pipelined complex
multiply-accumulate unit and the shared reciprocal square root
``dr_rsqrt``. It needs no divider, because ``1 / L_jj`` is the reciprocal
square root of the pivot.

Floating-point format
~~~~~~~~~~~~~~~~~~~~~

``dr_float_t`` is 32 bits wide. Bit 31 is the sign, bits 30:23 hold an 8-bit
exponent ``E`` with bias 127, and bits 22:0 hold the fraction ``F`` below a
hidden one, so the significand has 24 bits. ``E = 0`` is zero whatever ``F`` holds. Every other
``E``, 255 included, is a normal number ``(-1)^s * (1 + F / 2^23) *
2^(E - 127)``. There are no subnormals, infinities or NaNs. A complex float
``dr_cfloat_t`` has the real part in bits 31:0 and the imaginary part in
bits 63:32.

Every add, subtract and multiply is rounded to nearest, ties to even. A
result whose exponent would exceed 255 saturates to the largest magnitude
(``E = 255``, ``F`` all ones) with its sign and sets the overflow flag of the
solve. A result whose exponent would fall below 1 is flushed to zero, which
is not flagged. Both range checks are made after rounding. The unit roundoff is ``u = 2^-24``.

Ports
~~~~~

``dr_solve`` has the parameters ``CFG`` (``dr_cfg_t``, ``CFG.coeffs`` must
be a power of two up to 32), ``req_t`` (``dr_solve_req_t``) and ``rsp_t``
(``dr_solve_rsp_t``).

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``req_valid``, ``req_ready``, ``req``
     - in, out, in
     - ``req_t``
     - Entry writes and the run command
   * - ``rsp_valid``, ``rsp_ready``, ``rsp``
     - out, in, out
     - ``rsp_t``
     - Solution beats or the failure beat
   * - ``solve_cycles``
     - out
     - 32
     - Cycles of the last solve, for ``SOLVE_CYCLES``
   * - ``root_valid``, ``root_value``
     - in
     - 1, ``dr_float_t``
     - A reciprocal square root for ``dr_loop``, only while idle
   * - ``root_done``, ``root_inverse``
     - out
     - 1, ``dr_float_t``
     - Its result

Inputs
~~~~~~

Requests are ``dr_solve_req_t`` beats. ``op`` selects the beat type.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - ``op``
     - Meaning
   * - ``DR_SOLVE_MATRIX``
     - Writes ``G[row][col]`` from ``value``. Only ``row >= col`` is valid.
       The imaginary part of a diagonal entry is ignored.
   * - ``DR_SOLVE_VECTOR``
     - Writes ``b[row]`` from ``value``.
   * - ``DR_SOLVE_RUN``
     - Starts a solve of size ``size`` with ``matrix_exp``, ``vector_exp``,
       ``rho`` and ``pivot_floor``.

The entries are block floating point. A matrix entry is
``(re + j im) * 2^matrix_exp`` and a vector entry is
``(re + j im) * 2^vector_exp``, with ``re`` and ``im`` signed 32-bit
integers and the exponents signed 8-bit. Writes can come in any order, and a
later write to the same entry replaces the earlier one. Every entry with
``row`` and ``col`` below ``size`` must be written between two runs, because
the factorization overwrites the matrix in place. An entry that was not
written holds what the previous solve left, and the result is then
unspecified.

``rho`` and ``pivot_floor`` are non-negative ``dr_float_t`` values. The
solver computes ``m = trace(G) / K`` from the real parts of the diagonal,
``lambda = rho * m`` and the absolute floor ``f = pivot_floor * m``. For
``K`` a power of two ``1/K`` is exact, otherwise it is ``1/K`` rounded to
the float format.

Pivot floor
~~~~~~~~~~~

Column ``j`` of the factorization has the pivot
``d_j = A_jj - sum_{k<j} |L_jk|^2``. If ``d_j`` is zero or negative, or
``d_j <= f``, the solve fails at that column. It stops, sends exactly one
response beat with ``failed`` set and ``index = j``, and gives no solution.
``dr_loop`` then makes no update.

The pivot is computed in the float format, so near the floor the outcome
can go either way. With ``A_j`` the leading ``j x j`` block of ``A`` and
``a_j`` the first ``j`` entries of row ``j``, the computed pivot stays
within ``e_j = 4 * K^2 * u * |m| * (1 + |A_j^-1 a_j|^2)`` of the exact one.
A test checks the flag only where every exact pivot up to the failing
column differs from ``f`` by at least ``f / 2`` and at least ``e_j``.

Outputs
~~~~~~~

A successful solve returns ``K`` beats of ``dr_solve_rsp_t`` in index order
0 to ``K - 1``, with ``last`` on the final beat.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``index``
     - Coefficient index ``t``, or the failing column
   * - ``last``
     - Last beat of the response
   * - ``failed``
     - The pivot floor was hit, ``value`` is zero
   * - ``overflow``
     - An operation of this solve saturated (see the format above)
   * - ``value``
     - ``dc[t]`` as ``dr_cfloat_t``, scaled by ``2^(vector_exp - matrix_exp)``

The output scaling follows the range rules of the format. A scaled exponent
of exactly 255 is kept, and a larger one saturates and sets ``overflow`` on
that beat and on every later beat of the solve.

Against the exact solution ``dc_exact`` of the regularized system built from
the same integer entries, the error is bounded in the 2-norm as
``|dc - dc_exact| / |dc_exact| <= 8 * (K + 2) * u * kappa(A)``, where
``kappa(A)`` is the condition number of ``A = G + lambda I``. The two extra
terms cover the reciprocal square root, which is truncated to 24 bits and
is applied twice to every unknown. A solve with ``overflow`` set is outside
this bound.

Timing and handshake
~~~~~~~~~~~~~~~~~~~~

``req_ready`` is high while the solver is idle, so matrix and vector writes
are taken one per cycle. It is low during reset and in the first cycle after
``rst_n`` rises, and a beat offered then is taken in the next cycle. From the
``DR_SOLVE_RUN`` handshake until its last response beat has been taken,
``req_ready`` is low. A ``DR_SOLVE_RUN`` with ``size`` outside 1 to 32 is
not allowed. The response holds ``rsp_valid`` and its value until
``rsp_ready``. For ``K = 32`` with ``rsp_ready`` held high, the last
response beat comes at most 60,000 cycles after the ``DR_SOLVE_RUN``
handshake. A reset in the middle of a solve abandons it with no response,
and the solver is idle afterwards.

The loop borrows the solver's reciprocal square root for its NMSE and gain
ratios. A ``root_valid`` pulse with a positive ``root_value`` (exponent
field not zero, sign clear) is allowed only while ``req_ready`` is high and
no earlier root is outstanding. ``root_done`` is high for one cycle 20
cycles later, with ``root_inverse`` equal to ``1 / sqrt(root_value)`` as the
pivots get it. No request may be offered while a root is outstanding.

Engine ports and hand-overs
---------------------------

The engine is one module, ``dr_adapt``, instanced once in ``dr_dfe``. It
holds ``dr_cap``, ``dr_align``, ``dr_corr``, ``dr_solve``, ``dr_loop`` and
the engine's register block ``dr_adapt_regs``. Its parameters are ``CFG``,
``reg_req_t`` (``dr_reg_req_t``), ``reg_rsp_t`` (``dr_reg_rsp_t``),
``dpd_req_t`` and ``dpd_rsp_t``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 20 42

   * - Port
     - Dir
     - Type
     - Description
   * - ``reg_req_valid``, ``reg_req_ready``, ``reg_req``
     - in, out, in
     - ``reg_req_t``
     - Register and capture-buffer accesses forwarded by ``dr_regs``
   * - ``reg_rsp_valid``, ``reg_rsp``
     - out, out
     - ``reg_rsp_t``
     - One response per request, one or more cycles after it, no
       backpressure
   * - ``capture_tap``
     - in
     - ``dr_pair_t [P]``
     - Actuator input of every path with its sideband
   * - ``path_cfg``
     - in
     - ``dr_path_cfg_t [P]``
     - Active path configuration, for the enables and ``TX_GAIN``
   * - ``dpd_status``, ``protect``
     - in
     - ``[P]``
     - Actuator bank state and latched PA protection of every path
   * - ``dpd_req_valid``, ``dpd_req_ready``, ``dpd_req``
     - out, in, out
     - ``[P]``, ``[P]``, ``dpd_req_t``
     - The loop's actuator requests, one path at a time
   * - ``dpd_rsp_valid``, ``dpd_rsp``
     - in
     - ``[P]``
     - Actuator responses
   * - ``dpd_lock``
     - out
     - ``[P]``
     - The loop is loading the idle bank of the path
   * - ``obs_*``, ``obs1_*``
     - 
     - 
     - The ports of both observation receivers of ``dr_dfe``
   * - ``pair_swap``
     - out
     - ``[P]``
     - Pair swap pulse of a pair load, high for one cycle on both paths of
       the pair in the same cycle and from a flop. Each path registers it
       the same number of times on its way to the actuator
   * - ``event_pulse``
     - out
     - ``dr_adapt_event_t``
     - One-cycle loop events, ``IRQ_STATUS`` bits 16 to 23

Inside the engine the units hand over as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - From, to
     - Types
     - Rule
   * - ``dr_loop`` to ``dr_cap``
     - ``dr_cap_req_t``, ``dr_cap_rsp_t``
     - One response per request, after the last sample or at the reject
   * - ``dr_align`` to ``dr_cap``
     - ``dr_cap_rd_req_t``, ``dr_cap_rd_rsp_t``
     - A read issued in cycle ``t`` returns both samples in cycle
       ``t + DR_CAP_RD_LAT``. Reads of ``dr_align`` are never stalled
   * - ``dr_adapt_regs`` to ``dr_cap``
     - ``sw_*``, ``hold`` from ``dr_adapt``
     - Software reads, refused while the loop phase holds the buffers
   * - ``dr_loop`` to ``dr_align``
     - ``dr_align_req_t``, ``dr_align_rsp_t``
     - After the response ``dr_align`` serves every pass that ``dr_corr``
       asks for, until its next request
   * - ``dr_align`` to ``dr_corr``
     - ``dr_align_pair_t``
     - ``pass_valid``/``pass_ready``, then pairs with ``last``
   * - ``dr_loop`` to ``dr_corr``
     - ``dr_corr_req_t``, ``dr_corr_rsp_t``
     - The basis of the path, snapshotted at arm
   * - ``dr_corr``, ``dr_loop`` to ``dr_solve``
     - ``dr_solve_req_t``, ``dr_solve_rsp_t``
     - ``dr_corr`` sends the entries, then ``dr_loop`` sends
       ``DR_SOLVE_RUN`` after the ``dr_corr`` response
   * - ``dr_loop`` to ``dr_solve``
     - ``root_*``
     - Reciprocal square roots of the judgement and the ``G_ref`` rescale,
       while the solver is idle
   * - ``dr_adapt_regs`` to ``dr_loop``
     - ``dr_adapt_cfg_t``, ``dr_loop_cmd_t``, ``dr_adapt_status_t``
     - Settings, coefficient and reference-gain writes, status and events

``dr_align_rsp_t.magnitude`` is ``|g|``. With ``ref_gain`` zero in the
request, ``dr_align`` uses ``g_hat = g`` and ``dr_loop`` takes ``|g|`` as
the path's ``G_ref``.

Software and the loop on one actuator
-------------------------------------

Software requests (``LUT_DATA``, ``STRUCT_WRITE``, ``DPD_COMMIT``) and the
loop's requests reach a path's actuator through one arbiter in ``dr_path``.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Case
     - Outcome
   * - Software request while ``dpd_lock`` of the path is high
     - Refused without reaching the actuator. The write answers ``SLVERR``
       and sets the matching ``DPD_REFUSED`` bit
   * - Software and loop requests offered in one cycle, lock low
     - The loop's request goes first, the software request follows
   * - A loop request refused by the actuator (software made a bank
       pending)
     - The iteration is abandoned with no commit, and the path is skipped
       until the pending swap has happened
   * - A capture whose bank tag is not the bank the loop last committed on
       the path (software committed another bank)
     - No judgement and no update. The loop regenerates its active set
       into the idle bank and commits it
   * - ``COEFF_LOAD`` apply while the loop works on the path
     - Taken after the iteration's commit, before the next capture of the
       path. The set becomes the active set and is not judged as newer

The arbiter holds one software request in a register, so the ready it
returns to ``dr_regs`` comes from a flop and never follows the loop in the
same cycle. The ready is high while the register is empty. A request taken
into it at the clock edge that ends cycle ``h`` is offered to the actuator
from cycle ``h + 1`` on, in every cycle in which neither ``dpd_lock`` nor a
loop request is high, until the actuator accepts it. It is refused, without
reaching the actuator, in the first cycle from ``h + 1`` on in which
``dpd_lock`` is high. The answer comes in the cycle after the acceptance or
the refusal, and the register is empty again from that answer cycle on.
Compared with an arbiter without the register, every software actuator
access answers one cycle later.

``dpd_lock`` rises when the loop starts a load, ahead of its first actuator
request, and falls in the cycle after the response to its commit (see
`Loads`_).

dr_cap
------

``dr_cap`` records the reference ``u`` (the actuator input of one path) and
the observation ``y`` side by side in two buffers of 8,192 samples. A
request arms one capture. The capture waits for the next TX window on its
path, starts a programmed number of cycles after the ramp-up, writes two
samples of each buffer per cycle and answers with a status, the actuator
bank that was active and the mean reference power. Afterwards ``dr_align``
reads both buffers, one sample of each per cycle. Software can read them
through the engine's register block while the engine does not hold them.

It has the parameters ``CFG``, ``req_t`` (``dr_cap_req_t``), ``rsp_t``
(``dr_cap_rsp_t``), ``rd_req_t`` (``dr_cap_rd_req_t``) and ``rd_rsp_t``
(``dr_cap_rd_rsp_t``). ``CFG.capture_depth`` must be ``2^DR_CAP_ADDR_W``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 18 44

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``req_valid``, ``req_ready``, ``req``
     - in, out, in
     - ``req_t``
     - Arms one capture
   * - ``rsp_valid``, ``rsp_ready``, ``rsp``
     - out, in, out
     - ``rsp_t``
     - Status, bank tag and mean reference power
   * - ``capture_tap``
     - in
     - ``dr_pair_t [P]``
     - Actuator input of every path with its sideband
   * - ``protect``
     - in
     - ``[P]``
     - Latched PA protection of every path
   * - ``gain_change``
     - in
     - ``[P]``
     - One-cycle pulse when a new ``TX_GAIN`` of the path becomes active
   * - ``dpd_status``
     - in
     - ``dr_dpd_status_t [P]``
     - Actuator bank state, ``active_bank`` is the bank tag
   * - ``obs_data``, ``obs_valid``, ``obs_overrange``
     - in
     - ``[2][32]``, 1, 1
     - Observation receiver 0, lane 0 is the earlier sample
   * - ``obs1_data``, ``obs1_valid``, ``obs1_overrange``
     - in
     - ``[2][32]``, 1, 1
     - Observation receiver 1, used by pair captures only
   * - ``pair``
     - in
     - ``[P]``
     - Committed pair bit of every path, through a register of
       ``dr_adapt``
   * - ``rd_valid``, ``rd_req``, ``rd_rsp``
     - in, in, out
     - ``rd_req_t``, ``rd_rsp_t``
     - Reads of ``dr_align``, one sample of each buffer
   * - ``hold``
     - in
     - 1
     - The engine holds the buffers, software reads are refused
   * - ``sw_valid``, ``sw_ready``, ``sw_addr``
     - in, out, in
     - 1, 1, 14
     - Software read, bit 13 selects the observation buffer, bits 12:0 the
       sample
   * - ``sw_rsp_valid``, ``sw_rsp_error``, ``sw_rsp_data``
     - out, out, out
     - 1, 1, 32
     - One response per software read, no backpressure
   * - ``busy``
     - out
     - 1
     - A capture is armed or running

Every input is sampled in the same clock, so below "cycle ``c``" means the
values at the ports of ``dr_cap`` in cycle ``c``. Lane ``l`` of a pair in
cycle ``c`` is stream sample ``2c + l``. ``P`` is ``CFG.paths``.

Request
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``path``
     - Path to capture, below ``P``
   * - ``length_log2``
     - ``L``, from 10 to 13, and the capture holds ``N = 2^L`` samples of
       each stream. The loop's clamp at its settings snapshot keeps ``L``
       in that range, and ``dr_cap`` asserts it
   * - ``trigger_offset``
     - Cycles from the end of the ramp-up to the first sample
   * - ``loop_delay``
     - ``D``, samples by which the observation starts after the reference.
       Odd values are allowed
   * - ``power_floor``
     - Mean reference power below which the capture is rejected, in the
       power code

Trigger
~~~~~~~

Let the request handshake be in cycle ``h``. The sideband below is
``capture_tap[path].side``.

#. The capture waits for the first *on-edge* ``W >= h + 2``, a cycle in
   which ``window`` is 1 and, in cycle ``W - 1``, ``window`` was 0 or
   ``window_seq`` had the other value. A window that opened in ``h + 1`` or
   earlier is therefore not used.
#. The end of the ramp-up ``E`` is the first cycle from ``W`` on in which
   ``ramp`` is not ``DR_RAMP_UP``. With the TDD timer's sideband this is
   ``W + H``, and ``E = W`` when the window has no ramp.
#. The first reference sample is in cycle ``S = E + trigger_offset``.

A capture that sees no on-edge in the ``2^22`` cycles ``h + 2`` to
``h + 2^22 + 1`` is rejected with ``DR_CAP_WINDOW_END`` in cycle
``h + 2^22 + 1``. That is a little more than a 10 ms frame, so a path
without windows cannot hold the loop.

For example, with a request in cycle 1,000, a window whose on-edge reaches
the tap in cycle 1,300 with ``H = 4`` and ``trigger_offset = 10``, the ramp
ends at ``E = 1,304`` and the first pair is taken in ``S = 1,314``.

Samples
~~~~~~~

Reference sample ``n``, for ``n`` from 0 to ``N - 1``, is lane ``n mod 2``
of ``capture_tap[path]`` in cycle ``S + floor(n / 2)``. It is stored at
reference buffer address ``n``.

Observation sample ``n`` is stream sample ``2S + D + n`` of ``obs_data``,
that is lane ``(D + n) mod 2`` in cycle ``S + floor((D + n) / 2)``. It is
stored at observation buffer address ``n``. With ``D = 0`` the two samples
at one address arrived in the same cycle and lane. With ``D = 5``,
observation sample 0 is lane 1 of cycle ``S + 2`` and sample 1 is lane 0 of
cycle ``S + 3``.

The last sample of either buffer is in cycle
``C = S + ceil(D / 2) + N / 2 - 1``. For ``N = 8,192`` and ``D = 5`` that is
``S + 4,098``.

At the ports of ``dr_dfe``, observation sample ``n`` is ``obs_data`` stream
sample ``2S + D + n``, with ``S`` the cycle in which reference sample 0 is at
the actuator input.

Reject causes
~~~~~~~~~~~~~

Each cause is checked in every cycle of its range.

.. list-table::
   :header-rows: 1
   :widths: 24 24 52

   * - Status
     - Cycles checked
     - Cause
   * - ``DR_CAP_OVERRANGE``
     - ``S + floor(D / 2)`` to ``C``
     - ``obs_valid`` is 1 and either ``obs_overrange`` is 1 or a lane that
       carries an observation sample has I or Q at -32768 or 32767
   * - ``DR_CAP_OBS_INVALID``
     - ``S + floor(D / 2)`` to ``C``
     - ``obs_valid`` is 0
   * - ``DR_CAP_WINDOW_END``
     - ``W`` to ``S + N / 2 - 1``
     - ``window`` is 0, ``window_seq`` differs from its value in ``W``, or
       ``ramp`` is ``DR_RAMP_DOWN``. Also the time-out above
   * - ``DR_CAP_PROTECT``
     - ``S`` to ``C``
     - ``protect[path]`` is 1
   * - ``DR_CAP_GAIN_CHANGE``
     - ``S`` to ``C``
     - ``gain_change[path]`` is 1
   * - ``DR_CAP_BANK_CHANGE``
     - ``S + 1`` to ``C``
     - ``dpd_status[path].active_bank`` differs from its value in ``S``
   * - ``DR_CAP_LOW_POWER``
     - after ``C``
     - No other cause was found and the mean reference power of one of the
       four quarters of the capture is below ``power_floor``
   * - ``DR_CAP_PAIR_CHANGE``
     - ``h + 1`` to ``C``
     - ``pair[path]`` differs from its value in cycle ``h`` (see `Pair
       captures`_)

The capture is rejected in the first cycle ``c`` in which any cause holds.
When several hold in that cycle, the lowest status code wins, which is the
order of the table with ``DR_CAP_LOW_POWER`` (5) judged last, after ``C``.
The low-power rule is judged only when the capture has run to ``C`` without
another cause. Full scale counts only for samples that
belong to the capture. With an odd ``D``, lane 0 of cycle
``S + floor(D / 2)`` and lane 1 of cycle ``C`` are not looked at, while
``obs_valid`` and ``obs_overrange`` still count in both cycles.

A reject stops the capture at once. Samples of cycle ``c`` and later are not
written, and the samples of earlier cycles stay in the buffers. The one
exception is lane 1 of cycle ``c - 1`` with an odd ``D``, which is written
together with lane 0 of cycle ``c`` and so is lost as well. A rejected
capture is never used. It does not judge a set, does not fix the reference
gain and does not start a solve.

The low-power rule covers an empty symbol. Suppose a good set is active and
the capture falls in a symbol with no allocated resource blocks. Then ``u``
is near zero, the measured NMSE is dominated by receiver noise, and without
the rule the loop would call the good set diverged and roll it back, or fix
the reference gain from noise. With the floor, the capture is rejected and
retried.

The floor is applied to each quarter on its own, because a capture can
straddle the end of an empty symbol and a mean over the whole capture would
let its loaded part lift the empty part above the floor. Quarter ``q``, for
``q`` from 0 to 3, holds reference samples ``q N / 4`` to
``(q + 1) N / 4 - 1``, and its mean is ``floor(sum (I^2 + Q^2) / (N / 4))``
over those samples. The capture is rejected when any of the four means is
below ``power_floor``. For example, with ``N = 1,024``, samples 0 to 199 at
zero, the rest at the power code 400,000 and a floor of 300,000, the whole
mean is 321,875 but quarter 0 has 56 loaded samples and a mean of 87,500, so
the capture is rejected. With the first 25 samples at zero instead, quarter 0
has a mean of 360,937 and the capture is accepted. An empty stretch at
either end of the capture therefore passes only while it covers at most a
fraction ``1 - power_floor / P`` of a quarter, where ``P`` is the power of
the loaded part.

Response
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``status``
     - ``DR_CAP_OK`` or the reject cause
   * - ``bank``
     - ``dpd_status[path].active_bank`` in cycle ``S``, or 0 when the
       capture was rejected before ``S``
   * - ``reference_power``
     - For ``DR_CAP_OK`` and ``DR_CAP_LOW_POWER``,
       ``floor(sum (I^2 + Q^2) / N)`` over all ``N`` reference samples, in
       the power code (units of ``2^-30``). Zero for every other status

The mean is truncated. It is at most ``2^31``, reached when every sample is
(-32768, -32768).

``rsp_valid`` rises in cycle ``c + 2`` after a reject in cycle ``c``, and in
cycle ``C + 6`` after a capture that ran to ``C``. It holds with its value
until ``rsp_ready``. ``busy`` is high from cycle ``h + 1`` until the cycle
before ``rsp_valid`` rises. ``req_ready`` is high only when no capture is
armed or running and no response is waiting, so there is exactly one
response per request. ``req_ready`` is low during reset and in the first
cycle after ``rst_n`` rises.

Buffer reads
~~~~~~~~~~~~

A read of ``dr_align`` in cycle ``t`` (``rd_valid`` high) returns reference
sample ``rd_req.reference`` and observation sample ``rd_req.observation`` on
``rd_rsp`` in cycle ``t + 2``. Reads are taken in every cycle and never
stalled. ``rd_rsp`` is undefined in a cycle without a read two cycles
before. ``dr_align`` must not read while ``busy`` is high.

Software reads
~~~~~~~~~~~~~~

The capture writes the pair of cycle ``x`` in cycle ``x + 1``. Writes of the
reference buffer are therefore issued in cycles ``S + 1`` to
``S + N / 2``, and writes of the observation buffer in
``S + ceil(D / 2) + 1`` to ``C + 1``, both ending early at a reject.

The engine tells ``dr_cap`` with ``hold`` when it owns the buffers. The
user of ``dr_cap`` must keep ``hold`` high in every cycle in which a capture
write is issued or ``rd_valid`` is high, in the two cycles before each such
cycle and in the cycle after it. An assertion in ``dr_cap`` checks this.
``dr_adapt`` meets it by deriving ``hold`` from the loop phase (see
`Capture-buffer window`_).

A software read is taken in cycle ``u`` when ``sw_valid`` and ``sw_ready``
are both high. ``sw_ready`` is low during reset and in the first cycle after
``rst_n`` rises, and high in every other cycle, so reads can be taken in
consecutive cycles. Every read answers with ``sw_rsp_valid`` high for one
cycle in ``u + 3``, and never waits.

* If ``hold`` is 0 in ``u``, the read is issued to its buffer in ``u + 1``.
  ``sw_rsp_error`` is 0 and ``sw_rsp_data`` holds the sample as the last
  capture wrote it.
* If ``hold`` is 1 in ``u``, the read is refused. It reads nothing,
  ``sw_rsp_error`` is 1 and ``sw_rsp_data`` is zero.

Because ``hold`` is high in the cycle before every capture write and every
``dr_align`` read, a read taken with ``hold`` low never meets either in its
buffer, and a read can never change what a capture writes or what
``dr_align`` reads.

Reset
~~~~~

A reset abandons an armed or running capture with no response, and drops a
software read in flight, with no response. A write reaches its RAM one
cycle after it is issued, so a reset asserted in cycle ``r`` can stop the
writes of the pairs of cycles ``r - 2`` and ``r - 1``. Their addresses
hold either the old or the new sample afterwards. The buffers keep every
pair of an earlier cycle.

dr_align
--------

``dr_align`` lines the observation capture up with the reference capture
and normalizes its gain. It correlates the two over integer lags, refines
the delay to 1/64 sample through a 64-phase interpolator, measures the
least-squares gain of the interpolated observation and then streams
aligned pairs to ``dr_corr`` for every pass that ``dr_corr`` asks for. It
has the parameters ``CFG`` (``dr_cfg_t``), ``req_t`` (``dr_align_req_t``),
``rsp_t`` (``dr_align_rsp_t``), ``rd_req_t`` (``dr_cap_rd_req_t``),
``rd_rsp_t`` (``dr_cap_rd_rsp_t``) and ``pair_t`` (``dr_align_pair_t``).

.. list-table::
   :header-rows: 1
   :widths: 28 10 16 46

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``req_valid``, ``req_ready``, ``req``
     - in, out, in
     - ``req_t``
     - Starts one alignment of the capture in ``dr_cap``
   * - ``rsp_valid``, ``rsp_ready``, ``rsp``
     - out, in, out
     - ``rsp_t``
     - Delay, gain and status of the alignment
   * - ``rd_valid``, ``rd_req``
     - out, out
     - 1, ``rd_req_t``
     - Capture reads, one sample of each buffer per read
   * - ``rd_rsp``
     - in
     - ``rd_rsp_t``
     - Read data, ``DR_CAP_RD_LAT`` (2) cycles after ``rd_valid``
   * - ``pass_valid``, ``pass_ready``
     - in, out
     - 1, 1
     - ``dr_corr`` asks for one pass
   * - ``pair_valid``, ``pair_ready``, ``pair``
     - out, in, out
     - ``pair_t``
     - Aligned pairs, ``last`` on the final pair of a pass

Notation
~~~~~~~~

The request gives ``length_log2`` (10 to 13) and the capture holds
``N = 2^length_log2`` samples. ``u(n)`` is reference sample ``n`` and
``y(n)`` observation sample ``n``, each with 16-bit signed parts
``(I, Q)``. All integer arithmetic below is exact, ``floor`` rounds
towards minus infinity, and ``a >> s`` is ``floor(a / 2^s)``. ``sat16``
clips to -32,768 and 32,767. For complex integers the conjugate product
``a * conj(b)`` has the real part ``a.I b.I + a.Q b.Q`` and the imaginary
part ``a.Q b.I - a.I b.Q``.

Integer lag
~~~~~~~~~~~

The correlation runs over the middle half of the capture,
``n = N/4`` to ``3N/4 - 1`` (``W = N/2`` samples, 2,048 to 6,143 for
``N = 8,192``):

``R(l) = sum_n u(n) * conj(y(n + l))``

so a positive lag means the observation arrives late. ``R`` is computed for
``l = -70`` to ``+73`` in 18 passes of 8 lags, but only lags -64 to +64
compete. For each of them, with ``A = |Re R(l)|`` and ``B = |Im R(l)|``,
``h`` the position of the highest set bit of ``A OR B`` (0 when both are
zero) and ``s = max(0, h - 14)``, the lag metric is

``M(l) = ((A >> s)^2 + (B >> s)^2) * 4^s``

The peak ``L`` is the lag with the largest ``M``, and the lowest lag wins a
tie.

Fractional delay
~~~~~~~~~~~~~~~~

The interpolator has 64 phases ``f`` of 12 taps ``h_f[k]``, ``k`` from 0
to 11, in Q2.18 (``2^18`` is one). They are the constant table of
``dr_align_taps``, generated by ``scripts/gen_align_taps.py`` as a
least-squares fit of each phase to the ideal delay over ``|w| <= 0.6 pi``,
and the table is part of this specification. Phase ``f`` interpolates at ``f/64`` sample
after tap 5, every phase sums to exactly ``2^18``, and phase 0 is the unit
impulse on tap 5. The search interpolates the correlation rather than the
observation, which gives the same result because the interpolator is
linear.

Two energy passes then measure the energy of the observation in the
window at the lags around the peak,

``p(l) = sum_n |y(n + l)|^2`` for ``l = L - 6`` to ``L + 6``,

over the same ``n`` as ``R``. They are eight lags a pass, so the second
pass also reads for ``L + 7`` to ``L + 9``, which are not used. Their steps from the middle,
``d_j = p(L - 6 + j) - p(L)`` for ``j`` from 0 to 12, are scaled together
like the sums below, with ``t = max(0, h - 13)`` for ``h`` the highest set
bit of the OR of all ``|d_j|`` (0 when all are zero), so the scaled steps
are ``e_j = d_j >> t``.

The 13 sums ``R(L - 6)`` to ``R(L + 6)`` are scaled together. With ``h``
the highest set bit of the OR of all their ``|Re|`` and ``|Im|`` and
``s = max(0, h - 13)``, ``x_j = R(L - 6 + j) >> s`` for ``j`` from 0 to 12,
separately for the real and imaginary parts. Candidate ``c`` from 0 to 63
stands for the delay ``L - 1/2 + c/64`` and uses

* for ``c < 32`` the base ``b = L - 1``, phase ``f = c + 32`` and taps on
  ``x_0`` to ``x_11``,
* for ``c >= 32`` the base ``b = L``, phase ``f = c - 32`` and taps on
  ``x_1`` to ``x_12``.

Its sum ``S_c = sum_k h_f[k] * x_(k + [c >= 32])`` gives the metric
``Q_c = (Re S_c >> 4)^2 + (Im S_c >> 4)^2``, and the same taps on the
scaled steps give its energy
``E_c = ((p(L) * 2^18) >> t) + sum_k h_f[k] * e_(k + [c >= 32])``. The
winner has the largest ``Q_c / E_c``. The candidates are scanned from
``c = 0`` up, and candidate ``c`` replaces the best one so far, ``w``, when
``fl(fl(Q_c) * fl(E_w)) > fl(fl(Q_w) * fl(E_c))`` as real values, with
``fl`` the rounding of section `Floating-point format`_. Candidate 0 is
the first best one. The response reports ``lag = b`` and ``fraction = f``
of the winner, so the delay is ``lag + fraction/64``. ``lag`` ranges from
-65 to +64.

Dividing by the energy makes this the least-squares delay, the one that
leaves the smallest error after the gain below. The peak of ``|R|`` alone
is biased on a short window, because moving the delay moves observation
samples into and out of the window edges and changes ``|R|`` with the
energy they carry. On 1,024-sample captures of a four-carrier signal that
bias moved the reported delay by up to 10/64 sample from capture to
capture, and the energy takes it out.

Interpolated observation
~~~~~~~~~~~~~~~~~~~~~~~~

The observation is interpolated with the table rounded to 16-bit taps in
Q2.14, ``g_f[k] = (h_f[k] + 8) >> 4``:

``y'(n) = sat16((sum_k g_f[k] * y(n + lag - 5 + k) + 2^13) >> 14)``

for ``I`` and ``Q`` separately, with the reported ``lag`` and ``fraction``
as ``f``.

Gain
~~~~

Over the pairs that a pass carries, ``n = 80`` to ``N - 81`` (section
`Fixed-point gain and pairs`_), the unit sums
``C = sum u(n) * conj(y'(n))`` and ``P = sum |y'(n)|^2``, both exact.
The gain is measured on the same samples that ``dr_corr`` fits. Measured
on the middle half alone, its phase differs slightly from the
least-squares phase of those samples, and the update then fits the
difference as if it were amplifier error. The
gain ``g = C / P`` is then formed in the solver float format of
``dr_float_t`` (section `Floating-point format`_), every step rounded as
that section says:

#. ``fl(P)``, ``fl(Re C)`` and ``fl(Im C)``, the integers rounded to
   nearest even.
#. ``r = rsqrt(fl(P))`` and ``q = fl(r * r)``.
#. ``g = (fl(fl(Re C) * q), fl(fl(Im C) * q))``.
#. ``m = fl(fl(Re g * Re g) + fl(Im g * Im g))``, ``v = rsqrt(m)`` and
   ``|g| = fl(m * v)``.
#. With ``ref_gain`` non-zero (exponent field not zero),
   ``t = fl(ref_gain * v)`` and ``g_hat = (fl(Re g * t), fl(Im g * t))``.
   With ``ref_gain`` zero, ``g_hat = g``.

``rsqrt(d)`` of a float ``d`` with exponent ``E`` and 24-bit significand
``s`` (hidden one included) is two Newton steps from a table seed. The
float is first read as ``p * 2^(E - 158)`` for even ``E``, with
``p = s * 2^8``, or as ``p * 2^(E - 157)`` for odd ``E``, with
``p = s * 2^7``, so that ``p`` lies in ``[2^30, 2^32)``. The seed table
index is ``i = floor(p / 2^24)`` (64 to 255), the table value is
``T(i) = round(2^15 / sqrt(i + 1/2))`` (the table of ``dr_rsqrt``), and the
seed is the exact float
``y_0 = T(i) * 2^((158 - E - (E mod 2)) / 2 - 27)``. Each step computes

``y_(k+1) = fl(y_k * fl(3/2 - fl(d * fl(y_k * y_k)) / 2))``

where the halving is exact (a result with exponent field 1 or less halves
to zero), and ``rsqrt(d) = y_2``. A zero or negative ``d`` has no root and
fails the alignment.

The response reports ``gain = g`` and ``magnitude = |g|``. ``ref_gain`` is
the path's ``G_ref`` from ``dr_loop``. Using it in place of ``|g|`` keeps
the measured phase but stops the predistorter gain from creeping up, which
a gain re-estimated at every capture would do.

Fixed-point gain and pairs
~~~~~~~~~~~~~~~~~~~~~~~~~~

``g_hat`` is turned into a 16-bit complex mantissa ``G`` and a shift
``S``. With ``e`` the larger exponent field of ``Re g_hat`` and
``Im g_hat``, each part with exponent ``E``, sign and significand ``s``
becomes ``G = +-(((s >> (e - E)) + 2^9) >> 10)``, or 0 when ``E`` is 0.
The shift is ``S = min(140 - e, 32)``. Pair ``n`` then carries

* ``actuator_input = u(n)``,
* ``observation = sat16((G * y'(n) + 2^(S - 1)) >> S)``, the complex
  product exact, rounded for ``I`` and ``Q`` separately.

A pass carries the pairs ``n = 80`` to ``N - 81`` in order, ``N - 160``
pairs (8,032 for ``N = 8,192``), with ``last`` on the final one. The first
15 pairs are the history that ``dr_corr`` needs for its memory taps. The
margin of 80 covers the lag range and the interpolator, so every read stays
inside the capture. Every pass after one response carries the same pairs.

Failure
~~~~~~~

``failed`` is set when ``P`` is zero (no observation), when ``m`` is zero,
when a float step saturates, or when ``e`` is 0 or 140 and above (a gain of
``2^13`` or more, which the fixed-point form cannot hold). A failed
response reports the delay found, zero ``gain`` and zero ``magnitude``.
Its passes are still served, with ``G = 0``, so every observation is zero.
``dr_loop`` makes no update from a failed alignment.

Timing, order and reset
~~~~~~~~~~~~~~~~~~~~~~~

``req_ready`` is high when the unit is idle or serving passes and no pass
is streaming. It is low during reset and in the first cycle after
``rst_n`` rises. A new request ends the service of the previous capture,
and ``pass_ready`` stays low while ``req_valid`` is high, so a request and
a pass offered in one cycle go in the order request first. ``pass_ready``
is low from the request until its response has been taken, and a pass
asked for then waits.

Reads are issued in every cycle of the lag passes, the energy passes and
the gain pass. The 18 lag passes take ``18 * (N/2 + 7)`` reads (73,854 for
``N = 8,192``), so for ``N = 8,192`` the lag phase ends at most 75,000
cycles after the request handshake. The two energy passes take
``2 * (N/2 + 7)`` more reads and the gain pass ``N - 149``, and the
response comes at most 25,000 cycles after the lag phase. The first pair of a pass is offered at most 30 cycles after the pass
handshake, and with ``pair_ready`` held high the pairs follow one per
cycle. ``pair_ready`` can be dropped at any time.

A reset abandons the alignment and any pass in progress, without a response
and without the remaining pairs. Afterwards no pass is served until a new
request has been answered.

dr_corr
-------

``dr_corr`` takes a basis description, asks ``dr_align`` for the aligned
pairs once per pass, and accumulates the normal equations on 16 complex
MACs. It sends the results to ``dr_solve`` as matrix and vector beats and
answers with the block exponents and the two energies for the NMSE. It has
the parameters ``CFG``, ``req_t`` (``dr_corr_req_t``), ``rsp_t``
(``dr_corr_rsp_t``), ``pair_t`` (``dr_align_pair_t``) and ``solve_t``
(``dr_solve_req_t``).

.. list-table::
   :header-rows: 1
   :widths: 28 10 12 50

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``req_valid``, ``req_ready``, ``req``
     - in, out, in
     - ``req_t``
     - Starts one correlation
   * - ``pass_valid``, ``pass_ready``
     - out, in
     - 1, 1
     - Asks for one pass of pairs
   * - ``pair_valid``, ``pair_ready``, ``pair``
     - in, out, in
     - ``pair_t``
     - Aligned pairs, ``last`` on the final pair of a pass
   * - ``solve_valid``, ``solve_ready``, ``solve_req``
     - out, in, out
     - ``solve_t``
     - Matrix and vector beats towards ``dr_solve``
   * - ``rsp_valid``, ``rsp_ready``, ``rsp``
     - out, in, out
     - ``rsp_t``
     - Size, block exponents and energies

Basis slots
~~~~~~~~~~~

The request gives the branch enables, ``m_k`` and ``l_k`` in ``structure``
and the order ``P_k`` (0 to 15) of every branch. Slots are numbered branch
by branch, lowest branch first, with powers ``p = 0`` to ``P_k - 1`` within
a branch. ``K`` is the number of slots, and slots past 32 are dropped. A
request without any slot takes no pass and answers with ``K = 0`` and no
beats.

Passes
~~~~~~

For each pass ``dr_corr`` raises ``pass_valid``. After the handshake it
takes pairs, with ``pair_ready`` high, up to and including the pair with
``last``. Every pass must carry the same pairs, at least 16 and at most
8,192 of them. There are ``ceil(K (K + 1) / 2 / 16)`` matrix passes and
``ceil(K / 16)`` vector passes, so 35 for ``K = 32``.

Arithmetic
~~~~~~~~~~

Everything up to the block exponent is exact integer arithmetic. For pair
``n`` of a pass, with ``u = (I, Q)`` the actuator input and ``y`` the
observation:

* the bin ``b(n)`` is the largest ``b <= 127`` with
  ``b^2 * 2^16 <= I^2 + Q^2``, which is the actuator's bin,
* the powers of the bin centre are ``w_0 = 2^15`` and
  ``w_p = floor((w_(p-1) * (2 b + 1) + 128) / 256)`` for ``p`` from 1 to 14,
* slot ``t`` of branch ``k`` and power ``p`` is
  ``phi_t(n) = floor((u(n - m_k) * w_p(n - l_k) + 2^14) / 2^15)``, taken
  separately for I and Q,
* the error is ``e(n) = u(n) - y(n)``, 17 bits wide.

The sums run over ``n = 15`` to ``N - 1``. The first 15 pairs of every pass
only fill the sample and bin histories.

* ``G[s][t] = sum conj(phi_s(n)) * phi_t(n)`` for ``s >= t``
* ``b[s] = sum conj(phi_s(n)) * e(n)``
* ``error_energy = sum |e(n)|^2`` and ``reference_energy = sum |u(n)|^2``

The sums are 48 bits wide and cannot overflow for 8,192 pairs. The energies
are in the power code (units of ``2^-30``).

Output
~~~~~~

When the last pass is done, the entries go out on ``solve_req`` in this
order: the diagonal ``(0, 0)`` to ``(K-1, K-1)``, the lower triangle by rows
(``(1, 0)``, ``(2, 0)``, ``(2, 1)``, ``(3, 0)`` and so on), then the vector
``b[0]`` to ``b[K-1]`` with ``col`` zero. The matrix and the vector are
scaled separately. With ``M`` the bitwise OR of ``|re|`` and ``|im|`` over
the block and ``h`` the position of its highest set bit, the shift is
``s = max(0, h - 29)``. Every mantissa is ``floor((v + 2^(s-1)) / 2^s)``
(just ``v`` when ``s`` is zero), which keeps it below ``2^30`` in magnitude,
and the block exponent is ``s - 30``. After the last beat has been taken,
``rsp`` gives ``K``, the two exponents and the two energies. The
``DR_SOLVE_RUN`` beat comes from ``dr_loop``, which adds ``rho`` and the
floor.

Timing and reset
~~~~~~~~~~~~~~~~

For ``K = 32`` and 8,192 pairs per pass, with the pass handshake answered
at once and pairs and beats never stalled, ``rsp_valid`` rises at most
290,000 cycles after the request handshake. ``req_ready`` is low during
reset and in the first cycle after it. A reset in the middle of a
correlation abandons it, with no beat and no response, and a pass in
progress ends without its remaining pairs being taken.

dr_loop
-------

``dr_loop`` sequences the engine and owns the coefficient sets. It has the
parameters ``CFG``, ``dpd_req_t`` (``dr_dpd_req_t``) and ``dpd_rsp_t``
(``dr_dpd_rsp_t``). Its ports are the hand-overs listed in `Engine ports and
hand-overs`_, plus ``cfg`` and ``cmd`` from the register block, ``status``
towards it, and ``gain_change`` and ``gain_prev``, which ``dr_adapt`` forms
by registering ``path_cfg[p].txout.gain``.

Per-path state
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 20 56

   * - State
     - Reset value
     - Meaning
   * - Active set
     - none
     - The set the loop last loaded, or is about to load, on the path
   * - Last good set, good NMSE
     - none, largest float
     - The set the loop rolls back to, and its recorded NMSE
   * - ``newer``
     - 0
     - The active set is newer than the last good set
   * - ``G_ref``
     - 0
     - Reference gain magnitude, 0 until fixed
   * - Structure
     - all branches off
     - The basis of both sets, taken from ``cfg.basis[p]``
   * - Committed bank
     - 0
     - The bank of the loop's last commit on the path
   * - Run, ``converged``
     - 0, 0
     - Judged captures in a row below ``NMSE_TARGET``, and the converged flag
   * - Identity flags
     - 0, 0
     - The active set, and the last good set, is the identity set as the
       loop loaded it

A set holds ``K`` complex coefficients in the solver float format, numbered
as in `Model and basis`_. ``K`` is the sum of the orders of the enabled
branches, and a slot past 32 is dropped as in ``dr_corr``. Branches at or
above ``CFG.branches`` count as disabled, and the delays and order of a
disabled branch are ignored. Software writes coefficients into a third,
software set per path with ``COEFF_LOAD`` bit 0.

Visiting the paths
~~~~~~~~~~~~~~~~~~

Path ``p`` is adapting when ``path_cfg[p].enable``,
``path_cfg[p].dpd_enable`` and ``ADAPT_CTRL`` bit ``8 + p`` are all set. It
can be visited when it is adapting, the loop enable is set, ``protect[p]``
is low and neither of its banks is pending. A visit starts only on a path
that can be visited and whose active ``TX_GAIN`` is nonzero (see `Gain
changes`_). A converged path is visited only when at least
``TRACK_INTERVAL`` cycles have passed since its last visit ended. The loop picks the next such path in round robin, starting from
the path after the one it visited last. With no such path the loop stays
idle.

Pairs in the loop's pair mode are visited as one unit, as `Pair visits`_
describes, and the rules below hold for them with the changes given there.

Every visit that has started counts as the last visit once it has ended,
whichever step ended it. The rollbacks and rescales of the idle point are not
visits. Reset makes path ``P - 1`` the one visited last, so the first visit
after reset goes to the lowest path that can be visited. Clearing and setting
the loop enable leaves the record alone, and the loop goes on from the path
after its last visit. For example, with paths 0, 3 and 5 adapting on an
eight-path build, the first visits after reset are 0, 3, 5, 0. If the enable
is cleared during the visit of path 3 and set again later, the next visit is
path 5.

``obs_select_valid`` is low after reset and rises together with
``obs_select`` at the settle step of the first visit. While the loop enable
is set it stays high, between visits too, with ``obs_select`` on the path of
the latest settle step. Clearing the enable does not lower it during a visit, so
the switch stays on the path until the visit has ended. At the ports of
``dr_loop``, ``obs_select_valid`` falls in the cycle after the first cycle
in which ``status.busy`` is low and the loop enable is clear. ``dr_adapt``
registers it once more on its way to the ``obs_select_valid`` port of
``dr_dfe``. Setting the enable again raises it at the settle step of the
next visit.

Clearing the loop enable or a path's adaptation enable never cuts a visit
short. The loop looks at both in two places only: at the idle point, where
they decide whether a visit starts, and at the last beat of the solve, where
they decide whether the update is loaded. A visit whose solve ends while
the path can no longer be visited runs on with no update and no commit. Once
the update has started, its load and commit go ahead. No further visit
starts while the enable stays clear, so the buffers of ``dr_cap`` keep the
capture of that visit.

At the idle point between two visits the loop first applies any pending
``G_ref`` rescale (`Gain changes`_), then any rollback that PA protection
asked for (`Protection during adaptation`_), and only then starts the next visit. Settings,
commands and structure changes therefore never reach an iteration in
progress.

A visit runs these steps.

#. **Housekeeping.** If one of the following applies, the loop builds the
   new set, loads it (see `Loads`_) and checks the list again from the top.
   If a load is refused, the visit ends.

   a. The path became adapting since its last identity load (this includes
      the first visit after reset). The structure is taken from
      ``cfg.basis[p]`` and the identity set is loaded. It becomes both the
      active and the last good set, with its good NMSE set to the largest
      float, ``newer`` clear, the run and ``converged`` clear.
   b. ``cfg.basis[p]`` differs from the structure of the sets. Both sets are
      remapped: the coefficient of branch ``k`` and power ``p`` keeps its
      value if that term exists in both structures and is zero otherwise.
      The new structure is taken and the active set is loaded.
   c. ``COEFF_LOAD`` bit 1 was written for the path. The software set is
      copied into the active set, which also becomes the last good set, with
      the good NMSE set to the largest float, ``newer`` clear, and the run
      and ``converged`` clear.
   d. The active bank of the path is not the committed bank (software
      committed the other bank), or an earlier load of the active set was
      refused. The active set is loaded again.

#. **Settle.** ``obs_select`` becomes ``p`` and ``obs_select_valid`` is set.
   The settings used by the rest of the visit (step size, ``rho``, pivot
   floor, the three NMSE limits, ``CONVERGE_COUNT`` and the capture
   settings) are taken from ``cfg`` here. The loop then waits
   ``SWITCH_SETTLE`` cycles.
#. **Capture.** ``dr_cap`` is armed with the path and the capture settings.
   A rejected capture raises ``cap_rejected`` and updates
   ``ADAPT_LAST_REJECT``. Up to ``CAP_RETRIES`` rejected captures are
   re-armed at once. The one after that also raises ``retries_exhausted``
   and ends the visit. While a ``G_ref`` rescale of the path is pending, no
   capture is armed and no capture response is used (see `Gain changes`_).
#. **Bank tag.** If the capture's bank differs from the committed bank, the
   active set is marked for reloading (step 1d) and the visit ends with no
   judgement. Otherwise the cycle count of ``ITER_CYCLES`` starts.
#. **Alignment.** ``dr_align`` is asked with ``ref_gain = G_ref``. If it
   fails, the visit ends. If ``G_ref`` is still zero when the response
   arrives, ``G_ref`` becomes the response's ``magnitude``.
#. **Correlation.** ``dr_corr`` is asked with the structure of the sets.
#. **Judgement.** The NMSE of the capture is computed (see
   `NMSE and judgement`_) and written to ``PATH_NMSE``. The outcome is one of
   the rows of the judgement table.
#. **Solve.** Unless the judgement ended the visit, and if ``K`` is above
   zero, the ``DR_SOLVE_RUN`` beat goes to ``dr_solve`` with ``size = K``,
   the two block exponents of the ``dr_corr`` response, ``rho`` and
   ``pivot_floor``. All beats of the response are taken. A beat with
   ``failed`` or ``overflow`` set raises ``solve_failed`` and ends the visit
   with no update.
#. **Update.** If the path can still be visited (see above), the loop forms
   ``c + mu * dc`` for every slot, loads it and, once the commit is
   accepted, makes it the active set with ``newer`` set. It raises
   ``iter_done`` and latches ``ITER_CYCLES``. If the path can no longer be
   visited, or the load is refused, the update is dropped.

NMSE and judgement
~~~~~~~~~~~~~~~~~~

The two 48-bit energies of the ``dr_corr`` response are rounded to floats
(nearest, ties to even), with a reference energy of zero taken as one. The
NMSE is ``m = E_e * (1 / sqrt(E_u))^2``, computed with the reciprocal square
root of the solver and two float multiplies, so it is within a few units of
roundoff of the exact ratio. The comparisons are made on these floats.
``L = good NMSE * NMSE_MARGIN`` is also a float product.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ``newer`` set, and either ``m >= NMSE_CEILING`` or both ``m > L``
       and ``m >= NMSE_TARGET``
     - Rollback. The last good set becomes the active set and is loaded,
       ``newer`` clears, run and ``converged`` clear. ``diverged`` and
       ``rolled_back`` are raised. No solve.
   * - ``newer`` clear, ``m >= NMSE_CEILING`` and the identity flag clear
     - Identity reload. The good NMSE becomes ``m``, the identity set is
       loaded as in step 1a and ``identity_reload`` is raised. No solve.
   * - Any other
     - Accept. The active set becomes the last good set with good NMSE
       ``m``, and ``newer`` clears. The solve goes ahead.

An accepted capture also updates convergence. If ``m < NMSE_TARGET`` the run
grows by one (saturating at 255), otherwise the run and ``converged``
clear. When the run reaches ``CONVERGE_COUNT`` (or 1, if it is zero) and the
path is not converged yet, ``converged`` sets and ``converged`` is raised.
The identity set is never reloaded over itself, so a PA whose identity NMSE
is above the ceiling still adapts. The first judgement after a ``G_ref``
rescale takes ``newer`` as clear (see `Gain changes`_).

The identity flag goes with its set. An identity load (step 1a or an
identity reload) sets both flags, and a software set (step 1c) clears both.
A structure remap keeps them. An update clears the flag of the active set,
an accept copies the active flag to the last good set, and a rollback, after
a judgement or after PA protection, copies the last good flag back to the
active set. A rollback onto the identity set therefore sets the identity
flag. For example, when the identity NMSE of a path is above the ceiling,
the identity set is accepted and solved, the update diverges and is rolled
back onto the identity, and the next capture above the ceiling is accepted
and solved again instead of reloading the identity.

A newer set whose NMSE is below ``NMSE_TARGET`` is accepted even when it
measures worse than ``L``. Near the receiver noise floor the NMSE of one set
varies from capture to capture by more than any useful margin, because each
capture holds different symbols and peaks. In ``make
test-adapt_empty_symbol`` (2,048-sample captures, target -35 dB), for
example, one converged set measured -49 dB on one capture and -44 dB on a
later one, so a margin of 2 against the lucky capture would call the set
diverged. A set that meets the target
needs no rollback, and the margin still guards every set above it.

Loads
~~~~~

A load puts a set into the idle bank of the path and commits it. Every
enabled branch ``k`` is evaluated at the bin centres
``r_b = (2 b + 1) / 256`` by Horner's rule in the float format,
``v = c(k, P_k - 1)``, then ``v = c(k, p) + v * r_b`` for ``p`` from
``P_k - 2`` down to 0, each step rounded as one complex multiply-add of the
solver MAC. A branch of order zero gives zero. Each part of ``v`` is then
converted to the Q2.14 LUT code: ``|v| * 2^14`` is rounded to the nearest
integer with halves away from zero, the sign is applied, and the result is
saturated to -32,768 and 32,767. For example, 1.0 gives ``0x4000``,
-0.5 gives ``0xE000``, 2.5 gives 32,767 and -3.0 gives -32,768.

The actuator requests are one ``DR_DPD_OP_LUT`` per bin and enabled branch
(branches in ascending order, bins in ascending order within a branch), one
``DR_DPD_OP_STRUCT`` with the structure of the set, and one
``DR_DPD_OP_COMMIT`` with ``at_strobe`` low, all to the same bank. Only one
request is outstanding at a time: the next request is offered after the
response to the previous one. The bank is the one that is not active when
the first request is offered. If a bank of the path is pending at that
moment, the load is abandoned before its first request. If a response is
refused, the load is abandoned with no further request. An abandoned load
makes no commit.

``dpd_lock[p]`` rises in the cycle after the load is started, before its
first request, and falls in the cycle after the response to the commit.
The load itself ends four cycles later, so that ``dpd_status``, which
reaches the loop through registers, shows the committed bank before the
loop looks at it again. Because the lock is up before the bank is chosen, a
software request that reached the actuator just before the load cannot make
the chosen bank active.

An abandoned load lowers ``dpd_lock[p]`` only once the evaluation of the set
has drained. The evaluation takes exactly 144 cycles for every power of
every enabled branch (eight groups of sixteen bins at 18 cycles per Horner
step), with a branch of order zero counted as one power. We write ``N`` for
this count. A load abandoned because a bank was pending at its first
request keeps the lock high for ``144 N + c`` cycles, counted from the
cycle in which it rose to the last cycle in which it is high. The fixed part
``c`` covers the start of the load and the pipeline behind the last Horner
step (the twelve-cycle MAC, the LUT converter and the writer's queue). It
is at least 12 and at most 32 cycles, and it can differ by a few cycles
from one load to the next. For example, branches 0 and 1 at orders 4 and 0
give ``N = 5`` and a lock of 732 to 752 cycles, and 32 terms on eight
branches give 4,620 to 4,640 cycles. A load abandoned at a refused response
can hold the lock longer, because the evaluation may have waited for the
actuator's responses before the refusal. Software requests to the path are
refused while the lock is high (see `Software and the loop on one
actuator`_).

Commands
~~~~~~~~

``cmd_ready`` is low while a set is being built or a ``G_ref`` rescale is
computed, and high otherwise. A command for a path at or above
``CFG.paths`` is taken and ignored.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - ``op``
     - Effect
   * - ``DR_LOOP_CMD_COEFF``
     - Writes ``value`` to slot ``index`` of the software set of ``path``
       at once
   * - ``DR_LOOP_CMD_APPLY``
     - Marks the software set of ``path`` for step 1c of the next visit
   * - ``DR_LOOP_CMD_REF_GAIN``
     - ``G_ref`` of ``path`` becomes ``value.re`` at once, and a pending
       rescale of that path is dropped

Events and status
~~~~~~~~~~~~~~~~~

Events are one-cycle pulses on ``status.event_pulse`` with the path on
``status.event_path``, one cycle after the decision that raises them.
``diverged`` and ``rolled_back`` come together.

``status.phase`` is 0 while idle, 1 in housekeeping and settling, 2 while
arming and waiting for the capture, 3 for alignment, 4 for correlation,
5 from the ``DR_SOLVE_RUN`` beat to the last solve beat, and 6 while judging,
building and loading. ``status.busy`` is set whenever the phase is not idle.
Because the judgement comes before the solve, a visit that solves shows the
phases 4, 6, 5 and 6 in that order, and the first 6 lasts the judgement
(about 80 cycles). A poll that waits for a phase of 5 or more can therefore
return before the solve has started, so a test that looks for the solve
must wait for phase 5 itself.
``ITER_CYCLES`` counts from the cycle after the capture response was taken
to the end of the update's load, which is five cycles after the response to
its commit. ``iter_done`` is raised at that end.

Gain changes
~~~~~~~~~~~~

The path gain of ``dr_txout`` lies after the reference tap, so a commanded
change of ``TX_GAIN`` scales the observation but not the reference. With a
fixed ``G_ref`` the loop would see this as PA compression or expansion and
adapt the predistorter until the overall gain is back where it was, undoing
the command. Therefore, when a new ``TX_GAIN`` of a path commits, the loop
multiplies that path's ``G_ref`` by the old gain over the new gain. A
capture that spans the commit is rejected with ``DR_CAP_GAIN_CHANGE``.

A ``gain_change`` pulse marks the path and keeps ``gain_prev`` of that
pulse. Further pulses before the rescale keep the first ``gain_prev``, so
the rescale spans all of them. The rescale is made at the next idle point
of the loop, using the ``TX_GAIN`` active at that moment as the new gain:
``G_ref`` becomes ``G_ref * (1 / sqrt(new))^2 * old`` in the float format.
Until then ``PATH_REF_GAIN`` shows the old value. For example, a cut from
``0x4000`` to ``0x2000`` doubles ``G_ref``.

A rescale of path ``p`` is pending from the cycle after a ``gain_change[p]``
pulse until the idle point that makes it, or until a ``PATH_REF_GAIN``
write of the path drops it. A capture taken while it is pending follows the
new gain, and judged against the old ``G_ref`` it would look diverged (about
-6 dB of NMSE after a 6 dB cut). The loop therefore uses no capture of a
path with a pending rescale:

* At the end of the settle step, a pending rescale of the path ends the
  visit before any capture is armed.
* A capture response taken in a cycle in which a rescale of the path is
  pending ends the visit. A rejected capture is not retried, and an accepted
  one is neither aligned nor judged.

A rejected response in this case raises ``cap_rejected``, counts in
``CNT_CAP_REJECT`` and updates ``ADAPT_LAST_REJECT`` as any rejection does,
but ``retries_exhausted`` is not raised. Nothing else happens. No other
event is raised, ``G_ref`` is not measured from the capture, ``PATH_NMSE``
and ``ITER_CYCLES`` keep their values, and the sets, ``newer``, the run and
``converged`` do not change. The visit still counts as the path's last
visit, so its tracking interval starts again. The rescale is then made at
the idle point after the visit, and the path is captured again with the
new ``G_ref`` at its next turn in the round robin. For example, when
``TX_GAIN`` of a path is cut from ``0x4000`` to ``0x2000`` while its capture
runs, the capture is rejected with ``DR_CAP_GAIN_CHANGE``, the visit ends
without a retry, ``G_ref`` doubles, and the next capture of the path is
aligned and judged with the doubled ``G_ref``. A capture whose response is
taken no later than the cycle of the pulse was taken at the old gain. It is
judged as usual, and its update, if any, is committed before the rescale.

A rescale, once made, also restarts the judgement of the path. The amplifier runs
at another drive after a gain change, so an NMSE recorded at the old gain
says little about the new one. A newer set adapted at ``0x4000``, for
example, expands a signal that the amplifier no longer compresses after a
cut to ``0x2000``, and can measure several dB worse without having diverged.
The first judgement of the path after a rescale is therefore made as if
``newer`` were clear. The set is accepted, or the identity set is reloaded
when ``m >= NMSE_CEILING`` and the identity flag is clear, and it is never
rolled back. Later judgements follow the table as usual. A ``PATH_REF_GAIN``
write that drops a pending rescale does not restart the judgement.

Two cases differ. When the new gain is zero and the old one is not,
``G_ref`` becomes zero. A path whose active ``TX_GAIN`` is zero is not
visited, because its observation then holds only receiver noise while the
reference, tapped before the gain, passes every reject rule. No capture
taken at zero gain is therefore judged or sets ``G_ref``, and ``G_ref`` is
measured again from the first accepted capture after the gain returns.
When the old gain is zero, ``G_ref`` is left as it is. A value held at
that time is either the zero of the cut or was written by software for the
gain that follows. This covers the usual start-up, where ``TX_GAIN`` is
zero after reset and software writes ``PATH_REF_GAIN`` before the first
commit. For example, a ``G_ref`` of 1.75 written after reset still reads
1.75 after the first commit of ``TX_GAIN = 0x4000``, and the first capture
is aligned with it. A converged path whose gain is cut from ``0x4000`` to
zero reads a ``G_ref`` of zero after the rescale and is skipped while the
gain stays zero. When ``0x4000`` is committed again, its next visit
measures ``G_ref`` from the first accepted capture, with the predistorter
left as it was.

Protection during adaptation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A protected path is skipped, so a diverged set that trips PA protection
would never be judged and would stay active. Therefore, if protection trips
on a path while its active set is newer than its last good set, the loop
counts a divergence and commits the last good set (the output is at the
backoff gain meanwhile), and then skips the path until protection is
cleared.

The loop notes a rising edge of ``protect[p]`` while ``newer`` is set. At
its next idle point, if the path is still adapting, the loop is enabled,
no bank of the path is pending and ``newer`` is still set, it raises
``diverged`` and ``rolled_back`` for the path, makes the last good set
active and loads it, although the path is protected. An update of the
same path that is still in progress when protection trips is dropped at
its update step.

Registers
---------

The adaptation engine registers are at ``0x09000`` to ``0x09FFF``. Float
fields use ``dr_float_t``. Interrupt bits 16 to 23 of ``IRQ_STATUS`` are the engine's, in the order
of ``dr_adapt_event_t``: 16 divergence, 17 identity reload, 18 solve
failed, 19 capture retries exhausted, 20 path converged, 21 iteration done
(a commit of a loop update), 22 capture rejected, 23 rolled back to the last
good set. Each is W1C with its enable in ``IRQ_ENABLE``, and each event
also counts in its ``CNT_EVENT`` counter.

.. list-table::
   :header-rows: 1
   :widths: 12 24 8 56

   * - Address
     - Name
     - Type
     - Fields
   * - ``0x09000``
     - ``ADAPT_CTRL``
     - RW
     - 0 loop enable, 15:8 adaptation enable per path
   * - ``0x09004``
     - ``ADAPT_STATUS``
     - RO
     - 0 busy, 3:1 path of the running visit or rollback, or while idle of
       the latest visit, rollback, ``G_ref`` rescale or protection trip
       taken at the idle point (0 after reset), 6:4 phase (0 idle,
       1 settle, 2 capture, 3 align, 4 correlate, 5 solve, 6 update),
       7 pair visit (the path field is the even path of the pair), 15:8
       converged per path
   * - ``0x09008``
     - ``ADAPT_STEP``
     - RW
     - Float step size ``mu``
   * - ``0x0900C``
     - ``SOLVE_RHO``
     - RW
     - Float ``rho``
   * - ``0x09010``
     - ``SOLVE_FLOOR``
     - RW
     - Float ``pivot_floor``, relative to ``trace(G) / K``
   * - ``0x09014``
     - ``CAP_LENGTH``
     - RW
     - 3:0 ``length_log2``, 10 to 13. The loop clamps the code when it
       takes its settings, so every engine unit works on the clamped
       length and the register reads back the code as written
   * - ``0x09018``
     - ``CAP_TRIGGER``
     - RW
     - 21:0 trigger offset after ramp-up, in cycles
   * - ``0x0901C``
     - ``CAP_LOOP_DELAY``
     - RW
     - 9:0 coarse loop delay of receiver 0, in samples
   * - ``0x09020``
     - ``CAP_POWER_FLOOR``
     - RW
     - 31:0 reference power floor, in the power code
   * - ``0x09024``
     - ``CAP_RETRIES``
     - RW
     - 3:0 retries of a rejected capture
   * - ``0x09028``
     - ``SWITCH_SETTLE``
     - RW
     - 15:0 settle time of the observation switch, in cycles
   * - ``0x0902C``
     - ``NMSE_MARGIN``
     - RW
     - Float ratio by which a new set above ``NMSE_TARGET`` can be worse
       than the last good one
   * - ``0x09030``
     - ``NMSE_CEILING``
     - RW
     - Float NMSE above which a set counts as diverged
   * - ``0x09034``
     - ``NMSE_TARGET``
     - RW
     - Float NMSE below which an iteration counts towards convergence
   * - ``0x09038``
     - ``CONVERGE_COUNT``
     - RW
     - 7:0 iterations below target before a path is converged
   * - ``0x0903C``
     - ``TRACK_INTERVAL``
     - RW
     - 31:0 cycles between visits of a converged path
   * - ``0x09040``
     - ``SOLVE_CYCLES``
     - RO
     - 31:0 cycles taken by the last solve
   * - ``0x09044``
     - ``ITER_CYCLES``
     - RO
     - 31:0 cycles from the end of the last capture to its commit
   * - ``0x09048``
     - ``ADAPT_LAST_REJECT``
     - RO
     - 3:0 status of the last rejected capture, 6:4 the path on which its
       cause was found, 8 the capture was a pair capture
   * - ``0x0904C``
     - ``CAP_LOOP_DELAY1``
     - RW
     - 9:0 coarse loop delay of receiver 1, in samples
   * - ``0x09050``
     - ``PAIR_STATUS``
     - RO
     - 3:0 pair mode of pair ``k`` as the loop holds it (see `Pair
       visits`_)
   * - ``0x09080 + 4 * e``
     - ``CNT_EVENT[e]``
     - RC
     - Events of bit ``16 + e`` of ``IRQ_STATUS``, all paths, ``e`` from 0
       to 7
   * - ``0x09100 + 0x40 * p``
     - ``ADAPT_BRANCH[p]``
     - RW
     - 7:0 branch enables of path ``p``
   * - ``0x09104 + 0x40 * p``
     - ``ADAPT_SAMPLE_DELAY[p]``
     - RW
     - ``4k+3:4k`` sample delay ``m_k``
   * - ``0x09108 + 0x40 * p``
     - ``ADAPT_BIN_DELAY[p]``
     - RW
     - ``4k+3:4k`` bin delay ``l_k``
   * - ``0x0910C + 0x40 * p``
     - ``ADAPT_ORDER[p]``
     - RW
     - ``4k+3:4k`` order ``P_k``, orders of enabled branches add up to at
       most 32
   * - ``0x09110 + 0x40 * p``
     - ``PATH_NMSE[p]``
     - RO
     - Float NMSE of the last accepted capture
   * - ``0x09114 + 0x40 * p``
     - ``PATH_REF_GAIN[p]``
     - RW
     - Float ``G_ref``, zero to measure it from the first capture
   * - ``0x09118 + 0x40 * p``
     - ``PATH_ADAPT_STATUS[p]``
     - RO
     - 0 converged, 1 last good set valid, 2 active set newer than last
       good, 3 band held at the last pair visit, 4 skipped for a partner or
       joint source while unpaired
   * - ``0x0911C + 0x40 * p``
     - ``CNT_ITER[p]``
     - RC
     - Iterations completed
   * - ``0x09120 + 0x40 * p``
     - ``CNT_DIVERGE[p]``
     - RC
     - Divergences, rollbacks included
   * - ``0x09124 + 0x40 * p``
     - ``CNT_CAP_REJECT[p]``
     - RC
     - Rejected captures
   * - ``0x09128 + 0x40 * p``
     - ``CNT_SOLVE_FAIL[p]``
     - RC
     - Solves that hit the pivot floor
   * - ``0x0912C + 0x40 * p``
     - ``ADAPT_SOURCE[p]``
     - RW
     - ``2k+1:2k`` index source of branch ``k`` in the loop's basis (0 own,
       1 partner, 2 joint, 3 reserved and taken as own)
   * - ``0x09130 + 0x40 * p``
     - ``CNT_HOLD[p]``
     - RC
     - Pair visits in which the band of the path was held
   * - ``0x09400``
     - ``COEFF_ADDR``
     - RW
     - 4:0 coefficient index, 10:8 path
   * - ``0x09404``
     - ``COEFF_RE``
     - RW
     - Float real part
   * - ``0x09408``
     - ``COEFF_IM``
     - RW
     - Float imaginary part
   * - ``0x0940C``
     - ``COEFF_LOAD``
     - W1P
     - 0 writes the coefficient into the path's pending software set and
       increments the index, 1 applies that set between iterations

The engine registers follow the access rules and the forwarded timing of
the register section, with these additions:

* The settings are not shadowed. ``dr_loop`` takes them when it arms a
  capture, so a write counts from the next capture armed after its
  response.
* A ``COEFF_LOAD`` write with either bit set, and every ``PATH_REF_GAIN``
  write, becomes a command to ``dr_loop`` and is answered once the loop has
  taken it. A ``COEFF_LOAD`` with both bits writes the coefficient first and
  then applies the set. The index in ``COEFF_ADDR`` steps after the
  coefficient has been taken and wraps from 31 to 0.
* ``PATH_REF_GAIN`` reads return the ``G_ref`` that the loop holds, not the
  value last written.
* An engine event sets its ``IRQ_STATUS`` bit, counts in ``CNT_EVENT[e]``
  and, for the four events with a per-path counter, counts in the counter of
  the event's path, all at the same clock edge. The counters saturate and
  read-clear like the path counters.
* The registers of a path that the build does not have answer ``SLVERR``.

Capture-buffer window
~~~~~~~~~~~~~~~~~~~~~

A read of ``0x10000 + 4n`` returns reference sample ``n`` and a read of
``0x18000 + 4n`` observation sample ``n``, with I in bits 15:0 and Q in bits
31:16. A sample at or above the capture depth of the build answers
``SLVERR``, and so does every write to the window.

The engine holds the buffers while the loop captures, aligns and
correlates, that is while the phase in ``ADAPT_STATUS`` is 2, 3 or 4. A
buffer read that reaches ``dr_cap`` then answers ``SLVERR`` with read data
zero, so software never waits for the engine. In every other phase the read
answers ``OKAY`` with the sample as the last capture wrote it.

The read takes a fixed number of cycles in either case. With the AR
handshake in cycle ``h``, no forwarded write ahead of the read and
``rready`` high, the cycles are:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Event
   * - ``h``
     - AR handshake at the AXI4-Lite port
   * - ``h + 2``
     - The read is accepted by ``dr_adapt_regs``
   * - ``h + 3``
     - The read is taken by ``dr_cap`` (``sw_valid`` and ``sw_ready``), which
       samples ``hold``
   * - ``h + 6``
     - ``dr_cap`` answers (``sw_rsp_valid``)
   * - ``h + 9``
     - ``rvalid`` rises, with ``rresp`` ``SLVERR`` if ``hold`` was 1 in
       ``h + 3`` and ``OKAY`` otherwise

``hold`` is a register in ``dr_adapt``. It is 1 in cycle ``t + 1`` exactly
when the phase that ``dr_loop`` drives in cycle ``t`` is 2, 3 or 4. In the
top level that phase is ``u_adapt.loop_status.phase`` and ``hold`` is
``u_adapt.u_cap.hold``. ``ADAPT_STATUS`` shows the phase one cycle later,
in the same cycle as ``hold``.

Let ``T`` be a cycle in which ``dr_loop`` drives phase 2 after a cycle with
a phase outside 2 to 4 (the engine takes the buffers), and ``R`` a cycle
with a phase outside 2 to 4 after a cycle with phase 2, 3 or 4 (the engine
releases them). ``hold`` rises in ``T + 1`` and falls in ``R + 1``, so:

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - AR handshake
     - Taken by ``dr_cap``
     - Answer
   * - ``T - 3``
     - ``T``
     - ``OKAY``, the previous capture
   * - ``T - 2``
     - ``T + 1``
     - ``SLVERR``, read data zero
   * - ``R - 3``
     - ``R``
     - ``SLVERR``, read data zero
   * - ``R - 2``
     - ``R + 1``
     - ``OKAY``, the capture that the visit used

For example, a loop that leaves settling and arms a capture in cycle
``T = 50,000`` answers a read whose AR handshake is in 49,997 with the old
sample in 50,006, and a read whose handshake is in 49,998 with ``SLVERR`` in
50,007. The first capture write comes no earlier than ``T + 3``.

A forwarded access ahead of the read delays it by the time that access
holds the engine port. The read and write channels take turns at that port,
so at most one write goes ahead of a waiting read. A plain engine register
write holds the port for four cycles, so ``rvalid`` rises by ``h + 13``. A
``COEFF_LOAD`` or ``PATH_REF_GAIN`` write holds it until ``dr_loop`` takes
its command, which waits while the loop builds a set. A read answer that
waits for ``rready`` holds back the next read in the usual way. Apart from
these, nothing delays a capture-buffer read, and in particular the loop
never does.

A capture stays in the buffers until the next capture writes them, which
starts soon after a commit while the loop runs. To read one capture whole,
clear the loop enable while the update of that visit is running (``ADAPT_STATUS``
phase 6 after phase 5) and wait for ``busy`` to clear. The update is then
committed and the buffers hold the capture that it was solved from.

Pair captures
-------------

A pair capture records four streams of pair ``k`` at once: the references
``u_A`` and ``u_B``, which are the actuator inputs of paths ``2k`` and
``2k + 1``, and the observations ``y_A`` from receiver 0 (``obs_*``) and
``y_B`` from receiver 1 (``obs1_*``). The loop arms one at every pair visit
(see `Pair visits`_), with ``obs_select`` on path ``2k``. The reference of
band B comes through a second tap mux, whose four inputs are the odd
paths, beside the eight-way mux of the first reference. The request carries
the pair, both coarse loop delays and the other fields of a single-band
request.

Each buffer bank is two macros by address half. Band A takes the lower half
and band B the upper half of every bank, so four macros are written in every
cycle of the capture, and ``dr_align`` reads the reference of a band and
the reference of its partner at the same sample index in one cycle. With
``L`` the clamped ``CAP_LENGTH`` code, every stream holds
``N = 2^min(L, 12)`` samples, 1,024 to 4,096. A ``CAP_LENGTH`` of 13 gives
4,096 samples per stream in a pair capture and 8,192 in a single-band one.

Samples
~~~~~~~

The trigger is that of a single-band capture, on the sideband of the even
path: ``W``, ``E`` and ``S`` come from ``capture_tap[2k].side``.

* Reference sample ``n`` of band A is lane ``n mod 2`` of
  ``capture_tap[2k]`` in cycle ``S + floor(n / 2)``, stored at buffer sample
  ``n``.
* Reference sample ``n`` of band B is the same lane of
  ``capture_tap[2k + 1]`` in the same cycle, stored at buffer sample
  ``4,096 + n``.
* Observation sample ``n`` of band A is stream sample ``2S + D_0 + n`` of
  ``obs_data``, stored at buffer sample ``n``.
* Observation sample ``n`` of band B is stream sample ``2S + D_1 + n`` of
  ``obs1_data``, stored at buffer sample ``4,096 + n``.

``D_0`` is ``CAP_LOOP_DELAY`` and ``D_1`` is ``CAP_LOOP_DELAY1``. The last
sample of receiver ``r`` is in cycle ``C_r = S + ceil(D_r / 2) + N / 2 - 1``,
and the capture ends in ``C = max(C_0, C_1)``. Both references share one
sample grid, which is the grid on which the two actuators see each other's
power, so the partner reference of sample ``n`` is simply buffer sample
``n`` of the other half.

For example, with the trigger of the single-band example (``S = 1,314``),
``N = 4,096``, ``D_0 = 5`` and ``D_1 = 8``, observation sample 0 of band A
is lane 1 of cycle 1,316 and that of band B is lane 0 of cycle 1,318. The
receivers end in ``C_0 = 3,364`` and ``C_1 = 3,365``, so ``C = 3,365``. An
``obs1_overrange`` in cycle 2,000 rejects the capture with
``DR_CAP_OVERRANGE`` in that cycle, ``rsp_valid`` rises in 2,002, and
``ADAPT_LAST_REJECT`` then reads status 1, path ``2k + 1`` and bit 8 set.
The same overrange in cycle 1,317 is outside receiver 1's range, which
starts in 1,318, and is not a cause.

Reject causes
~~~~~~~~~~~~~

A pair capture is rejected on every single-band cause found on either
receiver or either path, each checked in every cycle of its range.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Status
     - Cycles checked
     - Cause
   * - ``DR_CAP_OVERRANGE``
     - ``S + floor(D_r / 2)`` to ``C_r`` for receiver ``r``
     - As for a single-band capture, on ``obs_*`` for receiver 0 and on
       ``obs1_*`` for receiver 1
   * - ``DR_CAP_OBS_INVALID``
     - ``S + floor(D_r / 2)`` to ``C_r`` for receiver ``r``
     - ``obs_valid`` or ``obs1_valid`` is 0
   * - ``DR_CAP_WINDOW_END``
     - ``W`` to ``S + N / 2 - 1``
     - On the sideband of either path, ``window`` is 0, ``window_seq``
       differs from its value on that path in ``W``, or ``ramp`` is
       ``DR_RAMP_DOWN``. Also the time-out
   * - ``DR_CAP_PROTECT``
     - ``S`` to ``C``
     - ``protect`` of either path is 1
   * - ``DR_CAP_GAIN_CHANGE``
     - ``S`` to ``C``
     - ``gain_change`` of either path is 1
   * - ``DR_CAP_BANK_CHANGE``
     - ``S + 1`` to ``C``
     - The active bank of either path differs from its value in ``S``
   * - ``DR_CAP_LOW_POWER``
     - after ``C``
     - No other cause was found and both bands are below the floor
   * - ``DR_CAP_PAIR_CHANGE``
     - ``h + 1`` to ``C``
     - The pair bit of path ``2k`` differs from its value in cycle ``h``

As for a single-band capture, the first cycle with a cause decides, the
lowest code wins within a cycle, and a reject stops all four streams at
once. ``ADAPT_LAST_REJECT`` gives the path on which the cause was found:
path ``2k`` for receiver 0, path ``2k + 1`` for receiver 1, and the even
path when the cause holds on both, for ``DR_CAP_LOW_POWER`` and for
``DR_CAP_PAIR_CHANGE``. Its bit 8 is set for a pair capture.

``DR_CAP_PAIR_CHANGE`` (code 8) is also a cause of a single-band capture of
path ``p``, over the same cycles, on the pair bit of path ``p``. The pair bit
is the one on ``path_cfg`` as ``dr_cap`` sees it, a fixed number of
registers after the apply cycle of the commit. The status field of
``dr_cap_status_e`` and of ``ADAPT_LAST_REJECT`` is four bits wide to hold
it. The loop does not retry a capture rejected for a pair change. It ends
the visit with no judgement and no update, because the capture was armed
under the old mode, and takes the new mode at the next idle point.

Power floor and held bands
~~~~~~~~~~~~~~~~~~~~~~~~~~

The quarter rule of the single-band capture is applied to each band's
reference on its own, with the ``N`` of the pair capture. A band is below the
floor when the mean of any of its four quarters is below ``power_floor``.
When both bands are below the floor the capture is rejected with
``DR_CAP_LOW_POWER``. When one band is below it, the capture is accepted and
that band is *held* for the visit (see `Pair visits`_). For example, with
band B's carriers all off, every quarter of ``u_B`` has a mean of zero, so
band B is held at every visit and band A adapts alone.

The response gives the status, the bank tag of each path (its active bank
in ``S``), the mean reference power of each band over its ``N`` samples and
the held flag of each band. ``rsp_valid`` rises as for a single-band
capture, in ``c + 2`` after a reject in cycle ``c`` and in ``C + 6`` after a
capture that ran to ``C``.

Reading a pair capture
~~~~~~~~~~~~~~~~~~~~~~

Software reads the four streams through the same windows, with the same
hold rules and latency as a single-band capture:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stream
     - Address of sample ``n``, ``n`` below ``N``
   * - Reference of band A
     - ``0x10000 + 4n``
   * - Reference of band B
     - ``0x14000 + 4n``
   * - Observation of band A
     - ``0x18000 + 4n``
   * - Observation of band B
     - ``0x1C000 + 4n``

Buffer samples from ``N`` to 4,095 of each half are not written by a pair
capture and hold what an earlier capture left there. For example, after a
pair capture with ``N = 2,048``, observation sample 2,047 of band B is at
``0x1DFFC`` and ``0x1E000`` still holds an older sample.

Alignment and correlation of a band
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pair visit runs ``dr_align`` and ``dr_corr`` once for each band, band A
first. For band ``X`` the reference ``u`` is ``u_X``, the observation ``y``
is ``y_X``, and the partner reference ``u_P`` is the reference of the other
band. ``dr_align`` works exactly as in `dr_align`_ with the pair capture's
``N``: it aligns ``y_X`` to ``u_X``, over the middle half for the lag and
over ``n = 80`` to ``N - 81`` for the gain, with the ``G_ref`` of path
``X``. Because only the observation is interpolated, the references keep
their common grid. Every pair that it streams carries ``u_P(n)`` beside
``u_X(n)`` and the normalized observation, at the same index ``n``.

``dr_corr`` forms three bins for every pair ``n``, each the largest
``b <= 127`` with ``b^2 * 2^16 <= q``:

* the own bin, with ``q = |u(n)|^2``,
* the partner bin, with ``q = |u_P(n)|^2``,
* the joint bin, with ``q = floor((|u(n)|^2 + |u_P(n)|^2) / 2)``,

where ``|v|^2 = I^2 + Q^2`` is exact. These are the actuator's bins for the
same samples. Branch ``k`` with index source ``s_k`` (from
``ADAPT_SOURCE``, code 3 taken as own) uses the bin of its source, so the
basis is

``phi(k,p)(n) = u(n - m_k) * s_k(n - l_k)^p``

with ``s_k(n)`` the bin centre of the source's bin. In the arithmetic of
`dr_corr`_ the powers ``w_p(n - l_k)`` are those of the source's bin, and
everything else, the error ``e(n) = u(n) - y(n)`` of the band included, is
unchanged. A single-band correlation takes ``u_P`` as zero, which is what
an unpaired actuator sees.

Pair visits
-----------

The loop holds a pair mode for every pair, which ``PAIR_STATUS`` shows. It
takes the pair bits of ``path_cfg`` at every idle point, before it chooses
the next visit, and in every cycle in which it is idle, so a change of mode
never reaches a visit in progress. When the mode of a
pair changes, both of its paths are marked for an identity load (step 1a of
the visit), whichever way the mode went.

Pair ``k`` in the loop's pair mode can be visited when both of its paths are
adapting, the loop enable is set, neither path has PA protection latched
and no bank of either path is pending. A converged pair is visited only when
``TRACK_INTERVAL`` cycles have passed since its last visit ended. The round
robin considers the pair in the slot of its even path and passes over the
slot of the odd path. For example, on an eight-path build with pair 1 and
paths 0, 4 and 5 single and adapting, the visits after reset go 0, pair 1
(in the slot of path 2), 4, 5, 0.

An unpaired path whose basis names a partner or joint source is not visited.
That is a path not in the loop's pair mode with an enabled branch below
``CFG.branches`` whose ``ADAPT_SOURCE`` code is 1 or 2. Its
``PATH_ADAPT_STATUS`` bit 4 is set and the other paths keep adapting.
Software loads may still use those sources on the path. Bit 4 is evaluated
for every path at every idle point, like ``PAIR_STATUS``, and is clear for
a path in the loop's pair mode.

A pair visit runs the steps of a single-band visit with these changes.

#. **Housekeeping.** Each item of step 1 is checked on both paths. An
   identity load for either path (a path of the pair became adapting since
   its last identity load, which includes enabling DPD on it, or the pair
   mode changed) loads the identity set into both paths and resets the
   state of both as in step 1a. Any other item on either path takes its
   effect on that path, and the load is a pair load of both active sets.
#. **Settle.** ``obs_select`` becomes ``2k``. The settings, both loop delays
   included, are taken here.
#. **Capture.** A pair capture is armed (see `Pair captures`_). Retries,
   ``cap_rejected`` and ``retries_exhausted`` are as for a single-band
   visit, once per pair capture.
#. **Bank tag.** If the tag of either path differs from its committed
   bank, that path's active set is marked for reloading and the visit ends
   with no judgement.
#. **Band A, then band B.** For each band that is not held: alignment,
   correlation, the NMSE ``m`` of the band, and its solve when ``K`` of
   the band is above zero. A failed alignment ends the visit with no
   judgement and no update on either path. ``G_ref`` of a band is measured from its first
   alignment, as on a single path, and a held band's is left alone.
#. **Judgement.** Each band taking part is judged against its own last
   good set and good NMSE with the table of `NMSE and judgement`_, and the
   pair outcome follows from the table below.
#. **Update.** If the pair is accepted, no solve failed and both paths can
   still be visited at the last beat of the visit's last solve, the loop
   forms ``c + mu * dc`` for each band taking part and makes a pair load
   with these sets and the held band's active set.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Band outcomes
     - Pair outcome
   * - Either band rolls back
     - Both bands taking part roll back together, because their sets were
       fitted against one capture. Each loads its last good set, and
       ``newer``, the run and ``converged`` clear on both paths.
       ``diverged`` and ``rolled_back`` are raised once. No update.
   * - No rollback, one or both bands reload identity
     - Each such band reloads identity as in step 1a, with good NMSE
       ``m``, and ``identity_reload`` is raised once. A band that accepted
       keeps its active set, and its last good set is not replaced. No
       update.
   * - Every band taking part accepts
     - Each band's active set becomes its last good set with good NMSE
       ``m``, and ``newer`` clears. The update goes ahead.

Every outcome that loads a set, a rollback or an identity reload, makes one
pair load, in which a band that loads nothing new and a held band rewrite
their active sets.

Both bands of a pair share one run and one ``converged`` flag. An accepted
pair grows the run when ``m`` of every band taking part is below
``NMSE_TARGET``, and otherwise the run and ``converged`` clear. The
converged bits of both paths in ``ADAPT_STATUS`` set in the same cycle.

A solve failure in either band raises ``solve_failed`` and makes no update
on either path. The judgement of the visit still takes effect, as it does on
a single path. The held band takes no part in the judgement, the run or the
solve-failure rule, and none of its state changes. Its active set is
rewritten into its idle bank by every pair load, so the pair swap stays
common. With band B held, band A therefore keeps converging and band B's
output does not change while its carriers are off.

Pair loads
~~~~~~~~~~

A pair load writes a set into the idle bank of each path, band A first, and
swaps both with one pulse. ``dpd_lock`` of both paths rises in the cycle
after the pair load starts. The loop then checks both paths for a pending
bank, and abandons the pair load before any request if either has one. It
loads band A as in `Loads`_, with its commit made pending by the actuator in
pair mode, then band B in the same way, and after the response to band B's
commit it raises the pair swap pulse ``pair_swap`` of both paths in the same
cycle. ``dpd_lock`` of both paths falls in the cycle after the pulse. The
two actuators swap in one cycle, so the first output pairs from the new
banks reach ``dac_data`` of both paths in the same cycle. No request of a
pair load can be refused, because the locks are up before the pending check
and software cannot reach either actuator until the pulse has gone, and an
assertion in ``dr_loop`` checks this.

A pair visit raises ``iter_done`` and latches ``ITER_CYCLES`` once, after the
pair swap. ``ITER_CYCLES`` of a pair visit counts from the cycle after the
capture response was taken to the end of the pair load, which is five cycles
after the pulse.

Events, counters and status of a pair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An event of a pair visit is raised once. It sets its ``IRQ_STATUS`` bit once
and counts once in ``CNT_EVENT[e]``. The per-path counters count as follows,
all at the clock edge of the event:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Counts for a pair
   * - ``CNT_ITER[p]``
     - On both paths, at each pair swap of an update
   * - ``CNT_DIVERGE[p]``
     - On both paths, at each pair rollback
   * - ``CNT_CAP_REJECT[p]``
     - On both paths, at each rejected pair capture
   * - ``CNT_SOLVE_FAIL[p]``
     - On the path of each band whose solve failed
   * - ``CNT_HOLD[p]``
     - On the path of the held band, at the judgement of the visit

``PATH_NMSE`` of each band taking part is written at the judgement, and the
held band's keeps its value. ``PATH_ADAPT_STATUS`` bit 3 of both paths is
written at the same clock edge, 1 for a held band and 0 otherwise, and holds
until the next pair visit of the pair reaches its judgement.
``ADAPT_STATUS`` bit 7 is set with the path field at the settle step of a
pair visit and shows the even path until the visit ends.
``ADAPT_LAST_REJECT``, its bit 8 included, changes at the clock edge at
which ``cap_rejected`` sets its ``IRQ_STATUS`` bit. ``PAIR_STATUS`` and
``PATH_ADAPT_STATUS`` bit 4 change only at idle points (see `Pair
visits`_), so with the loop idle a read whose AR handshake comes 16 or more
cycles after the apply cycle, or after the cycle in which an
``ADAPT_SOURCE`` write takes effect, returns the new value. A
``PAIR_STATUS`` bit of a pair whose odd path the build does not have reads
zero.

Protection, gain and commands on a pair
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* A pair is skipped while either path has protection latched, and a pair
  capture is rejected with ``DR_CAP_PROTECT`` when either path trips.
* The rollback of `Protection during adaptation`_ is made per pair. A rising
  ``protect`` on either path while either band's set is newer rolls both
  bands back at the next idle point with one pair load, raising
  ``diverged`` and ``rolled_back`` once.
* The update step checks, at the last beat of the visit's last solve, that
  both paths can still be visited. A trip after that does not stop the pair load
  or its pulse. It is handled at the next idle point as above.
* A pair visit starts only while the active ``TX_GAIN`` of both paths is
  nonzero.
* A ``G_ref`` rescale pending on either path ends the pair visit at the
  settle step or at the capture response, as `Gain changes`_ says for a
  single path.
* ``COEFF_LOAD`` apply and a change of the basis registers of either path
  are taken at the housekeeping step of the next pair visit, with one pair
  load.

Timing example
~~~~~~~~~~~~~~

Take pair 0 with 4,096 samples and 32 coefficients per band. A pair visit
shows ``ADAPT_STATUS`` phase 1 with bit 7 set and path 0, then phase 2 for
the capture, then phases 3, 4, 6 and 5 for band A and again for band B,
then phase 6 for the pair load. The cycles from the end of the capture to
the pair swap are budgeted as follows:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Phase
     - Each band
     - Pair
   * - Integer lag, middle half
     - 37,000
     - 74,000
   * - Fractional lag and gain
     - 12,500
     - 25,000
   * - Gram matrix and vector
     - 144,000
     - 288,000
   * - Solve
     - 60,000
     - 120,000
   * - Update, LUT regeneration and commit
     - 30,000
     - 60,000
   * - End of capture to pair swap
     -
     - 567,000 budgeted, 600,000 required

With the solve and update at their measured cost rather than their budgets
the pair needs about 424,000 cycles. The pair iteration is measured over
five seeds of ``dual_closed_loop`` (see the test plan).
