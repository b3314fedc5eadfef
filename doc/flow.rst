==============
Build and flow
==============

Everything is driven from the ``Makefile`` at the top of the repository and
runs from a clean clone. The tools are Verilator 5, slang, Yosys with
``read_slang``, Icarus Verilog and Python 3 with NumPy and SciPy. Synthesis and
layout use the OpenROAD flow scripts with the ASAP7 platform, found through
``FLOW_HOME`` (``/opt/orfs/flow`` by default). Every target writes under
``build/`` (``BUILD``), which is not versioned.

File lists
==========

Each unit has ``rtl/<dir>/<unit>.f`` with its own files in compile order,
relative to the repository root, one per line. ``rtl/common/common.f`` holds
``dr_pkg.sv`` and the shared blocks. ``rtl/dr_dfe.f`` is the product, with the
shared files first. The simulation models of the memory macros are in
``rtl/sim/sim.f`` and are never given to synthesis, which sees the macros as
black boxes through their liberty views.

Targets
=======

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Target
     - What it runs
     - What makes it fail
   * - ``lint``
     - Verilator ``--lint-only -Wall`` and slang on the product (``dr_dfe``),
       on one path (``dr_path``) and on ``dr_solve`` and ``dr_corr``, which
       the product does not instance yet, with ``rtl/lint_waivers.vlt``
     - Any Verilator or slang warning or error, or a missing file list
   * - ``elab``
     - Yosys ``read_slang -D SYNTHESIS``, ``hierarchy`` and ``proc`` on a
       flattened design, a count of latch cells, then ``opt -fast`` and
       ``check -assert``. One path (``dr_path``), ``dr_solve`` and
       ``dr_corr`` are checked whole, and the product with the paths as black
       boxes, which keeps the run short. Then ``syn/boundary.sh`` compares
       the input-to-output paths at the ports of every unit of ``dr_dfe``
       and of every unit inside ``dr_path``, ``dr_cfr``, ``dr_rx_path`` and
       ``dr_adapt`` (the ``BOUNDARY_OPENED`` list of the Makefile) with
       ``syn/boundary_paths.tsv`` (design description, section "Outputs
       between units"), two units at a time, in 52 to 89 s
     - A latch cell, a combinational loop, an undriven or multiply driven net,
       or a log without the check summary. A unit path missing from the
       table or a row whose path is gone, two listed paths that meet across
       a connection of ``dr_dfe`` or of an opened unit, also through the
       ports of the opened units, or a unit or result the boundary check
       cannot read
   * - ``formal``
     - The SymbiYosys proofs in ``formal/``, through ``scripts/formal.sh``.
       The peak proof of ``dr_cfr_det`` is by k-induction at depth 4, the
       bank proof of ``dr_cfr_gen`` is bounded at depth 40 with three
       generators, the actuator bank proofs are by k-induction at depths
       8 and 16, the loop's idle-bank proof on ``dr_loop_regen`` is
       bounded at depth 24 with two paths, the NCO phase proof on
       ``dr_duc_nco`` is by k-induction at depth 8, and the three clipper
       proofs are bounded at depths 11 and 15 (the CFR design description,
       section "Formal", gives their sizes)
     - A proof that fails, is undecided or does not run
   * - ``mults``
     - Counts the multipliers of one actuator (``dr_dpd_act``)
     - More than 56, none at all, or no count in the Yosys output
   * - ``test``
     - Every test in ``TESTS``, in parallel
     - Any failed test, or no test at all
   * - ``synth``
     - The OpenROAD flow up to synthesis on the product (``SYNTH_TOP``,
       ``FLOW_F``), then ``syn/synth_timing.tcl`` for area and setup timing
       per unit
     - No netlist, no cell count and area in the synthesis report, no
       timed endpoint, or a missing section of ``synth_timing.txt``
   * - ``synth-units``
     - ``make synth`` on each module of ``SYNTH_UNITS`` in turn, through
       ``syn/synth_units.sh``, with one summary line per module
     - A failed or timed-out run (``UNIT_TIMEOUT``, 3,600 s by default)
   * - ``joint-timing``
     - The paths of ``syn/boundary_paths.tsv`` at the units of ``dr_dfe``,
       timed from flop to flop through the ``make synth`` netlists of their
       units and of the units that drive and receive them, linked under a
       top level generated from ``dr_dfe`` (``syn/joint.sh``,
       ``syn/joint.py`` and ``syn/joint_timing.tcl``). The rows of units
       that the top does not instantiate are left out and their units named.
       ``JOINT_TOP=dr_adapt`` reads the engine instead, for the rows of its
       units
     - A missing netlist or one older than the RTL, unit ports that differ
       from ``dr_dfe``, a listed path that starts or ends in the top level's
       own logic, a path that is not flop to flop, negative slack, or a
       missing or unparsed line of ``joint_timing.txt``
   * - ``gls``
     - The synthesized netlist of ``dr_txout`` in Icarus from X against
       the RTL in Verilator, on the same stimulus (``dv/gls``). With
       ``GLS_NETLIST=routed`` the netlist of its layout is run instead
     - An output that is unknown or differs from the RTL in any cycle after
       the reset release, a missing netlist or tool, or a run without
       ``PASS``
   * - ``area``
     - Yosys ``synth``, ``dfflibmap`` and ``abc`` on one unit
       (``AREA_TOP``, ``dr_cfr`` by default) with the slow-corner RVT
       libraries, ``stat`` per module, then OpenSTA on the netlist with
       ``syn/constraint.sdc``, reset pins excluded
     - No chip area or no worst slack in the reports
   * - ``pnr``
     - The OpenROAD flow to the end on one module (``PNR_TOP``), then
       ``syn/pnr_report.tcl`` for area, utilization, setup, hold, recovery
       and removal slack and power at both corners
     - A missing report or summary line, a router DRC violation, recovery
       or removal without a timed endpoint, or negative setup, hold,
       recovery or removal slack at either corner
   * - ``mutants``
     - The fault table rows of the units that are in CI
     - A fault that no test catches

CI runs ``.ci/run``, which checks that the tools are on the path, installs
z3 and ccache if they are missing, installs NumPy and SciPy into
``build/ci-venv`` and then runs ``make lint elab mults formal test mutants``
with one test job per core. ``synth``, ``synth-units``, ``joint-timing``,
``area``, ``pnr``, ``gls``, ``coverage`` and ``regress`` are run by hand.

CI has to fit in 150 CPU-minutes, so that it ends in about 80 minutes on a
machine of two cores. Most of that time is C++ compilation of the Verilator
models. Three measures keep it down. Every Verilator build goes through
ccache with its cache in ``build/ccache`` (``HOME`` may be empty in CI), so
the fault runs, which rebuild a model with one line changed, compile only the
files that line touches. Verilator's cold code (``OPT_SLOW``, the
constructors and the initial blocks) is compiled at ``-O0``, and the
evaluation code at ``-O1``. The proofs run ``JOBS`` at a time. The test
runner records the wall and CPU seconds of each test in its result file
(a line ``time wall=W cpu=C``) and prints the slowest tests and the sum
at the end of a run, and ``.ci/run`` prints the cache statistics.

Tests
=====

