# Darter-DFE

Darter-DFE is an eight-path transmit digital front end for a massive-MIMO
radio SoC, written in SystemVerilog for one 368.64 MHz clock. Each path takes
up to four carriers as AXI4-Stream, upconverts and combines them into a
737.28 MS/s composite, cuts its peaks in two cancellation stages and a
clipper, predistorts it through look-up tables and gates it to the DAC at two
samples per cycle. Software programs the block over AXI4-Lite through shadow
registers committed at the frame strobe.

The transmit paths are complete. Every unit of the shared adaptation engine
is built. The alignment unit (`dr_align`), the solver (`dr_solve`), the Gram
accumulator (`dr_corr`) and the loop (`dr_loop`) are tested on their own, and
the capture unit (`dr_cap`) has no test of its own. The engine top `dr_adapt`
wires them into `dr_dfe`, and the closed loop meets its ACLR,
NMSE and cycle targets at the top level on one path, and its ACLR and NMSE
targets on all eight paths at once (see Measured results).

```
                         AXI4-Lite          frame_strobe
                             |                   |
                      +------+------+     +------+------+
                      |   dr_regs   |-----|   dr_tdd    |  window table,
                      |  shadows,   |     |  look-ahead |  strobe prediction
                      |  counters   |     +------+------+
                      +------+------+            | sideband per path
                             | config, LUT loads |
  carriers x4   +------------v-------------------v--------------------------+
  ------------->| dr_path x8                                                |
  AXI4-Stream   |  dr_duc --> dr_cfr ---------> dr_dpd_act --> dr_txout ---|---> dac_data x2
                |  FIFOs,     2 stages,     |   8 LUT          gain, ramps, |     dac_valid
                |  half-band, 6 generators  |   branches,      gate, PA     |
                |  x3, NCOs   each, clipper |   two banks      protection   |
                +---------------------------|-------------------------------+
                                            | reference tap (for dr_cap)
                +---------------------------v-------------------------------+
                | dr_adapt: dr_loop sequences one path at a time            |<-- obs_data
                |   dr_cap -> dr_align -> dr_corr -> dr_solve -> dr_loop    |--> obs_select
                |   dr_adapt_regs (0x09000, buffers), LUT loads via arbiter |
                +-----------------------------------------------------------+
```

## Features

