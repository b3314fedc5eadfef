Actuator design
===============

The actuator ``dr_dpd_act`` is a fixed 24-cycle pipeline with a small
control block beside it. The pipeline works on the pair of samples of one
cycle. It gates the pair by the TX window, computes three magnitude bins of
each sample (own, partner and joint), keeps the last eight pairs with their
bins in a history, and lets each of the eight branches pick its own sample
tap and a bin tap of its index source from that history. The control block (``dr_dpd_bank``) owns the bank state and
decides every request. The arithmetic and the request rules are specified
in the interface document, section "Actuator".

Blocks
------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``dr_dpd_act``
     - Window gate, sideband pipeline, history, bank choice, adder tree,
       rounding, bypass mux and output gate
   * - ``dr_dpd_bin``
     - ``I^2 + Q^2`` with two multipliers, then ``dr_dpd_bin_edges``
   * - ``dr_dpd_bin_edges``
     - 127 comparisons of a power with the squared bin edges, thermometer
       to binary. Six per path (own, partner and joint for each lane)
   * - ``dr_dpd_bank``
     - Request decisions, active, valid and pending flags, the pair swap and
       its flags, the structure of both banks, the registered LUT write
       port
   * - ``dr_dpd_branch``
     - Source mux, tap muxes, two 128 x 64 ``dr_ram_1r1w_mask`` (one per
       lane, both banks in each word), bank mux, two ``dr_cmul3``

Pipeline
--------

Stage ``s`` holds the pair that was on ``in`` ``s`` cycles earlier.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Input registered, samples outside the window set to zero
   * - 2
     - Squares
   * - 3
     - Own power, which also leaves as ``partner_power``
   * - 4
     - Own edge comparisons. The partner power arrives in its register and
       our own power is delayed to meet it
   * - 5
     - Own bin. Joint sum, partner and joint edge comparisons. The bank,
       its structure and the LUT-or-bypass choice are taken from the
       control state
   * - 6
     - Own bin delayed, partner and joint bins, the choice registered
   * - 7
     - Source mux, tap muxes per branch and lane, LUT read address
   * - 8
     - LUT read data of both banks
   * - 9
     - Bank mux, idle terms forced to zero
   * - 10 to 12
     - ``dr_cmul3`` (pre-add, multiply, post-add)
   * - 13
     - Two adder levels (eight products to two)
   * - 14
     - Last adder level with the rounding half added
   * - 15
     - Shift, saturation and the saturation flag
   * - 16
     - LUT result or gated input
   * - 17 to 23
     - Delay to the fixed latency
   * - 24
     - Output register, zero outside the window

The bank is chosen once, at stage 5, for both lanes. The bank bit then
travels down the pipeline with the pair (one copy per branch), and the bank
mux at stage 9 uses that copy, so a commit can never split a pair between
banks.

The partner and joint bins need one stage more than the own bin, because
the partner's power leaves a flop of the partner and enters a flop of ours
before we can use it. We found the room at the end of the pipeline, where
eight stages only delayed the result, so the taps moved from stage 6 to 7
and the delay lost one stage. The bank choice stays at stage 5 and is
registered into stage 6 with the structure, so the choice is made in the
same cycle as before and the output of a path whose branches all use the
own source is unchanged, latency included. Both banks are read every cycle, which keeps the bank decision in one
place, after the RAM.

LUT storage
-----------

Each branch keeps one LUT copy per lane, because the two lanes read
different bins in the same cycle. A copy is a ``fakeregfile_128x64``
register file behind ``dr_ram_1r1w_mask``. Entry ``b`` of bank 0 sits in
bits 31 to 0 of word ``b`` and entry ``b`` of bank 1 in bits 63 to 32, so one
read returns the entry of both banks and the bank mux stays where it was.
A LUT write goes to both lane copies of the addressed branch, with the write
mask set to the half of the idle bank. The active half is never touched,
because the macro writes only the masked bits.

The 32 arrays of 128 x 32 bits per path (131 kbit) used to be flops. As 16
macros they take 16 x 275 um2 of macro area (4,403 um2, 7,436 um2 with the
2 um halo), against about 38,000 um2 for the flops alone at 0.29 um2 per
``DFFHQNx1``, before their read multiplexers. Sharing one macro between two
branches or two lanes is not possible, because each needs its own read
address in every cycle. Putting the bank into the address would need a
256-word two-port macro, which the platform does not have.