A test plugs in through a fragment, ``dv/unit/<unit>/unit.mk`` for unit tests
or ``dv/tests/*.mk`` for tests of the whole block. The fragment appends the
test name to ``TESTS`` and defines ``test-<name>``, which builds into
``$(BUILD)/<name>``, runs the test and exits non-zero on failure. A fragment
uses these variables:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Variable
     - Meaning
   * - ``BUILD``
     - Output folder, ``build`` by default
   * - ``VERILATOR``
     - The Verilator command
   * - ``VL_TEST_FLAGS``
     - Common flags for a test build (``--binary --timing --assert``, random
       initial values, two compile jobs)
   * - ``VL_RUN_FLAGS``
     - Run-time flags, random reset values and the seed ``SEED``
   * - ``SEED``
     - Seed of the run, 1 by default

Every test starts from random initial state with assertions on, uses a fixed
seed, has a cycle watchdog and ends by printing a line ``PASS`` or ``FAIL``.
``make test`` runs the tests with ``-k``, ``JOBS`` at a time (4 by default),
each under a wall-clock limit of ``TEST_TIMEOUT`` seconds (600). A test passes
only when its target exits with 0 and the last ``PASS`` or ``FAIL`` line of its
log is ``PASS``, and no line of the log starts with ``%Error``. The logs are in
``$(BUILD)/results``. The summary gives one line per test and ends with a line
such as ``12 passed, 1 failed``. ``make list-tests`` prints the test names, and
a single test runs with ``make test-<name>``.

Counting multipliers
====================

The actuator's budget is in real multipliers as Yosys counts them. We read the
actuator and the shared blocks with ``read_slang -D SYNTHESIS``, flatten it,
run ``proc``, ``opt -full`` and ``wreduce``, and count the ``$mul`` cells that
are left. We stop before ``alumacc``, which would fold multipliers into
``$macc`` cells, and we run no ``abc``. A product by a power of two becomes a
shift and is not counted. Every other product is one multiplier whatever its
width, and so is a square. A three-multiplier complex product therefore counts
3, and the actuator comes to 8 branches x 2 lanes x 3 plus 4 for the squared
magnitude, which is 52.

Synthesis and layout
====================

``syn/config.mk`` is the flow configuration and ``syn/constraint.sdc`` the
constraints. The make targets pass the top module, the file list and the
repository path, and the flow writes to ``$(BUILD)/orfs/<top>``. The design is
read with the slang frontend and mapped by the flow's ``abc`` step at the slow
corner (``SYNTH_ARGS = -noabc`` only drops the extra ``abc`` run inside
Yosys's ``synth``).

Synthesis is hierarchical (``SYNTH_HIERARCHICAL = 1``). Every module whose
estimated size is above ``SYNTH_MINIMUM_KEEP_SIZE`` (1,000 NAND2 equivalents)
keeps its boundary, and smaller ones are flattened into their parent. The
``abc`` step then maps each kept module on its own, and many small mappings
finish far sooner than one large one. A flat ``dr_path`` run had spent over
70 minutes in ``abc`` before it was stopped. Note that the slang frontend
makes every instance a module of its own (``dr_dpd_branch$dr_path.u_dpd...``),
so the eight paths of ``dr_dfe`` are still mapped eight times. The price
is that ``abc`` cannot optimize across a kept boundary, so a path that
crosses one is timed as written in the RTL. Set ``SYNTH_HIERARCHICAL=0`` on
the make command line for a flat run. The memory macros (``fakeram7_*`` and ``fakeregfile_*``) are given by
their LEF and liberty files, have a placement halo of 2 um and no GDS. The clock
period is 2,712 ps (1 / 368.64 MHz is 2,712.67 ps, rounded down), and every
input and output has its own minimum (50 ps) and maximum (800 ps) delay. The
only exception is a false path from ``rst_n`` in ``dr_dfe``, where it drives
nothing but the clear pins of the reset synchronizer, so its release is
asynchronous to the clock. Every unit below ``dr_dfe`` gets its reset from the
synchronizer's output flop, so in a unit run ``rst_n`` has the port delays of
any other input, and the layout times its release by the recovery and removal
checks of every flop it clears.

The port delays are given against a virtual clock, ``io_clk``, whose source
latency is the insertion delay of a laid-out clock tree (250 ps, as
measured in a ``dr_txout`` layout), and the real clock gets the same ideal
latency before clock tree synthesis. A unit's ports face flops of the
neighbouring units, which sit on the same tree. With the delays given
against the ideal clock at the port instead, a propagated tree made every
input a hold violation of the whole insertion delay, and the resizer filled
``dr_cap`` with over 7,000 hold buffers before it gave up. Before placement
both clocks carry the same latency, so every slack is as it was. The latest
output arrival in ``synth_timing.txt`` is counted from the clock edge at
the launching flop. The product top is ``dr_dfe`` (``SYNTH_TOP``) and the layout is
run on one path, ``dr_path`` (``PNR_TOP``). A file list may name other lists
with ``-f``, so the engine units run as, for example,
``make synth SYNTH_TOP=dr_solve FLOW_F=rtl/adapt/dr_engine.f``.

The flow stops on any inferred memory above ``SYNTH_MEMORY_MAX_BITS``. Our
RAMs never reach it, because the wrappers keep flop arrays at 4,096 bits or
less, but Yosys also turns constant tables into ROMs (the CFR prototypes are
2,048 x 16) and the DUC carrier histories into one 8,832-bit array. These
map to logic, so ``syn/config.mk`` raises the limit to 32,768 bits.

After synthesis, ``syn/synth_timing.tcl`` loads the netlist in OpenROAD and
writes ``synth_timing.txt`` beside the flow's reports. It times setup at the
slow corner with an ideal clock and no wire load, and it leaves out the
recovery and removal checks of the asynchronous reset pins, because the
reset net is not buffered before placement. Only data pins are therefore
timed, and the reset release is left to the layout. The
report gives, per unit (the first two levels of the instance path, whether
joined by the dot of a flattened name or the slash of a kept module), the
cells, their area, the worst slack, the number of failing endpoints, and
the worst path. The gates of a flattened module lose their hierarchical
names, so a gate is counted for the unit of the nearest register or macro
that it drives. The script finds it by walking back from every register
breadth first, since a recursive walk overflowed Tcl's nesting limit on
long gate chains. The report also gives the latest arrival at an output
port. Every unit is timed alone with 800 ps of input delay, so an output
that arrives later than that has to be timed together with the unit that
receives it ("Top level, registers and TDD timer", section "Outputs
between units"). ``make joint-timing`` does that for the listed paths
(section "Joint timing of the listed paths" below). ``make synth`` prints
the table, and it does not fail on negative slack, which is for the layout
to judge.

``make synth-units`` runs the units one after the other and appends a line
per unit to ``build/synth-units/summary.txt`` with the cells, the area in
um2, the worst setup slack and the failing endpoints, the latest output
arrival, the run time in minutes and the commit. A commit followed by
``+changes`` means that the RTL had uncommitted edits. Each unit starts
from an empty ``build/orfs/<unit>``. For example::

   make synth-units SYNTH_UNITS="dr_txout dr_tdd"
   make synth-units FLOW_F=rtl/adapt/dr_engine.f SYNTH_UNITS="dr_cap dr_align"

Layout
======

``make pnr PNR_TOP=<module>`` writes to ``build/pnr/<module>``, apart from
the synthesis runs. Pass ``NUM_CORES`` to limit the threads of OpenROAD.
After the flow's last step, ``syn/pnr_report.tcl`` loads the final
database with the extracted parasitics and writes ``pnr_summary.txt`` beside
the flow's reports. It gives the core area, the cell area over it as the
utilization, the worst and total negative setup and hold slack at the slow
(``WC``) and fast (``BC``) corners, the same for recovery and removal with
the number of endpoints they time, and the total power at each corner with
the default switching activity of the inputs. ``syn/check_flow.sh`` adds
the violation count of the router's DRC report and fails on any missing line,
on a violation, on negative slack, and on recovery or removal without an
endpoint, because then the reset release was not timed.

The whole product cannot be laid out on this machine. The flow routes about
30,000 cells an hour and needs about 18 GB for 60,000 cells, while the
product comes to about 8.5 million cells and one path to 935,212 (sums of
the unit runs, section "Synthesis results"). Routing the product would
take some 280 hours. Layout is therefore run on
units, ``dr_txout`` for the standard cells and ``dr_dpd_branch`` for the
register-file macros. The macros are placed by the flow's macro placer with
a halo of 2 um, and the platform's power grid ties their M4 pins to the M5
stripes. 

Sign-off layouts
----------------

The layouts that sign off the units today are those of the table below,
run at 2,712 ps with the reset release timed. Each ran with
``make pnr PNR_TOP=<unit> NUM_CORES=4`` on a copy of the commit named, one
at a time, beside the team's simulations. All four take a hold margin of
50 ps from ``syn/config.mk``, and other units keep 20 ps. In a unit run ``rst_n`` reaches the clear pin of every flop through the
buffer tree that the flow builds, so recovery and removal are timed on
every one of them, launched from the port delays of the virtual I/O clock.

.. list-table:: Sign-off layouts at 2,712 ps
   :header-rows: 1
   :widths: 22 17 17 17 17 10

   * - Unit and commit
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Recovery WC / BC (ps)
     - Removal WC / BC (ps)
     - Reset endpoints
   * - ``dr_rx_agc``, ``fce37c8``
     - +624.2 / +1,180.2
     - +101.8 / +12.3
     - +1,209.5 / +1,418.7
     - +112.0 / +167.8
     - 978
   * - ``dr_txout``, ``fce37c8``
     - +149.2 / +950.5
     - +111.8 / +14.2
     - +1,093.5 / +1,392.7
     - +116.5 / +178.1
     - 1,632
   * - ``dr_cap``, ``17f1159``
     - +861.2 / +1,344.9
     - +76.4 / +10.1
     - +1,211.3 / +1,424.7
     - +269.3 / +238.5
     - 309
   * - ``dr_dpd_branch``, ``2778044``
     - +928.2 / +1,317.1
     - +100.2 / +20.2
     - +1,716.4 / +1,679.2
     - +115.5 / +162.3
     - 7

The reset tree of each unit came out of the flow's buffering with more
than 100 ps of removal slack and more than 1 ns of recovery slack at both
corners, so the release has room at both ends of
the cycle. A layout of ``dr_cap`` or ``dr_dpd_branch`` with the 20 ps
margin missed fast-corner hold by 0.5 ps and 5.6 ps after detailed routing,
as ``dr_txout`` and ``dr_rx_agc`` had before, so all four now take 50 ps.
The routed ``dr_txout`` netlist passed ``make gls GLS_NETLIST=routed``.
Detailed routing of ``dr_cap`` peaked at 18.3 GB on four threads, so it
ran with at most two simulations beside it.

Earlier layouts
---------------

The runs below were made with the earlier constraints, which had a 2,713 ps
clock and a false path from ``rst_n`` in every run, so none of them timed
the reset release and their summaries have no recovery or removal lines.

.. list-table:: ``make pnr PNR_TOP=dr_txout``, first run
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - WC
     - BC
   * - Setup WNS and TNS (ps)
     - +378.5, 0
     - +1,195.0, 0
   * - Hold WNS and TNS (ps)
     - +47.8, 0
     - -3.2, -68.5
   * - Power (mW)
     - 14.66
     - 24.49

The core of that run is 9,110 um2 with 3,971 um2 of cells (43.6 %), and
the router left no DRC violation. It was made on commit ``e28ffa1``, before
the hold margin and the raised buffer limit of ``syn/config.mk``, and misses
hold at the fast corner by 3.2 ps on register-to-register paths of the
output pipeline. A second run from clock tree synthesis on with the margin,
on one thread, was stopped at the end of the session after the first
detailed-routing iteration (5,411 violations left).

The first ``dr_dpd_branch`` run stopped in clock tree synthesis, where hold
repair reached the resizer's limit of 20 % added buffers (3,414), almost all
of them on the input ports. With the limit raised the second run got
through clock tree synthesis and global routing (3,449 hold buffers, setup
+749.8 ps at the slow corner on global-route parasitics). It was stopped at
the end of the session in the second detailed-routing iteration, with 834
violations left. Its die is 83.8 um square, with a core of 6,327 um2 and
2,882 um2 of cells (46 %). Both ``fakeregfile_128x64`` macros are placed and
locked inside the core, one at each side, with the 2 um halo.

Later runs, with the port delays on the virtual I/O clock, are summarized
below. ``dr_dpd_branch`` passed on its third run. ``dr_cap`` passed on its
third run, started alone at the start of the work, after two runs whose
detailed routing the machine's memory had ended. Its detailed routing took
60 minutes on two threads and peaked at 16.6 GB, so a layout of this size
needs the machine to itself while it routes.

.. list-table:: Later layouts (``make pnr PNR_TOP=<unit>``)
   :header-rows: 1

   * - Unit and commit
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Router DRC
     - Verdict
   * - ``dr_dpd_branch``, ``d7f4b24``
     - +740.7 / +1,340.7
     - +79.7 / +8.1
     - 0
     - passed
   * - ``dr_cap``, ``68b2213``
     - +769.3 / +1,221.4
     - +74.9 / +16.2
     - 0
     - passed
   * - ``dr_txout``, ``ce417d4``, hold margin 20 ps
     - +193.9 / +981.8
     - +79.9 / -20.2 (TNS -544.5)
     - 0
     - fails fast-corner hold
   * - ``dr_txout``, ``77ee4a1``, hold margin 50 ps
     - +190.6 / +979.2
     - +114.0 / +3.5
     - 0
     - passed
   * - ``dr_rx_agc``, ``24565cc``, hold margin 20 ps
     - +743.8 / +1,228.5
     - +75.1 / -12.2 (TNS -212.6)
     - 0
     - fails fast-corner hold
   * - ``dr_rx_agc``, same RTL, hold margin 50 ps
     - +721.6 / +1,217.3
     - +101.3 / +19.8
     - 0
     - passed

The fourth ``dr_txout`` run closed hold at the slow corner with 4,127 hold
buffers from clock tree synthesis, but the fast corner still misses on
register-to-register paths of the output pipeline, as in the first run
(-3.2 ps). Most likely the routed parasitics at the fast corner eat the
margin, because the flow repairs hold before detailed routing. We did not
check this path by path. ``make gls
GLS_NETLIST=routed`` passed on this run's netlist. The fifth run, with
``HOLD_SLACK_MARGIN=50`` on the command line, inserted 8,806 hold buffers
and passed at both corners. The receive gain control ``dr_rx_agc`` (22,553 cells after
synthesis) missed fast-corner hold in the same way with 20 ps, and passed
with 50 ps taken from ``syn/config.mk`` (2,596 hold buffers, 39 minutes,
detailed routing at 9.3 GB).

Gate-level check
================

``make gls`` simulates the synthesized ``dr_txout`` netlist
(``1_2_yosys.v``, written by ``make synth SYNTH_TOP=dr_txout``, which the
target runs if the netlist is missing) with the ASAP7 cell models of the
flow, without timing. Nothing has an initial value, so every flop starts
at X. The testbench ``dv/gls/dr_txout_gls_tb.sv`` holds reset for four
cycles and then drives 4,000 cycles of samples and sideband from a xorshift
generator, with gating windows, ramps, saturation, protection trips and
clears, peak-meter clears and a change of gain, threshold and meter length
halfway. Pair mode is on in the middle half, with the partner's window sum
taken from the generator. The same testbench is built from the RTL in Verilator with random
initial values and writes every output after the reset release to
``expected.hex``. The Icarus run compares against that file cycle by
cycle, and it fails on any unknown output bit or any difference.

``make mults`` counts the ``$mul`` cells of the actuator after coarse
synthesis and fails above 56. ``make mults MULT_TOP=<module>`` counts any
other module of the product without a limit.

Synthesis results
=================

Runs at 2,712 ps
----------------

These runs are the current figures. ``make synth-units`` ran the units on
one core of the machine, beside the layouts and the team's simulations,
on a copy of the commit named. ``dr_cfr_pulse`` and ``dr_loop`` were run
on ``e700e42`` because their RTL changed after ``fce37c8``, and ``dr_duc``
ran there too, with RTL unchanged. Slack is the worst setup slack before
placement at the slow corner, data pins only, and the latest output is the
arrival at an output port, input delay included.

.. list-table:: Unit runs at 2,712 ps
   :header-rows: 1
   :widths: 20 11 10 10 16 13 8 12

   * - ``SYNTH_TOP=``
     - Cells
     - Area
     - Slack (ps)
     - Failing endpoints
     - Latest output (ps)
     - Minutes
     - Commit
   * - ``dr_txout``
     - 29,675
     - 3,814
     - +373.8
     - 0 of 2,380
     - 158
     - 3
     - ``fce37c8``
   * - ``dr_tdd``
     - 35,656
     - 5,704
     - +1,361.6
     - 0 of 8,004
     - 1,240
     - 2
     - ``fce37c8``
   * - ``dr_regs``
     - 56,348
     - 7,743
     - +1,180.3
     - 0 of 14,424
     - 582
     - 3
     - ``fce37c8``
   * - ``dr_regs_rx``
     - 45,331
     - 6,886
     - +985.2
     - 0 of 11,969
     - 1,445
     - 3
     - ``fce37c8``
   * - ``dr_clip``
     - 28,871
     - 4,239
     - +505.2
     - 0 of 3,931
     - 328
     - 2
     - ``fce37c8``
   * - ``dr_cfr_table``
     - 119,162
     - 15,952
     - +1,548.8
     - 0 of 20,548
     - 100
     - 2
     - ``fce37c8``
   * - ``dr_cfr_stage``
     - 124,351
     - 17,135
     - +412.7
     - 0 of 11,725
     - 1,074
     - 9
     - ``fce37c8``
   * - ``dr_dpd_act``
     - 153,409
     - 24,288
     - +1,261.9
     - 0 of 13,386
     - 272
     - 12
     - ``fce37c8``
   * - ``dr_cap``
     - 12,381
     - 28,418
     - +1,204.5
     - 0 of 1,486
     - 406
     - 2
     - ``fce37c8``
   * - ``dr_adapt_regs``
     - 15,643
     - 2,271
     - +1,299.0
     - 0 of 4,063
     - 333
     - 1
     - ``fce37c8``
   * - ``dr_solve``
     - 61,955
     - 10,785
     - +1,002.5
     - 0 of 6,718
     - 345
     - 5
     - ``fce37c8``
   * - ``dr_align``
     - 211,230
     - 27,016
     - +674.8
     - 0 of 14,661
     - 1,166
     - 14
     - ``fce37c8``
   * - ``dr_rx_agc``
     - 22,553
     - 2,874
     - +985.6
     - 0 of 1,863
     - 211
     - 2
     - ``fce37c8``
   * - ``dr_dpd_branch``
     - 16,304
     - 2,589
     - +1,261.9
     - 0 of 1,269
     - 98
     - 2
     - ``fce37c8``
   * - ``dr_cfr_pulse``
     - 19,008
     - 2,269
     - +543.1
     - 0 of 1,005
     - 1,403
     - 2
     - ``e700e42``
   * - ``dr_loop``
     - 71,107
     - 12,130
     - +797.7
     - 0 of 11,514
     - 435
     - 3
     - ``e700e42``
   * - ``dr_duc``
     - 347,790
     - 45,192
     - +717.2
     - 0 of 29,387
     - 1,239
     - 21
     - ``e700e42``

The outputs past the 800 ps budget are listed paths of the boundary table,
timed together with their neighbours by ``make joint-timing`` or inside the
``dr_path`` and ``dr_rx_path`` runs, and ``s_axis_tready`` of ``dr_duc``,
which leaves the product. ``dr_corr``, ``dr_path`` and ``dr_rx_path`` were
not run again at 2,712 ps. Their latest runs, at 2,713 ps, are in the
sections below.

Runs at 2,713 ps
----------------

The units of one path and the shared blocks were run one after the other
by ``make synth-units`` on one core of the shared machine, the engine units
with ``FLOW_F=rtl/adapt/dr_engine.f``. Every run in this section used the
earlier 2,713 ps clock. Area is the flow's chip area in um2
and includes the macros at their liberty area. Slack is the worst setup
slack before placement at the slow corner, data pins only, and the latest
output is the arrival at an output port, input delay included. The commit
is the one the run was started on. The path units were measured on the RTL
of commit ``a122ad2``, which the later commits on this list did not change,
and the engine units on the RTL of ``86bcc27``. ``dr_dpd_act`` and
``dr_txout`` were run again with the dual-band pair logic, the actuator
on ``d5a5fbd`` (it was 144,163 cells and 23,094 um2 with +1,263 ps on
``7cdfa7e``).

.. list-table:: Unit runs
   :header-rows: 1
   :widths: 20 11 10 10 16 11 9 13

   * - ``SYNTH_TOP=``
     - Cells
     - Area
     - Slack (ps)
     - Failing endpoints
     - Latest output (ps)
     - Minutes
     - Commit
   * - ``dr_duc_feed``
     - 5,044
     - 642
     - +784
     - 0 of 442
     - 1,079
     - 2
     - ``c4eed5c``
   * - ``dr_duc_halfband``
     - 120,665
     - 17,007
     - +960
     - 0 of 16,568
     - 124
     - 13
     - ``c4eed5c``
   * - ``dr_duc_x3``
     - 117,139
     - 14,853
     - +959
     - 0 of 8,087
     - 98
     - 13
     - ``c4eed5c``
   * - ``dr_duc_nco``
     - 36,080
     - 3,738
     - +1,070
     - 0 of 872
     - 171
     - 5
     - ``c4eed5c``
   * - ``dr_duc``
     - 347,270
     - 45,275
     - +835
     - 0 of 29,389
     - 1,012
     - 37
     - ``c4eed5c``
   * - ``dr_cfr_stage``
     - 124,293
     - 17,119
     - +414
     - 0 of 11,725
     - 824
     - 15
     - ``c4eed5c``
   * - ``dr_cfr_table``
     - 119,162
     - 15,952
     - +1,550
     - 0 of 20,548
     - 100
     - 5
     - ``7f23865``
   * - ``dr_cfr_pulse``
     - 18,987
     - 2,255
     - +662
     - 0 of 1,004
     - 1,088
     - 6
     - ``7f23865``
   * - ``dr_clip``
     - 28,920
     - 4,247
     - +422
     - 0 of 3,931
     - 328
     - 10
     - ``a81c364``
   * - ``dr_dpd_act``
     - 153,409
     - 24,288
     - +1,263
     - 0 of 13,386
     - 272
     - 9
     - ``d5a5fbd``
   * - ``dr_txout``
     - 29,675
     - 3,814
     - +375
     - 0 of 2,380
     - 158
     - 4
     - ``41c0076``
   * - ``dr_regs``
     - 54,391
     - 7,494
     - +668
     - 0 of 14,037
     - 1,195
     - 33
     - ``1c65deb``
   * - ``dr_tdd``
     - 8,553
     - 1,444
     - +771
     - 0 of 2,699
     - 1,092
     - 5
     - ``e28ffa1``
   * - ``dr_dpd_arb``
     - 278
     - 27
     - +936
     - 0 of 127
     - 927
     - 2
     - ``a81c364``
   * - ``dr_cap``
     - 12,644
     - 28,440
     - +1,273
     - 0 of 1,486
     - 408
     - 2
     - ``86bcc27``
   * - ``dr_align``
     - 211,328
     - 27,005
     - +676
     - 0 of 14,661
     - 915
     - 26
     - ``86bcc27``
   * - ``dr_adapt_regs``
     - 16,295
     - 2,329
     - +1,381
     - 0 of 4,063
     - 402
     - 3
     - ``f83bdef``
   * - ``dr_solve``
     - 61,955
     - 10,785
     - +1,004
     - 0 of 6,718
     - 345
     - 8
     - ``f83bdef``
   * - ``dr_loop``
     - 69,720
     - 11,919
     - +797
     - 0 of 11,258
     - 821
     - 5
     - ``df5de7f``
   * - ``dr_corr``
     - 554,278
     - 64,264
     - +388
     - 0 of 23,242
     - 272
     - 64
     - ``df5de7f``
   * - ``dr_path``
     - 961,664
     - 132,239
     - +933
     - 0 of 92,534
     - 314
     - 116
     - ``df5de7f``

Every unit met 2,713 ps before placement. The DUC units, which fail by
up to 63,985 ps under ``make area`` (section "Quick area and timing"), meet
once the flow buffers their fanout, and ``dr_duc`` as a whole keeps
+835 ps. ``dr_cfr`` itself was not run. Its parts add up to 415,655 cells
and 56,692 um2 (``dr_cfr_pulse``, two ``dr_cfr_stage``, ``dr_cfr_table``
and ``dr_clip``), without the shared reciprocal square root. One path is
then, as a sum of the unit runs above, 936,245 cells and 128,784 um2
(``dr_duc``, the ``dr_cfr`` parts, ``dr_dpd_act`` and ``dr_txout``), and
the eight paths are 7,489,960 cells and 1,030,272 um2. The shared blocks
(``dr_regs``, ``dr_tdd``, eight ``dr_dpd_arb``, ``dr_cap``, ``dr_align``,
``dr_adapt_regs``, ``dr_solve``, ``dr_loop`` and ``dr_corr``) add 991,388
cells and 153,896 um2, so the whole product comes to 8,481,348 cells and
1,184,168 um2, also as a sum.

The whole ``dr_path``, synthesized as one unit, comes out 2.7 % larger than
the sum of its parts (961,664 cells and 132,239 um2), and it meets with
+933 ps. Its worst slack is better than that of ``dr_cfr_stage`` or
``dr_clip`` on their own, most likely because inside the path their inputs
come from registers of the neighbouring unit instead of through the input
delay of the constraints. The worst paths of the two runs were not compared
one by one. Eight such paths and the shared blocks make 8,684,700 cells
and 1,211,806 um2, again as a sum. Yosys and ``abc`` took 94 minutes, and
the run reached the 100-minute limit given to it (``UNIT_TIMEOUT=6000``)
in ``syn/synth_timing.tcl``. That step was finished by
``make synth SYNTH_TOP=dr_path`` on the same work folder in 16 minutes.
The per-unit table of that report does not attribute the kept
hierarchical modules to their parents, so only the totals are given.

These runs came before ``dr_dpd_arb`` moved into ``dr_path``. The sums above
count its eight copies with the shared blocks, and the whole-path run does
not contain it (278 cells per path in its own run).

Runs of the registered port and the receive chain
-------------------------------------------------

The units changed since their last runs were run again with ``make synth``,
each on a copy of the commit named. ``dr_loop`` and ``dr_corr`` ran on
``b977676`` with the port constraints of that commit, ``dr_regs`` and
``dr_path`` on ``956b7a2`` and ``dr_rx_path`` on ``cfd6318``, both with the virtual I/O
clock. The machine was shared with two layouts and the simulations of the
team, so the run times are long.

.. list-table::
   :header-rows: 1
   :widths: 18 11 10 10 15 22 14

   * - ``SYNTH_TOP=``
     - Cells
     - Area
     - Slack (ps)
     - Failing endpoints
     - Latest output (ps)
     - Minutes
   * - ``dr_loop``
     - 69,716
     - 11,913
     - +789
     - 0 of 11,258
     - 821 (``status``, a wire from an input)
     - 11
   * - ``dr_corr``
     - 556,938
     - 64,541
     - +407
     - 0 of 23,302
     - 272
     - 108
   * - ``dr_regs``
     - 55,953
     - 7,609
     - +1,211
     - 0 of 14,256
     - 638 (``dpd_req``)
     - 14
   * - ``dr_path``
     - 959,157
     - 132,046
     - +933
     - 0 of 92,540
     - 1,146 (``sw_req_ready``)
     - 113
   * - ``dr_rx_path``
     - 423,154
     - 57,831
     - +569
     - 0 of 47,313
     - 453 (``events``)
     - 106

The receive path is 423,154 cells and 57,831 um2 against 132,239 um2 for
the transmit ``dr_path``. Its largest parts are the half-band engine
(167,954 cells, 25,039 um2, whose worst path is also the unit's), the x3
engine (96,840 cells, 13,374 um2) and the four mixers (2,049 um2 each). The
run came before ``dr_rx_path`` staged the downconverter's settings for its
commit (about 210 flops) and before two clip functions of ``dr_ddc`` were
rewritten for coverage, and was not repeated.

The ``dr_loop``, ``dr_corr`` and ``dr_path`` rows were run on commit
``df5de7f``. The ``dr_txout`` row is the run after pair protection was
added, which took 29,157 cells, 3,723 um2 and +463 ps before. The worst
path of both runs goes from the gain field of ``cfg`` through the gain
multiplexer into the gain multiply, which pair protection did not change,
and the pair logic itself (``u_protect``) meets with +1,341 ps. Since then ``dr_corr`` was split into ``dr_corr`` and
``dr_corr_mac`` by moving its lines unchanged, and that split was not run
through the flow again. ``dr_corr`` spent 60 of its 64 minutes in Yosys
and ``abc``. It ran into the hour's limit of ``make synth-units`` just after
the netlist was written, and the last two steps (the database and
``syn/synth_timing.tcl``) were finished by ``make synth SYNTH_TOP=dr_corr``
on the same work folder. Its worst path lies in the basis generator
(``u_basis``, 328,890 cells and 35,227 um2 of the unit), and the sixteen
``dr_cmul3`` MACs keep +1,325 ps.

Runs of the registered arbiter, the timer and the receive area
--------------------------------------------------------------

These runs followed the registered software ready of ``dr_dpd_arb``, the
frame-strobe register and decision slot of ``dr_tdd`` with the receive
pages' own copy of the take, and the compensation queue of ``dr_rx_agc``.
Each ran with ``make synth SYNTH_TOP=<unit>`` on a copy of the commit named,
one core each, while a layout and the team's simulations used the other
cores. ``dr_rx_path`` ran twice, before (``68b2213``) and after
(``23ab4f6``) the compensation queue.

.. list-table::
   :header-rows: 1
   :widths: 18 11 10 10 15 22 8 12

   * - ``SYNTH_TOP=``
     - Cells
     - Area
     - Slack (ps)
     - Failing endpoints
     - Latest output (ps)
     - Minutes
     - Commit
   * - ``dr_path``
     - 959,704
     - 132,113
     - +933
     - 0 of 92,659
     - 351 (``dpd_status``)
     - 57
     - ``d6b5223``
   * - ``dr_tdd``
     - 35,557
     - 5,701
     - +1,363
     - 0 of 8,004
     - 1,240 (``commit_take``)
     - 3
     - ``525cbd1``
   * - ``dr_regs_rx``
     - 45,331
     - 6,886
     - +986
     - 0 of 11,969
     - 1,445 (``req_ready``)
     - 6
     - ``525cbd1``
   * - ``dr_rx_path``
     - 424,586
     - 58,126
     - +491
     - 0 of 47,526
     - 453 (``events``)
     - 32
     - ``68b2213``
   * - ``dr_rx_path``
     - 417,537
     - 57,232
     - +656
     - 0 of 46,788
     - 421 (``events``)
     - 31
     - ``23ab4f6``

The software ready no longer appears among the late outputs of
``dr_path``, whose latest output is now a status bit at 351 ps. The
commit outputs of ``dr_tdd`` and ``req_ready`` of ``dr_regs_rx`` arrive
after the 800 ps output budget. Both are paths from an input to an output
that the boundary table lists (design description, section "Outputs between
units"), and the inputs they start from leave flops of ``dr_regs`` or
``dr_tdd``. Counted from the 800 ps input delay of the unit run, they spend
440 ps and 645 ps in the unit. Their receivers keep more than that as slack
in their own runs: ``dr_regs_rx`` +986 ps against ``commit_take`` 440 ps
late, and ``dr_regs`` +1,211 ps (on ``956b7a2``) against ``req_ready``
645 ps late. The joint paths have since been timed in one run (section
"Joint timing of the listed paths").

The compensation queue saves 677 um2 in ``u_agc.u_comp`` (2,331 to
1,654 um2), and the whole receive path 894 um2 (58,126 to 57,232 um2). The
half-band engine is the largest part of the path (167,252 cells and
25,003 um2) and holds its delay lines in flops. ``dr_tdd`` grew from
1,444 um2 to 5,701 um2 since its last run, nearly all of it the receive
window of every path (``g_rx.u_rx``, 4,242 um2).

Joint timing of the listed paths
--------------------------------

On ``fce37c8``, at 2,712 ps and on the netlists of the runs above, all 11
listed paths of ``dr_regs``, ``dr_tdd`` and ``dr_regs_rx`` met flop to flop,
the worst with +1,638 ps from ``commit_armed`` of ``dr_regs`` through
``commit_take`` of ``dr_tdd`` into the actuator settings of ``dr_regs``.
``commit_take`` left ``dr_tdd`` at 436 ps and ``req_ready`` left
``dr_regs_rx`` at 514 ps at the latest. The figures further down in this
section are from the earlier runs at 2,713 ps.

A unit run gives every input the whole 800 ps budget, so a listed path
from an input to an output looks late at the port even when its input
leaves a flop early in the cycle. ``make joint-timing`` times these paths
as the product has them. It reads ``dr_dfe`` at its default configuration
with the units as empty boxes, as the boundary check does, and takes from
``syn/boundary_paths.tsv`` the units of the listed paths together with the
units that drive their inputs and receive their outputs. For the present
table these are ``dr_regs``, ``dr_tdd`` and ``dr_regs_rx``. Rows of a unit
that ``dr_dfe`` does not instantiate itself, such as ``dr_dpd_arb`` inside
the path, are left out, and the run names their units in its log. The
flow runs of ``dr_path`` and ``dr_rx_path`` time the rows inside them.
``make joint-timing JOINT_TOP=dr_adapt`` does the same with ``dr_adapt``
in place of ``dr_dfe``, for the row of ``dr_align`` inside the engine,
whose joint set is ``dr_loop``, ``dr_align`` and ``dr_corr`` (design
description, section "Outputs between units"). ``syn/joint.py``
writes a top level, ``dr_joint``, into ``$(BUILD)/joint`` with one instance
of each unit, connected bit by bit as in ``dr_dfe``. A unit port bit that
comes from or goes to any other unit becomes a port of ``dr_joint``, so
``syn/constraint.sdc`` applies unchanged. ``syn/joint_timing.tcl`` then
links the three ``make synth`` netlists (``1_2_yosys.v``) under it in
OpenROAD with the liberty files, corners and constraints of the unit runs,
and times setup at the slow corner with an ideal clock and no wires, on
data pins only, as ``syn/synth_timing.tcl`` does.

For every listed path, the worst path through the unit's input pins and
then its output pins is found, along with the worst path that ends in each
receiving unit. ``joint_timing.txt`` gives a summary line for each and the
full path report, and the latest arrival at the output from any start.
The target fails when a path does not start and end at a flop, when a
slack is negative, and when a line of the summary or the path report of a
listed path is missing or cannot be parsed. It also refuses to run on a
missing netlist, a netlist older than a file of ``rtl/dr_dfe.f``, a module
name defined in two netlists, or unit ports whose names or widths differ
from ``dr_dfe``. The netlists must therefore come from ``make synth`` on
the same RTL.

The three units were synthesized again with ``make synth SYNTH_TOP=<unit>``
on ``8229938``, one at a time on two cores, and gave the
figures of their earlier runs: ``dr_regs`` 55,953 cells and +1,211 ps
(about 3 minutes), ``dr_tdd`` 35,557 cells and +1,363 ps (2 minutes), and
``dr_regs_rx`` 45,331 cells and +986 ps (3 minutes). ``make joint-timing``
then ran on ``5d0c055``, which changed no RTL, in just under 2 minutes.
Every one of the 11 listed paths met.

.. list-table:: Listed paths timed together (``make joint-timing``)
   :header-rows: 1
   :widths: 12 20 9 9 25 25

   * - Unit
     - Input to output
     - Slack (ps)
     - Output (ps)
     - Start flop
     - End flop
   * - ``dr_tdd``
     - ``commit_armed`` to ``commit_take``
     - +1,678
     - 324
     - ``u_regs/commit_armed``
     - ``u_regs/u_actuator/bin_delay[135]``
   * - ``dr_tdd``
     - ``builds_busy`` to ``commit_take``
     - +1,710
     - 285
     - ``u_regs/builds_busy``
     - ``u_regs/u_actuator/bin_delay[135]``
   * - ``dr_tdd``
     - ``commit_armed`` to ``commit_apply``
     - +2,050
     - 287
     - ``u_regs/commit_armed``
     - ``u_regs/path_cfg[470]``
   * - ``dr_tdd``
     - ``builds_busy`` to ``commit_apply``
     - +2,064
     - 272
     - ``u_regs/builds_busy``
     - ``u_regs/path_cfg[470]``
   * - ``dr_tdd``
     - ``commit_armed`` to ``table_late``
     - +2,357
     - 250
     - ``u_regs/commit_armed``
     - ``u_regs/u_irq.irq_status_q[10]``
   * - ``dr_tdd``
     - ``commit_armed`` to ``commit_deferred``
     - +2,436
     - 168
     - ``u_regs/commit_armed``
     - ``u_regs/u_irq.irq_status_q[9]``
   * - ``dr_tdd``
     - ``builds_busy`` to ``commit_deferred``
     - +2,449
     - 154
     - ``u_regs/builds_busy``
     - ``u_regs/u_irq.irq_status_q[9]``
   * - ``dr_regs_rx``
     - ``req`` to ``req_ready``
     - +2,111
     - 497
     - ``u_regs/u_forward_rx.reg_req[38]``
     - ``u_regs/u_forward_rx.reg_req_valid``
   * - ``dr_regs_rx``
     - ``decision_slot`` to ``req_ready``
     - +2,279
     - 328
     - ``u_tdd/frame_strobe_q``
     - ``u_regs/u_forward_rx.reg_req_valid``
   * - ``dr_regs_rx``
     - ``commit_armed`` to ``req_ready``
     - +2,394
     - 214
     - ``u_regs/commit_armed``
     - ``u_regs/u_forward_rx.reg_req_valid``
   * - ``dr_regs_rx``
     - ``builds_busy`` to ``req_ready``
     - +2,431
     - 176
     - ``u_regs/builds_busy``
     - ``u_regs/u_forward_rx.reg_req_valid``

The output column is the arrival at the unit's output on that path,
counted from the clock edge at the launching flop. The worst path of every
listed path ends in ``dr_regs``. Into ``dr_regs_rx`` the commit outputs
keep at least +2,049 ps (``commit_armed`` through ``commit_take`` to
``u_regs_rx/cfg[329]``). From any start, ``commit_take`` arrives at
436 ps at the latest, ``commit_apply`` at 406 ps and ``req_ready`` at
514 ps, all within the 800 ps budget, against 1,240 ps and 1,445 ps in
the unit runs. The inputs leave their flops after about 75 ps of clock to
output and one inverter, and the logic in between takes about what it
took in the unit runs (from ``commit_armed`` to ``commit_take``, 190 ps
alone and 207 ps here with the real loads). ``decision_slot`` starts at the
timer's strobe register, ``frame_strobe_q``.

The engine has one listed path, ``dr_align`` from ``req_valid`` to
``pass_ready``, and ``make joint-timing JOINT_TOP=dr_adapt`` times it with
``dr_adapt`` as the top, on the netlists of ``dr_loop``, ``dr_align`` and
``dr_corr``. Those were made with ``make synth`` on ``7cdfa7e``, and the
run used a copy of the tree with the RTL of that commit, because the
registered solve time of ``dr_loop`` came later and the target refuses a
netlist older than the RTL. The register lies off this path. The run took
65 s and 4.3 GB, for 835,000 cells, and the path met with +1,821 ps. It
leaves ``u_loop/u_visit/align_req_valid`` at the clock edge,
``pass_ready`` leaves ``dr_align`` at 287 ps (310 ps at the latest from
any start, against 1,166 ps in the unit run of ``dr_align``), and it ends
in ``u_corr/pair_count[13]`` at 808 ps.

Earlier runs
------------

Each row below is one earlier ``make synth`` run (the command is given, with
``FLOW_F=rtl/adapt/dr_engine.f`` for the engine units).

.. list-table::
   :header-rows: 1
   :widths: 34 22 11 12 11 10

   * - ``make synth SYNTH_TOP=``
     - Design
     - Cells
     - Area
     - Slack (ps)
     - Failing
   * - ``dr_solve``
     - accumulators in flops
     - 76,799
     - 12,710
     - +926
     - 0
   * - ``dr_solve``
     - accumulators in a macro
     - 54,568
     - 9,851
     - +926
     - 0
   * - ``dr_dpd_branch``
     - LUTs in two macros, both banks per word
     - 15,611
     - 2,492
     - -234
     - 64
   * - ``dr_dpd_branch``
     - LUT write registered in the branch, hierarchical run
     - 15,790
     - 2,536
     - +1,263
     - 0
   * - ``dr_duc_x3``
     - datapaths tied to coefficient sets
     - 117,816
     - 14,942
     - +908
     - 0
   * - ``dr_txout``
     - commit ``e28ffa1``, before the shared one-hot multiplexer in the meter
     - 28,124
     - 3,661
     - +354
     - 0
   * - ``dr_corr``
     - entry RAM of 1,024 words, full power select in every slot, flat run
     - 602,531
     - 70,487
     - +247
     - 0

In ``dr_corr`` the basis generator takes 40,844 um2 (386,035 cells), the
sixteen MACs about 1,240 um2 each and the entry RAM 6,251 um2. The worst
path runs from the ``pair`` input port into the basis squares, and the
block-exponent rounding after the entry RAM keeps +824 ps. The run took two
hours on the shared machine as a flat run, 90 minutes of it in the flow's
ABC step (``abc_speed.script``). The hierarchical run of the unit table
replaces it.

Quick area and timing
=====================

``make area AREA_TOP=<module>`` (``syn/area.sh``) is a short run outside the
flow. Yosys reads the product file list, keeps the hierarchy, maps the flops
with ``dfflibmap`` and the logic with ``abc -D 2712`` to the ASAP7
slow-corner RVT cells, and OpenSTA times the netlist at 2,712 ps with an
ideal clock, data pins only. Areas include the macros at their liberty area.
Its ``timing.txt`` gives the worst slack, failing endpoints and endpoints of
every instance two levels down, the total of failing endpoints, the 500
worst endpoints and the three worst paths with their fanout.

Note that this run does not buffer high-fanout nets. In the first
``dr_loop`` run one ``INVx1`` drove 1,010 inputs and took 6.5 ns by itself.
A failing path in this report is therefore first a fanout to look at, and
the flow's own ``abc`` script (which ends with ``buffer -c`` and gate sizing)
may still close it. We fix such nets in the RTL where that is cheap, with
one-hot selects, macros or a register in front of a wide clear.

.. list-table:: Engine units in ``make area``, 2,713 ps, slow corner
   :header-rows: 1
   :widths: 16 36 10 10 12 16

   * - ``AREA_TOP=``
     - Design
     - Cells
     - Area
     - Slack (ps)
     - Worst path
   * - ``dr_loop``
     - ``dc`` buffer in flops
     - 66,754
     - 12,067
     - -7,445
     - ``dc`` buffer read address
   * - ``dr_loop``
     - ``dc`` buffer in a ``fakeregfile_64x64``, one-hot FIFO read, ratio
       operands loaded while idle
     - 55,018
     - 10,645
     - -1,805
     - job-completion enable of the set registers in ``dr_loop_sets``
   * - ``dr_cap``
     - tap mux on the binary path
     - 10,124
     - 28,207
     - -170
     - path bits into the tap mux
   * - ``dr_cap``
     - tap mux on a one-hot path
     - 9,779
     - 28,185
     - +781
     - into the observation buffer registers
   * - ``dr_cap``
     - software reads refused while the engine holds the buffers
     - 9,869
     - 28,195
     - +821
     - sequencer into the observation buffer registers
   * - ``dr_align``
     - peak search started by the request port
     - 166,357
     - 23,229
     - -7,136
     - ``req_valid`` into the clear of the correlation history
   * - ``dr_align``
     - peak search started from a register
     - 166,360
     - 23,231
     - -6,108
     - start register into the clear of the correlation history
   * - ``dr_adapt_regs``
     - counter clears decoded from the held access
     - 13,993
     - 2,103
     - -600
     - access decode into the 40 counter clears
   * - ``dr_adapt_regs``
     - one clear flop per counter
     - 14,355
     - 2,141
     - -180
     - a decode of the held access, about 240 loads
   * - ``dr_adapt_regs``
     - one-hot read and write select per register
     - 15,316
     - 2,186
     - +956
     - ``cmd_ready`` input into the command state

After the changes, 1,315 ``dr_loop`` endpoints still fail. 995 of them are
in ``dr_loop_sets``, where the completion of a job enables the per-path
set registers through one net of 840 loads. The other failing nets have
200 to 300 loads each. They are in the sequencer of ``dr_loop`` (-327 ps),
on a net from ``dr_loop_sets`` into ``dr_loop_paths`` (-180 ps), on one
register of ``dr_loop_regen`` (-100 ps) and on the idle decode of
``dr_loop_ratio`` (-60 ps).

In ``dr_align`` the peak search clears its 13-entry correlation history
(1,196 flops) at the start of a request and loads it on every new sum. The
clear and the load share one enable, which reaches every history flop
through a ``NOR2x1`` and an ``AND5x1`` left unbuffered (2.8 ns and 4.6 ns).
Taking the start from a register removed the 800 ps input delay of
``req_valid`` from that path, but not the fanout.

Mutants
=======

``scripts/mutants.py`` keeps one-line RTL faults in ``dv/mutants/mutants.tsv``
with the columns ``id``, ``file``, ``line``, ``old``, ``new``, ``unit`` and
``test``. ``old`` and ``new`` are the whole line without its indentation.

``scripts/mutants.py draw --count 30 --seed N`` draws lines with ``shuf``
across the unit RTL, leaving out the simulation models, generated tables,
declarations and the assertion blocks. Half the lines come from control logic
(conditions, handshakes, states and counters) and half from the datapath. Each
line gets the first fault, from a fixed list starting at a drawn position,
that applies to it: ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``<``
to ``<=``, ``>`` to ``>=``, ``1'b1`` and ``1'b0`` swapped, a ``!`` dropped,
``+`` and ``-`` swapped, ``>>`` and ``<<`` swapped, and ``&`` and ``|``
swapped. The unit is the file list that names the file, and the test is the
first one named after the module or the unit, which can be edited in the
table. A draw only appends rows, so earlier rows keep their ids. A unit that
joins later is drawn alone with ``--unit``, and ``--file`` limits the draw to
files matching a pattern, for a unit whose folder also holds older files (the
receive window in ``rtl/tdd``, for example).

``scripts/mutants.py run [ID...]`` copies the tree without ``build``, the
other ``build_*`` folders and ``.git`` to ``$(BUILD)/mutants/<id>``, replaces
the line, runs ``make test-<test>`` there and keeps the log as ``mutant.log``. A fault is
killed when the test reports ``FAIL``, an assertion fails or its watchdog
fires. A build error, a wall-clock timeout or a line that is no longer there
counts as not killed and is reported as such. ``make mutants`` runs the rows
whose unit is listed in ``dv/mutants/ci_units.txt``, one row for every two
cores that the process may use, each within 1,800 seconds (``--jobs`` and
``--timeout``). The limit covers the rebuild of the row's binary. With 600
seconds and four rows at once on two cores, row m017 ran out of time while
it rebuilt the eight-path transmit binary.

Some faults cannot change the design, for example a loop bound that writes one
element past the end of an array, which the elaboration drops. We prove such a
row equivalent instead of testing it. ``dv/mutants/equivalent.tsv`` gives, per
row, the proof method (``eqy`` or ``sby``), the induction depth, the registers
left out of the match, the submodules cut out, the module to compare and its
``read_slang`` options and extra files. Row m022, for example, needs
``-Wno-index-oob``, because its third lane indexes two-element arrays at 2,
and the ``fakeregfile_128x64`` model from ``rtl/sim``. The run reads the
module twice with ``read_slang -DSYNTHESIS``, once with the original line and
once with the new one. The row is ``equivalent`` only when the proof passes,
and it then counts as killed. A failed, undecided or timed out proof is
reported as ``error``.

The ``eqy`` method uses the settings in ``dv/mutants/equivalent.eqy``. Only
row m027 on the small ``dr_delay`` uses it, because eqy cuts a larger module
into too many partitions. On ``dr_duc_halfband`` it made about 1,300, and
two jobs proved about one every 2.5 seconds. The other rows use the ``sby``
method of ``dv/mutants/equivalent.sby``. It exposes every register of both copies
as an output, so the miter compares the registers as well as the ports, and
proves the miter by k-induction with ``smtbmc bitwuzla``. The base case
starts both copies from the all-zero state, and the induction step starts
from any state in which the matched registers agree. At depth 1 the result
therefore holds for any pair of equal initial states. Undriven bits are left
free and independent in each copy, so a difference that depends on one makes
the proof fail. As a check of the method we changed the ``+`` of the
``dr_duc_halfband`` pre-add to ``-``, which failed the induction step, and
set the reset value of ``build_read_valid`` in ``dr_loop_regen`` to 1, which
failed the base case.

A register whose reset value is the fault differs between the copies during
reset, so it is left out of the match and the depth goes up to 2. Such a
proof holds for runs that start from the all-zero state, because its base
case checks only that start. Row m033 is such a case. Its ``dr_loop_regen``
also cuts out the MAC, the coefficient and update RAMs and the entry FIFO.
Each is the same module in both copies, so its inputs are compared as
outputs and its outputs become inputs shared by both copies. Without the cut,
reading the two eight-path copies took about 4.5 minutes on the loaded
machine, and even a two-path build ran out of the 600 seconds that a row
then had in its induction step. The row also reads the ``dr_fp_*`` MAC files and the
register-file model, which the loop file list leaves out.

At most two surviving rows may be waived, each with its reason in
``dv/mutants/waivers.tsv``.