| Feature | State |
|---|---|
| Four carriers per path at 30.72, 61.44 or 122.88 MS/s in any mix, one shared half-band engine (three operations per cycle) and one x3 polyphase engine | built, bit-exact at the top level |
| 32-bit phase-continuous NCOs retuned at the commit, optional phase load from another path's carrier | built |
| Carrier FIFO underflow with zero insertion, debt rule and restart, so a late source neither shifts nor mutes its carrier | built |
| TDD timer with up to four windows per pattern, raised-cosine ramps, strobe prediction and all-or-nothing commits | built |
| Two CFR stages with six cancellation generators each, pulse built at configuration time from the active carriers, double-banked pulses switched by configuration epoch | built |
| Polar hard clipper whose output never exceeds its threshold | built, asserted, proved at reduced size |
| LUT predistorter with eight branches of 128 complex entries, sample and bin delays up to 15, two banks with structure per bank, refusal of writes to the active or pending bank | built, 52 multipliers |
| Output gain, ramps, gate, PA protection to backoff within 16 cycles, average and peak power meters | built |
| AXI4-Lite register file with shadow commit, interrupts, saturating counters, byte-strobe check, C header (`rtl/regs/dr_regs.h`) | built |
| Engine registers, event counters and capture-buffer window forwarded from `dr_regs`, one actuator arbiter per path between software and the loop | built, unit level (`adapt_regs`, `dpd_arb`) and top-level register tests |
| Regularized Cholesky solver for up to 32 complex unknowns in floating point with a 24-bit significand | built, unit level and in the closed loop |
| Gram matrix and cross-correlation accumulation on 16 complex MACs in block floating point | built, unit level and in the closed loop |
| Capture of the reference tap and the observation, 8,192 samples each in single-port macros at two samples per cycle, with per-cycle reject checks and a power floor on each quarter of the capture | built, tested through the top-level engine tests |
| Alignment by correlation over lags -64 to +64, delay to 1/64 sample through a 64-phase interpolator, least-squares gain with the reference-gain normalization, and the aligned pair stream | built, unit level and in the closed loop |
| Direct-learning loop over eight paths in round robin: damped update, NMSE judgement, rollback, identity reload, convergence and tracking, reference-gain rescale at a gain change, rollback at PA protection, software sets and structure changes between iterations | built; unit level (`loop_unit`), closed loop on one path of a two-path build, on all eight paths with eight different amplifiers (`adapt_eight`), and on the eight-path build the round robin, PA protection against the loop and every loop event (`adapt_protect_other`, `adapt_protect_captured`, `adapt_events`) |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `.f` file lists, `rtl/dr_dfe.f` is the product |
| `rtl/sim/` | Simulation models of the ASAP7 memory macros |
| `dv/tb/`, `dv/model/`, `dv/tests/` | Class-based testbench, transaction-level reference model, top-level tests |
| `dv/unit/` | Unit testbenches of the shared blocks, the DUC, CFR and register timer (all stepping `dv/model`), the engine units, the engine registers and the actuator arbiter |
| `dv/py/` | NumPy and SciPy references and measurements |
| `dv/mutants/` | One-line fault table |
| `formal/` | SymbiYosys proofs |
| `doc/` | Interface specification, design description, design review, test plan, verification and flow notes |
| `syn/` | Elaboration, multiplier count, OpenROAD flow configuration and constraints |
| `scripts/` | Test runner, lint, fault runner and constant-table generators |

## Building and testing

The test command, which `.ci/run` runs after installing NumPy and SciPy, is

```
make lint elab mults formal test mutants
```

`make test` prints one line per test and closes with `N passed, N failed`.
A test named in `dv/known_failures.rst` that fails is printed as `KNOWN FAIL`
and counted on a line of its own, so it neither fails the run nor is hidden.
Single tests run as `make test-<name>`, and `make list-tests` lists them.
`make coverage` runs the tests again in `build/coverage` with Verilator
coverage on and reports line and branch coverage of `rtl/` per file and in
total, together with the cover points of the test plan. It fails below 90%
or on a cover point that is never reached (see "Verification", section
"Coverage"). `make synth` and `make pnr` run the OpenROAD flow with ASAP7 and
are not part of CI. Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and Icarus
Verilog must be on the path.

## Measured results

