Receive gain control design
===========================

``dr_rx_agc`` has three parts. ``dr_rx_agc_meter`` squares the counted ADC
samples and keeps the block peak and sum, ``dr_rx_agc`` itself makes one
decision per cycle six cycles after the ADC port, and ``dr_rx_agc_comp``
scales every pair back by the code it was sampled with. The rules are in the
interface specification, section "Receive gain control (dr_rx_agc)". This
page covers the compensation, because that is where the area went.

Compensation queue
------------------

The compensation needs, for every pair, the attenuator code of ``L + D``
cycles ago, with ``L`` up to 255 and allowed to jump at any commit. A
history of the code in each of the last 256 cycles would take 1,536 flops
and a 256-way read multiplexer. The code changes far less often than that,
so we keep only its changes.

The code first passes the ``D`` port registers, as the converter sees it.
When it differs from the newest code the queue knows, a change enters entry
0 and the older entries move up by one. Every entry carries its age, which
counts up by one per cycle and stops at 255. An entry of age ``k`` is a
change that a pair compensated with latency ``k`` or less has already seen.
The queue does not retire entries by age. The top entry drops into the base
code when a change finds the queue full, and the bound on code changes makes
sure it is at least 254 cycles old by then, so no latency can tell it from
the base any more. We tried retiring at age 254 first. It needs an equality
compare and a leave flag per entry, and dropping only on a push saves them.

For a pair we compare every age with ``L``. Ages rise with the index, so
the entries old enough form the top of the queue, and the lowest of them
holds the code. The select is an 8-bit compare per entry and an AND-OR over
the queue, registered in the stage a history RAM would read in, so the table
lookup and the multiply keep their cycles. Nothing here depends on ``L`` staying
steady, which keeps the rule that a new ``analog_latency`` moves the switch
of the compensation at once. Only the valid bits and the base are reset.
Codes and ages of empty entries are never read.

The depth comes from the control rules (table "Code changes in any 255
consecutive cycles" in the specification). The product builds the unit with
``D = 2`` and gets 54 entries of 14 bits, 756 flops against the 1,536 of the
history. Continuous reception with 16-sample blocks and one quiet block per
release comes closest, with a release every 8 cycles and a hit-driven attack
every 17 between them, 48 changes in 255 cycles. ``a_dropped_change_spent``
checks that a dropped entry is spent, ``a_ages_rise`` the order the select
relies on, and ``a_one_code_applied`` the select itself.

Commits closer than 44 cycles at the unit's own ports break the bound, and
then the queue drops young entries. The specification defines the outcome,
and ``rx_agc_full_queue`` drives bursts of manual commits one to four cycles
apart to check it against the model. ``a_dropped_change_spent`` must fail in
these bursts, so the test turns the assertions off for each burst. Verilator
ignores the scope of ``$assertoff``, so every other assertion is off there
as well, and all of them are back on between the bursts.

Mapped on its own to the ASAP7 cells with Yosys and ABC (typical corner, no
placement), the compensation of one path went from 1,657 to 1,256 um2. The
per-entry incrementers and compares take back about half of what the flops
save.

Settings in the receive path
----------------------------

``dr_rx_path`` keeps the AGC settings once (105 bits, loaded at the switch
point ``w``) and the carrier settings twice (208 bits each): a staged copy
loaded at ``w`` and the active copy that ``dr_ddc`` reads, loaded at
``w + 5``. We looked at dropping the staged copy and loading ``dr_ddc``
straight from the committed copy in ``dr_regs_rx``, but that copy is not
always steady until ``w + 5``. Take a commit taken at a first strobe ``S0``
with ``F = 1024`` and ``o = 468``. It switches at the first boundary ``B``
of the new timer, in ``w = B + 1024``, and a second commit armed after the
first was applied can be taken at the next boundary, which is ``w`` itself.
The committed copy then changes at the end of ``w`` while ``dr_ddc`` still
needs the first commit's carriers. The same happens to a commit whose
switch point a resynchronization cancelled. Because both copies must exist
in ``w + 1`` to ``w + 5`` in these cases, the path keeps them, and the port
behaviour stays as specified.