The history is flat. Entry ``e`` is the sample ``2t + 1 - e`` when the pair
of cycle ``t`` is at stage 6, so lane 1 uses entry ``m`` for delay ``m`` and
lane 0 uses entry ``m + 1``. Seventeen entries cover delays 0 to 15 for
both lanes. A small counter holds the number of pairs since the current
window opened (saturating at 8), and entry ``e`` is usable when ``e`` is at
most twice that count plus one. This keeps the memory taps clean at every
on-edge. Comparing the window sequence bit of each entry with the current
one would not be enough, because a one-bit sequence aliases when a window
and its gaps are shorter than the memory.

Banks and requests
------------------

Requests are decided in the cycle they arrive against the registered
state, so there is never a stall and ``req_ready`` is high in every cycle
after reset. A LUT write is registered in ``dr_dpd_bank`` and again in each
branch, so it reaches the RAMs two cycles after the request. The first
register keeps the last read of a just-released bank and a new write to it
in different cycles. That read happens at stage 7 two cycles after the
commit, and the earliest write to the released bank lands one cycle later.
The second register is there for timing. The write bank bit used to drive
the mask pins of all 16 register files of the path (1,024 pins) from one
flop, and now each branch has two flops per lane, one for each half of the
mask, each driving 32 pins with no gate in between. The
later write cannot reach a pair that reads the new bank, because a bank
needs a structure write and then a commit after its last LUT write, so the
first pair that uses it reads the RAM at least three cycles after the write
has landed. ``a_write_idle_bank`` in ``dr_dpd_branch`` checks that the
pair read in the cycle of a write never uses the bank being written.

Only one bank can be pending, because a commit is refused while any bank is
pending. The strobe therefore just copies ``bank_pending[1]`` into
``active_bank``.

The valid flag is cleared by every LUT write and set by the structure
write, so a bank that was partly rewritten can not be committed. A bank
that was active before and has not been touched stays valid, so software
can switch back to it with a single commit.

Dual-band pairs
---------------

The partner's power comes from the flop at stage 3 of its ``dr_dpd_bin``,
crosses ``dr_path`` and ``dr_dfe`` as a plain wire and lands in our arrival
register at stage 4 in every mode, so an unpaired path that names the
partner source sees its neighbour. The joint power is
``p/2 + P/2 + (p & P & 1)``, the floor of the mean without a 33rd bit, and
the same adder also feeds the comparisons, which is one add and one compare
in the stage. The three bins go into the history side by side, so a
branch's bin delay works the same for every source, and each branch picks
its source with a three-way mux before its bin tap mux. The comparisons are
against constants, so the new bins cost no multiplier.

The pair swap lives in ``dr_dpd_bank``. Each side registers its pending
flag once (``pair_pending``) and sends that flop to the partner, and both
sides swap on ``pair_pending && partner_pending`` with a strobe or pair
pulse. Neither side ever looks at its own pending state of this cycle,
because the partner cannot see it, and using it would let one side swap a
cycle early. The flag is cleared in the swap cycle itself, so a second
event right after a swap cannot swap again on stale flags. A commit in pair
mode always sets the pending flag, so an immediate commit from software or
the loop waits like one made at the strobe. The refusal rules are
untouched, which keeps the write port away from the active and the pending
bank in both modes.

Out of pair mode the strobe rule is gated by ``!pair``, and ``pair_swap``
is not looked at, so a path that is not in a pair behaves as before. In
``dr_dfe`` the power and pending wires of paths ``2k`` and ``2k + 1`` are
crossed, an odd last path gets zeros, and ``pair_swap`` is tied low until
the engine's pair pulse is built, so pair swaps happen at the frame strobe
only for now.

Reset
-----

The sideband pipeline, the window and sequence bits of the history, the
bank tags, the output register and all control state are reset. Sample
data, bins and products are not. The output gate uses the reset sideband,
so ``out`` is zero until the first gated pair reaches it, and the reset
window bits keep stale history out of the taps. The LUT arrays are not
reset. Entries never written since reset are undefined, which the interface
rules out by requiring a full load before the structure write.

Multipliers
-----------

Each branch has two ``dr_cmul3`` instances (one per lane) with three
multipliers each, so eight branches use 48. The bin needs one square per
component and lane, four in all. The partner power comes from the partner
and the partner and joint bins use only comparisons, so the total per path
stays 52 against the specification's limit of 56. The Yosys count is given
under Results.

Assertions and formal proof
---------------------------

The concurrent assertions at the end of the modules check one response per
request, at most one pending bank and never the active one, LUT writes only
to the idle non-pending bank, no write to the bank being read, the same
bank tag on every branch product of a pair, the output gate and the
saturation flag inside the window.