Each figure below names the make target that measured it. Targets are the
customer's figures.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| PAPR at 0.01% CCDF, four-carrier OFDM, CFR on | 7.48 dB | 7.5 dB or lower | `make cfr-metrics` (also the test `cfr_targets`) |
| Per-carrier EVM from CFR | 2.03 to 2.06 % rms | 2.5 % or less | `make cfr-metrics` |
| ACLR from CFR alone | 56.6 dBc | 55 dBc or better | `make cfr-metrics` |
| Real multipliers in one actuator | 52 | 56 at most | `make mults` |
| DUC worst image or NCO spur, tones at all rates | -70.1 dBc | none set | `make test-duc_spectrum` |
| Solver cycles for 32 unknowns | 13,902 | 60,000 budget | `make test-solve_numpy` |
| Gram and vector accumulation, 8,192 pairs, 32 terms | 287,458 cycles | 290,000 budget | `make test-corr_numpy` |
| Integer lag search, 8,192-sample capture | 73,855 cycles | 75,000 budget | `make test-align_numpy` |
| Fractional delay and gain, 8,192-sample capture | 17,467 cycles | 25,000 budget | `make test-align_numpy` |
| Alignment delay error on band-limited captures at 40 dB SNR | within 1/64 sample | 1/64 sample | `make test-align_numpy` |
| Alignment delay spread over twelve 1,024-sample captures of one amplified four-carrier-wide signal | 0.49/64 sample standard deviation, 2/64 span | 1/64 and 3/64 | `make test-align_numpy` |
| NMSE of the solved coefficients against `numpy.linalg.lstsq` on a PA-model capture, 32 terms | -50.50 dB against -50.60 dB | within 0.5 dB | `make test-corr_solve_lstsq` |
| Loop update, LUT regeneration and commit, 32 terms on 8 branches | 4,800 cycles | 30,000 budget | `make test-loop_unit` |
| Closed-loop ACLR improvement and NMSE after four iterations, path 0 of a two-path build, seeds 1, 2 and 3 | 22.09, 22.28 and 19.88 dB, -61.24, -61.50 and -61.05 dB | 15 dB, -35 dB | `make test-adapt_closed_loop SEED=<n>` (`make adapt-metrics` runs the same simulation) |
| End of capture to commit (`ITER_CYCLES`) in the same run | 392,797 cycles | 600,000 cycles | `make test-adapt_closed_loop` |
| Closed-loop ACLR improvement per path, all eight paths adapting in round robin, each with its own amplifier, 16 coefficients, 2,048-sample captures, four iterations per path (paths 0 to 7) | 24.67, 21.13, 21.18, 21.13, 21.28, 24.85, 21.84, 21.34 dB | 15 dB | `make test-adapt_eight` (`make adapt-metrics-8` runs the same simulation) |
| NMSE per path in the same run (paths 0 to 7) | -58.55, -49.61, -57.18, -55.29, -55.77, -57.67, -59.59, -50.38 dB | -35 dB | `make test-adapt_eight` |
| Largest change of the actuator-input to amplifier-output gain over the 20 iterations after convergence, 8 coefficients, 1,024-sample captures | 0.003 dB | within 0.1 dB | `make test-adapt_long` |
| Judged NMSE over the 20 iterations after convergence, same run | -57.7 to -59.8 dB, no divergence | no divergence | `make test-adapt_long` |
| Residual NMSE after the loop's update against `numpy.linalg.lstsq` on the same top-level capture, 32 terms | -61.03 dB against -61.11 dB (seed 1) | within 0.5 dB | `make test-adapt_lstsq` |
| Line and branch coverage of `rtl/` over 77 tests, every unit and two-path test of the suite except `adapt_lstsq`, `adapt_long`, `adapt_drift` and `adapt_targets`, exclusions in `dv/coverage/exclusions.tsv` | 99.5% of lines (6,329 of 6,364), 97.5% of branches (1,330 of 1,364) | 90% each | `make coverage` |
| Cover points of the test plan reached in the same run | 30 of 35. The five missing (a capture rejected on a gain commit or on protection, a divergence, a rollback and an identity reload) belong to `adapt_drift` and the eight-path tests, which were not run | all 35 | `make coverage` |

The CFR figures use both stages at 7.8 dB and the clipper at 7.5 dB above the
composite rms, with four 30.72 MS/s carriers on path 0.

## Area and timing

Area per path sets the die size. `make area AREA_TOP=<module>` maps a module
with Yosys and ABC to the ASAP7 slow-corner cells and times it in OpenSTA at
2,713 ps, data pins only, before placement, and lists the worst slack and
failing endpoints of every instance. `make synth SYNTH_TOP=<module>` runs the OpenROAD
flow's synthesis (engine units with `FLOW_F=rtl/adapt/dr_engine.f`). Areas
are in um2 and include the memory macros at their liberty area.

Note that `make area` adds no buffers, so a net with a large fanout is timed
as one small gate driving every load. The flow's own mapping in `make synth`
buffers and sizes gates. For example, the x3 engine inside the path fails by
11,973 ps under `make area` but meets 2,713 ps with +908 ps under `make
synth SYNTH_TOP=dr_duc_x3`. Negative slack from `make area` therefore points
at a fanout or a long path, and only the flow can say whether it closes.

### One path

The table comes from one `make area AREA_TOP=dr_path` run, which took 91
minutes on the RTL before the two timing fixes listed below it. The flow's
`make synth` of a whole path has not finished (see Known issues). Blocks
shared by the eight paths (`dr_regs`, `dr_tdd`, `dr_dpd_arb` and the
adaptation engine) are outside `dr_path` and not counted.

| Unit | Cells | Area | Multipliers | Worst slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| `dr_duc` | 265,539 | 38,006 | 216 | -63,985 (half-band tap select) | 16,763 |
| `dr_cfr` | 365,841 | 53,533 | 131 | -334 (pulse-table write) | 4,480 |
| `dr_dpd_act` (16 `fakeregfile_128x64`) | 108,174 | 19,965 | 52 | +397 | 0 |
| `dr_txout` | 23,385 | 3,149 | 12 | -2,400 (average meter) | 145 |
| `dr_path` configuration copy and event flags | 1,120 | 237 | 0 | +920 | 0 |
| One path | 764,059 | 114,890 | 411 | -63,985 | 21,388 of 92,386 |

The multipliers are counted by `make mults MULT_TOP=<module>`, which counts
Yosys `$mul` cells before they are mapped. The actuator's count is the one
with a limit (`make mults`, 52 of 56).

The units changed after that run were measured again on their own:

| Unit | Change | Area | Worst slack (ps) | Make target |
|---|---|---|---|---|
| `dr_cfr` | Pulse-table write registered in `dr_cfr_table` | 53,738 (367,184 cells) | +99.8, no failing endpoint of 48,225 (input port into the stage 0 squares) | `make area AREA_TOP=dr_cfr` |
| `dr_txout` | Meter ring read through a one-hot register | 3,150 (23,057 cells), before 3,157 | -1,036 (gain choice), 97 of 2,231 failing, before -2,502 (meter ring read). The meter now meets with +1,063 | `make area AREA_TOP=dr_txout` |

The DUC paths that fail under `make area` are listed among the known
issues. They were not changed.

### Unit history

Each unit was first synthesized on its own and cut where it was largest.
Old figures come from the same target run on the previous RTL.