Two invariants are also written as single-expression assertions under
``FORMAL`` for SymbiYosys: every output pair comes from one bank
(``f_one_bank``), and LUT writes hit only the idle, non-pending bank that is
not being read (``f_write_idle``). ``formal/dpd/dr_dpd.sby`` has three
tasks. The ``bank`` task proves the bank control alone by k-induction at
depth 8. The ``act`` task proves the whole actuator at the product size
(eight branches) by k-induction at depth 16. The ``pair`` task wires two
one-branch actuators as a pair in ``dr_dpd_pair_formal`` and proves by
k-induction at depth 16 that a swap decided in pair mode happens on both or
on neither (``f_pair_common_swap``), and that each exchanged flag is high
only while its bank is pending. With ``f_one_bank`` of each side, every
output sample of both bands comes from banks made active by one swap. All
three start from reset with every input free, ``pair`` included. Run them
from ``formal/dpd`` with ``sby -f dr_dpd.sby`` and the task name.

The same invariant is checked in every top-level simulation by
``a_pair_common_swap`` in ``dr_dfe``, one per pair, on the active bank of
both paths.

Verification
------------

The actuator has no testbench of its own. It is checked at the top level,
where every DAC value is compared with the transaction-level model and every
actuator write response with the model's verdict. The test plan lists which
top-level test runs each case, in its section on actuator and output-stage
cases.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Check
     - Result
   * - ``make test-tx_dpd_random``
     - PASS, about 1.67 million DAC values bit-exact and 4,469 actuator
       responses equal to the model
   * - ``make test-tx_dpd_strobe_commit``
     - PASS, a commit taken in a strobe cycle stays pending, and the swap at
       the next strobe is bit-exact inside a window
   * - ``make test-tx_dpd_immediate_swap``
     - PASS, 11 immediate swaps per path inside windows, 393,066 DAC values
       bit-exact against the port-fed model
   * - ``make test-tx_dpd_edges``
     - PASS, windows one cycle apart with a 15-sample tap, bit-exact
   * - ``sby -f dr_dpd.sby bank``
     - PASS, k-induction at depth 8
   * - ``sby -f dr_dpd.sby act`` (eight branches)
     - PASS, k-induction at depth 16
   * - ``sby -f dr_dpd.sby pair`` (two one-branch actuators)
     - PASS, k-induction at depth 16
   * - Real multipliers per path, Yosys ``$mul`` cells
     - 52
   * - Verilator ``-Wall`` lint of ``dr_dpd_act``
     - Only ``SYNCASYNCNET`` on ``rst_n``, from the ``disable iff`` of the
       assertions

After the index sources and the pair swap were added, ``make lint``,
``make elab``, ``make mults`` (52) and ``make formal`` passed, and so did
``tx_random``, every ``tx_dpd_*`` test, ``tx_lut``, ``tx_branch``,
``tx_bin_edges``, ``tx_corner_swaps``, ``adapt_port_loads``,
``adapt_pending`` and ``dpd_arb``, unchanged. These tests keep every branch
on its own source and every pair off, so they show that the output and the
latency did not move. ``tx_dpd_random`` compared 4,530 actuator responses
with the model. Partner and joint sources and the software pair swap run
in ``tx_pair_swap`` on pair 0 of the two-path build, bit-exact against the
model, with ``a_pair_common_swap`` on. The swap at the pair pulse is
covered only by the ``pair`` proof, because the pulse is tied low in
``dr_dfe`` until the engine's pair visits are built.

An earlier timing check on a one-branch build with the LUTs in flops found
the worst path from a LUT read address register through its buffer tree
into the 128-entry read multiplexer (+255 ps at 2.713 ns after global
placement). With the macros that register drives the address pins of two
register files instead, and the read data leave the macro 218 ps after the
clock at the slow corner, so the bank mux has most of the cycle.

``make synth SYNTH_TOP=dr_dpd_branch`` gave one branch 15,611 cells and
2,492 um2, of which the two macros with their write logic took 612 um2 and
the two ``dr_cmul3`` 1,890 um2. It reported -234 ps on the write mask, where
``lut_write_bank`` drove all 64 mask pins of both macros through one
unbuffered inverter (2,047 ps). In the actuator that bit left a register
of ``dr_dpd_bank`` and reached 1,024 mask pins. Each branch now registers
the write with one flop per lane and mask half (see "Banks and requests").
The figures after that change are in "Build and flow", section "Synthesis
results". The eight-branch actuator has not been synthesized on its own, and detailed
placement and routing have not been run.