| Unit | Before | After | Worst slack after | Make target |
|---|---|---|---|---|
| CFR of one path (two stages, shared pulse table, clipper) | 76,367 | 53,410 | -806 ps (pulse-table read select) | `make area AREA_TOP=dr_cfr` |
| CFR of one path, read request registered beside the pulse table | 53,410, -806 ps | 53,698 | -368 ps (pulse-table write enable) | `make area AREA_TOP=dr_cfr` |
| CFR detector, one stage (shares one `dr_rsqrt` per path with the pulse builder) | 6,823 | 3,625 | +122 ps alone | `make area AREA_TOP=dr_cfr` (area, per-module breakdown), `AREA_TOP=dr_cfr_det` (slack) |
| CFR generators, one stage | 23,841 | 11,291 | +242 ps alone | `make area AREA_TOP=dr_cfr` (area), `AREA_TOP=dr_cfr_gen` (slack) |
| Clipper (seed table and one Newton step) | 9,985 | 3,805 | +86 ps alone | `make area AREA_TOP=dr_cfr` (area), `AREA_TOP=dr_clip` (slack) |
| Actuator LUTs of one path | about 38,000 in flops (estimate from the flop cell area, not synthesized) | 16 register-file macros, 2,492 per branch with its write logic | -234 ps (LUT write-mask fanout) | `make synth SYNTH_TOP=dr_dpd_branch` |
| Actuator branch, LUT write registered in the branch with one flop per mask half | 2,492, -234 ps | 2,536 (15,790 cells) | +1,263 ps (complex product), the write mask now has +1,996 ps | `make synth SYNTH_TOP=dr_dpd_branch` |
| DUC x3 engine | not measured | 14,942 | +908 ps | `make synth SYNTH_TOP=dr_duc_x3` |
| `dr_solve` (one for the block) | 12,710 | 9,851 | +926 ps | `make synth SYNTH_TOP=dr_solve` |
| `dr_corr` (one for the block), basis generator 40,844 of it | 70,487 | not run after the cuts below | +247 ps before the cuts (`pair` input port into the basis squares), no failing endpoint | `make synth SYNTH_TOP=dr_corr FLOW_F=rtl/adapt/dr_engine.f` |
| `dr_loop`, before and after it borrowed the reciprocal square root of `dr_solve` | 15,438 | 12,067 | -7,445 ps (read of the `dc` buffer in `dr_loop_regen`, where one address bit and its inverse drive 2,050 mux inputs unbuffered, also in the old RTL) | `make area AREA_TOP=dr_loop` |
| `dr_loop`, `dc` buffer in a register-file macro, one-hot FIFO read, ratio operands loaded while idle | 12,067 (66,754 cells), -7,445 ps | 10,645 (55,018 cells) | -1,805 ps (job-completion enable of the per-path set registers in `dr_loop_sets`, 840 loads unbuffered), 1,315 failing endpoints | `make area AREA_TOP=dr_loop` |
| `dr_cap`, tap mux steered by a one-hot path instead of the binary path | 28,207 (10,124 cells), -170 ps (path bits into the tap mux, about 570 loads unbuffered) | 28,185 (9,779 cells, 26,831 of it the eight `fakeram7_2048x39`) | +781 ps | `make area AREA_TOP=dr_cap` |
| `dr_align`, peak search started from a register instead of the request port | 23,229 (166,357 cells), -7,136 ps (`req_valid` into the clear of the correlation history) | 23,231 (166,360 cells) | -6,108 ps (the shared clear and load enable of the 1,196 history flops in `dr_align_peak`, unbuffered) | `make area AREA_TOP=dr_align` |
| `dr_adapt_regs`, one clear flop per event counter, set when a read is taken | 2,103 (13,993 cells), -600 ps (the read decode into the clears of all 40 counters) | 2,141 (14,355 cells) | -180 ps (a decode of the held access, about 240 loads unbuffered) | `make area AREA_TOP=dr_adapt_regs` |

`make synth` is now hierarchical, so `abc` maps each module above 1,000
NAND2 equivalents on its own instead of the whole path at once ("Build and
flow", section "Synthesis and layout").

The `dr_corr` row was measured before two cuts that we then made by
reading the RTL, and neither cut is measured yet. The Gram entry
RAM now holds the 560 entries that 32 terms use instead of 1,024, so it maps
to ten `fakeregfile_128x64` macros instead of sixteen, which is 1,651 um2
less at their liberty area. Basis slots 0 to 13 only select the powers they
can hold, which removes 105 of the 480 power inputs (16 bits each) of the
widest multiplexer in the unit. `dr_align`, `dr_loop` and the solver intake
also share one integer-to-float converter now (`dr_fp_from_int`), and the
alignment gain feeds its three sums through one lane of it instead of three.

## Proofs and faults

`make formal` runs these SymbiYosys proofs. Each property is also written as
concurrent SVA, which the simulations check.

| Property | Unit | Proof |
|---|---|---|
| Every detected peak is assigned to exactly one generator or counted as dropped | `dr_cfr_det` | k-induction, depth 4 |
| No two generators read one pulse-table bank in the same cycle | `dr_cfr_gen`, three generators | bounded, depth 40 |
| Every output sample comes wholly from one bank, and writes reach only the idle bank | `dr_dpd_bank`, `dr_dpd_act` | k-induction, depths 8 and 16 |
| The loop names only the idle bank in a LUT or structure write, and has at most one actuator request outstanding, with software committing or making banks pending while the lock is low | `dr_loop_regen`, two paths, MAC and RAM outputs cut free | bounded, depth 24 |
| NCO phase is continuous across a retune: each sample's phase is the previous sample's phase plus the step of the previous sample's cycle, except after a sync load, which gives the source phase plus four steps | `dr_duc_nco`, four carriers, 32-bit accumulators | k-induction, depth 8 |
| The clipper's reciprocal square root never exceeds 1/sqrt(P), from a correctly normalized P | `dr_clip_rsqrt`, full width | bounded, depth 11, which checks every input because the pipeline has no feedback |
| The clipper's scale and output products round down | `dr_clip`, full width | bounded, depth 15, every input |
| The clipper's output never leaves the circle of its threshold (y.i^2 + y.q^2 <= C^2 for every nonzero C), with the reciprocal bound assumed | `dr_clip`, samples up to 32 in magnitude and thresholds below 64 | bounded, depth 15, every input of that size |

`make mutants` applies each of the 34 one-line faults in
`dv/mutants/mutants.tsv` to a copy of the tree and runs the test named in its
row. Thirty-six rows were drawn. One left the table when the unused function
that held its line was removed, and one (m015) when the actuator's LUT write
enable became a single line.

The rows below cannot change the design. They are proved equal to the
original instead of tested, with the settings in `dv/mutants/equivalent.tsv`.
The `sby` rows compare every register of the two copies and are proved by
k-induction, which is unbounded (the flow description, section "Mutants",
has the method).

| Row | Module | Why the fault cannot change the design | Proof |
|---|---|---|---|
| m020 | `dr_duc_halfband` | The extra pass of the pre-add loop writes `folded_i[u][12]` past the end of the array, and elaboration drops the write | sby, depth 1 |
| m022 | `dr_dpd_branch` | The extra lane builds a third LUT copy whose read data goes to index 2 of two-element arrays, so the copy drives nothing | sby, depth 1 |
| m024 | `dr_duc_x3` | The extra pass of the reset loop clears `live_pipe[c][4]` past the end of the array | sby, depth 1 |
| m025 | `dr_duc_halfband` | The extra pass of the multiply loop writes `product_i[u][12]` past the end of the array | sby, depth 1 |
| m026 | `dr_cfr_pulse` | `> DR_RATE_30M72` and `>= DR_RATE_30M72` both give `DR_RATE_30M72` for that code, so the rate is the same for every input | sby, depth 1 |
| m027 | `dr_delay` | The extra pass of the shift loop writes past the end of the delay line | eqy |
| m033 | `dr_loop_regen` | The reset value of `build_read_source` is read only while `build_read_valid` is high, and reset clears that flag, so the register is overwritten before it is read | sby, depth 2, from the all-zero state, with `build_read_source` left unmatched and the MAC, RAMs and entry FIFO cut out |

Row m017 is waived in `dv/mutants/waivers.tsv`, with its reason. No row is
open.

## Known issues

| Issue | Reason |
|---|---|
| The closed-loop targets are measured on three seeds of one stimulus on one path, and on eight paths only on one seed with 16 coefficients and 2,048-sample captures | The simulation seed changes the receiver noise and the register bus timing but not the carrier symbols, which `dv/py/cfr.py` draws from a fixed seed. Each top-level engine run takes several minutes, and `adapt_eight` simulates for about 33 minutes at that size |
| Only one forwarded engine or capture-buffer access is outstanding at a time, and `dr_adapt_regs` takes one request every two cycles. Reading both buffers takes at least 16,384 forwarded reads | Register traffic has no throughput figure. A burst reader was not needed for the loop |
| `dr_adapt_regs` is large for a register block. About a third of it is its 40 counters of 32 bits, and most of the rest is the read multiplexer over the settings and the loop status | Every counter is specified as 32 bits, and the status is read straight from `dr_loop` |
| `make synth` has no figures for `dr_align`, `dr_loop` or `dr_cap`, and none for `dr_corr` after its two area cuts. The first three have only the quick `make area` figures, which leave fanout unbuffered | The last flat `dr_corr` run took two hours, 90 minutes of it in ABC mapping. A hierarchical `make synth SYNTH_TOP=dr_corr FLOW_F=rtl/adapt/dr_engine.f`, run at nice 5 on a machine at a load of about 34, took 95 minutes to reach ABC mapping (most of it in Yosys's repeated `opt` passes) and was stopped unfinished after mapping nine of the MAC modules. Only one synthesis runs at a time |
| In `make area AREA_TOP=dr_loop` 1,315 endpoints miss 2,713 ps, the worst by 1,805 ps. 995 of them are in `dr_loop_sets`, where the completion of a regeneration job enables the per-path set registers through one net of 840 loads | That run does not buffer fanout, and every failing net has 200 to 840 loads (flow notes, section "Quick area and timing"). The planned fix is a registered copy of the job completion per path in `dr_loop_sets`, then a `make synth SYNTH_TOP=dr_loop` run, whose `abc` script buffers |
| In `make area AREA_TOP=dr_align` the worst path misses 2,713 ps by 6,108 ps. The clear and the load of the 13-entry correlation history in `dr_align_peak` share one enable that reaches all 1,196 history flops through two unbuffered gates | The planned fix is a registered copy of that enable per history entry (about 92 loads each), kept apart in synthesis, then a `make synth SYNTH_TOP=dr_align` run, whose `abc` script buffers |
| In `make area AREA_TOP=dr_adapt_regs` the worst path misses 2,713 ps by 180 ps, on a decode of the held access that drives about 240 inputs unbuffered | Found in the last `make area` run. The planned fix is a registered one-hot select per register group, set when the access is taken, as was done for the counter clears |
| Timing at 368.64 MHz is not closed. `make pnr` was not run, `make synth` finished on `dr_solve` and on single units but not on a whole path or the product, and the gate-level check from X in Icarus was not run. `make area AREA_TOP=dr_path` finished once and fails 2,713 ps at 21,388 of 92,386 endpoints before placement, nearly all in the DUC (see Area and timing) | A flat `make synth SYNTH_TOP=dr_path` run spent over 70 minutes in `abc` and was stopped. The hierarchical one got through coarse and fine synthesis in about 105 minutes (the `check` pass alone took about 25) with 3 GB resident and was then still mapping in `abc`. The machine ran at a load of 20 to 28 on 8 cores, so the run had only about 22 CPU-minutes by then. The eight-path `make synth SYNTH_TOP=dr_dfe`, run at the lowest priority beside it, was stopped after 98 minutes while still in the flow's first step (reading and canonicalizing the design), having had 1.6 CPU-minutes. The slang frontend makes every instance a module of its own, so the eight paths are mapped eight times. `make area AREA_TOP=dr_path` took 91 minutes. A second run of it on the same RTL was stopped after 31 minutes in Yosys's coarse synthesis, because it repeated the finished one. Every `dr_solve` endpoint meets 2,713 ps before placement (flow notes, section "Synthesis results") |
| Under `make area` the DUC misses 2,713 ps at 16,763 endpoints: the half-band units by up to 63,985 ps, the x3 engine by up to 11,973 ps, the four carrier feeds by up to 2,725 ps and `dr_duc` itself by 1,839 ps | Not fixed. In the half-band the worst path has ten gates, but one register bit of the schedule slot drives 1,082 loads and three gates after it drive 1,539, 3,073 and 3,073 loads, each without a buffer. The worst paths into the x3 engine, the feeds and `dr_duc` start at the same slot bit, whose inverter alone takes 3,573 ps, and the x3 path then passes five more gates with 224 to 1,358 loads. Only the x3 engine was run through `make synth`, where the flow buffers it and it meets 2,713 ps with +908 ps. Registering the decoded slot would not remove these fanouts, since each decoded select still drives every tap multiplexer of its unit |
| In `make area AREA_TOP=dr_txout` 97 endpoints miss 2,713 ps, the worst by 1,036 ps. The protection flag chooses between `TX_GAIN` and the backoff gain in front of the four gain multipliers, and its inverter drives 437 loads unbuffered | Not fixed. Registering the chosen gain would move every gain change one cycle against the protection and commit timing of the specification, so the fix needs the choice made from the next value of the flag and of the configuration copy |
| Area is high. The DUC has 216 multipliers per path (88 of them general) and the CFR pulse table is 16 kbit of flops per path | Microarchitecture not yet optimized for area. The CFR table stays in flops because it needs 32 read ports per stage (see the CFR design description, section "Area and timing") |
| The CFR PAPR figure meets its target by 0.02 dB only | Thresholds were chosen by a sweep. The margin is thin |
| NCO spurs sit at -70 dBc, set by a 12-bit phase | A 13-bit phase would give about -76 dBc |
| The write channel stalls for up to about 556 cycles while a taken commit waits for its strobe, and only one actuator request can be outstanding | By design of the commit rule and the register-to-actuator path |
| Counter saturation at `0xFFFFFFFF` is not tested | 2^32 events cannot be reached in simulation |
| `make coverage` has not been run on the whole suite and is not in CI. The figures above come from its instrumented builds and test rules, driven by hand in three parallel streams to fit the time, and judged by `scripts/coverage.py`. That run left out the eight-path tests, `adapt_targets` (the same simulation as `adapt_closed_loop`), the long two-path runs `adapt_lstsq`, `adapt_long` and `adapt_drift`, and the tests added since, so it fails on the five cover points that only those tests reach. The target reruns the whole suite in an instrumented build | The instrumented build is far slower to compile (see "Verification", section "Coverage"), and the instrumented runs took 1% to 55% more CPU time, so a second pass would add about an hour to CI against the half-hour aim. Instrumenting `make test` itself would need the build cost measured first |
| The clipper's output bound is proved end to end only at a reduced size (samples up to 32 in magnitude, thresholds below 64) | At full width bitwuzla did not decide it within 29 minutes. The full-width bound follows by one line of algebra from the full-width proofs of the reciprocal and of the two truncations (CFR design description, section "Formal") |
| Six fault rows (m020, m022, m024, m025, m026, m033) are proved equal to the original by a register-matching miter in SymbiYosys, not by eqy or mcy as the requirements name | eqy did not finish within the 600-second row limit on `dr_duc_halfband`, `dr_duc_x3`, `dr_cfr_pulse`, `dr_dpd_branch` or `dr_loop_regen`. The miter is also a formal equivalence proof, and m033 holds only from the all-zero state (see Proofs and faults) |
| `adapt_gain_step` reports the divergences and identity reloads after its gain step but does not check them | The test predates the rule that no capture is used while a `G_ref` rescale is pending and that the first judgement after a rescale never rolls back. Its eight-path run takes about 45 minutes, and a check was not added and run in time. The specification rules out a rollback only at the first judgement after the rescale, so the check would have to find that judgement. The last `make test-adapt_gain_step` run logged no divergence after the step on either path |
| Mutant m017 (loop bound in the NCO sync select of `dr_dfe`) is waived | Verilator returns path 0 for the out-of-range read it makes, so no simulation can see it |
| `dr_cap` has no test of its own | It is tested only through the top-level engine tests |
| A software read of a capture buffer waits without limit while `dr_align` reads in every cycle | The single-port banks give `dr_align` every cycle it asks for |
| `dr_align` finds the delay to 1/64 sample only for signals within 0.3 of the capture rate around DC (about ±220 MHz at 737.28 MS/s). Wider signals were not tested, and the pair stream carries more interpolation error outside that band | The 12-tap interpolator is a least-squares design for that band. `align_numpy` uses bandwidths of 0.2 to 0.5 of the rate, and 0.11 for its repeated short captures |
| The integer lag search of `dr_align` leaves about 1,100 cycles of its 75,000-cycle budget | 18 passes of 4,103 reads, so that the 13 sums around any peak from -64 to +64 are real correlations |
| A loop load refused by the actuator keeps `dpd_lock` high until the evaluation of the set has drained, up to about 4,700 cycles, and software requests to that path are refused meanwhile | The writer discards the rest of the load instead of stopping the Horner sequencer |
| CI takes about an hour, against the half-hour aim | Each top-level testbench build takes several minutes, and the eight-path adaptation tests run for 10 to 50 minutes each. `make test` starts the longest runs first |
