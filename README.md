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
| Polar hard clipper whose output never exceeds its threshold | built, asserted |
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
| Loop update, LUT regeneration and commit, 32 terms on 8 branches | 4,803 cycles | 30,000 budget | `make test-loop_unit` |
| Closed-loop ACLR improvement and NMSE after four iterations, path 0 of a two-path build | 22.09 dB, -61.24 dB | 15 dB, -35 dB | `make test-adapt_closed_loop` (`make adapt-metrics` runs the same simulation) |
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

Area per path sets the die size, so the path's units were synthesized one by
one and cut where they were largest. `make area AREA_TOP=<module>` runs Yosys
and ABC with the ASAP7 slow-corner cells and OpenSTA, and `make synth
SYNTH_TOP=<module>` runs the OpenROAD flow's synthesis (engine units with
`FLOW_F=rtl/adapt/dr_engine.f`). Both time data pins only, before placement,
at 2,713 ps. Areas are in um2 and include memory macros at their liberty
area. Old figures come from the same target run on the previous RTL.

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
| `dr_loop`, before and after it borrowed the reciprocal square root of `dr_solve` | 15,438 | 12,067 | -7,442 ps (write of the `dc` buffer in `dr_loop_regen`, unbuffered fanout, also in the old RTL) | `make area AREA_TOP=dr_loop` |

A whole `dr_path` and the eight-path `dr_dfe` have not finished synthesis yet
(see Known issues), so there is no per-path total. The DUC holds 216 of the
path's 485 multipliers. `make synth` is now hierarchical, so `abc` maps each
module above 1,000 NAND2 equivalents on its own instead of the whole path at
once ("Build and flow", section "Synthesis and layout").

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

`make mutants` applies each of the 34 one-line faults in
`dv/mutants/mutants.tsv` to a copy of the tree and runs the test named in its
row. Thirty-six rows were drawn. One left the table when the unused function
that held its line was removed, and one (m015) when the actuator's LUT write
enable became a single line. Rows listed in `dv/mutants/equivalent.tsv` are proved equal to the
original with eqy instead. Row m017 is waived in `dv/mutants/waivers.tsv`,
with its reason, and the rows in `dv/mutants/open.tsv` are open known issues.

## Known issues

| Issue | Reason |
|---|---|
| The closed-loop targets are measured on one seed only, and on eight paths only with 16 coefficients and 2,048-sample captures | Each top-level engine run takes several minutes, and `adapt_eight` simulates for about 33 minutes at that size |
| A capture taken after a `TX_GAIN` commit but before the loop's next idle point is judged with the old `G_ref`. That is the retry after a capture rejected with `DR_CAP_GAIN_CHANGE`, or any capture armed before the commit whose samples all follow it. After a 6 dB cut its NMSE is about -6 dB, above `NMSE_CEILING`, so the loop rolls back a newer active set, or reloads the identity set when the active set is not newer. In `adapt_gain_step` path 5, whose capture spanned the commit, counts one divergence after the step for this reason | Found by reading the gain-change and visit rules of the specification. Ending the visit without judgement while a rescale of the path is pending would close it |
| The transmit listener hands a register write to the model in the cycle of its `bvalid`, while the register section puts its effect at the end of cycle `h + 1`. A `PATH_CMD` protection clear inside an open window is therefore modelled at least one cycle late | A testbench fault. An earlier run of `adapt_protect_other` on older RTL showed one to three mismatched DAC cycles at such a clear. On the final RTL and seed 1 the test passes, and the transmit tests clear protection only in window gaps, where both give zero |
| Only one forwarded engine or capture-buffer access is outstanding at a time, and `dr_adapt_regs` takes one request every two cycles. Reading both buffers takes at least 16,384 forwarded reads | Register traffic has no throughput figure. A burst reader was not needed for the loop |
| `dr_adapt_regs` is large for a register block. About a third of it is its 40 counters of 32 bits, and most of the rest is the read multiplexer over the settings and the loop status | Every counter is specified as 32 bits, and the status is read straight from `dr_loop` |
| `make synth` has no figures for `dr_align`, `dr_loop` or `dr_cap`, so their timing at 2,713 ps is unknown, and `dr_corr` was not run again after its two area cuts | The `dr_corr` run took two hours on the shared machine, 90 minutes of it in ABC mapping, and only one synthesis runs at a time |
| Timing at 368.64 MHz is not closed. `make pnr` was not run, `make synth` finished on `dr_solve` and on single units but not on a whole path or the product, and the gate-level check from X in Icarus was not run | A flat `dr_path` run spent over 70 minutes in `abc` and was stopped. The hierarchical `make synth SYNTH_TOP=dr_path` has not finished either. It got through coarse and fine synthesis in about 105 minutes (the `check` pass alone took about 25) with 3 GB resident and was then still mapping in `abc`. The machine ran at a load of 20 to 28 on 8 cores, so the run had only about 22 CPU-minutes by then. The eight-path `make synth SYNTH_TOP=dr_dfe`, run at the lowest priority beside it so as not to slow the path run, was stopped after 98 minutes while still in the flow's first step (reading and canonicalizing the design), having had 1.6 CPU-minutes. The slang frontend makes every instance a module of its own, so the eight paths are mapped eight times. Every `dr_solve` endpoint meets 2,713 ps before placement (flow notes, section "Synthesis results") |
| In `make area AREA_TOP=dr_cfr` the pulse-table write misses 2.713 ns by 368 ps before placement. The read select, which missed by 806 ps, now starts from a register and is no longer among the failing paths | The write enable runs from the detector's bank state through the pulse builder's write decode into all 32 table RAMs, and its last two gates drive the whole table unbuffered (918 ps and 1,073 ps). Registering the write inside `dr_cfr_table` would cut it, but it moves every table write by a cycle against the bank release, which was not analysed. The report lists only the 20 worst endpoints, so the earlier -101 ps path inside `dr_cfr_pulse` was not checked again |
| Area is high. The DUC has 216 multipliers per path (88 of them general) and the CFR pulse table is 16 kbit of flops per path | Microarchitecture not yet optimized for area. The CFR table stays in flops because it needs 32 read ports per stage (see the CFR design description, section "Area and timing") |
| The CFR PAPR figure meets its target by 0.02 dB only | Thresholds were chosen by a sweep. The margin is thin |
| NCO spurs sit at -70 dBc, set by a 12-bit phase | A 13-bit phase would give about -76 dBc |
| The write channel stalls for up to about 556 cycles while a taken commit waits for its strobe, and only one actuator request can be outstanding | By design of the commit rule and the register-to-actuator path |
| Counter saturation at `0xFFFFFFFF` is not tested | 2^32 events cannot be reached in simulation |
| `make coverage` has not been run on the whole suite and is not in CI. The figures above come from its instrumented builds and test rules, driven by hand in three parallel streams to fit the time, and judged by `scripts/coverage.py`. That run left out the eight-path tests, `adapt_targets` (the same simulation as `adapt_closed_loop`), the long two-path runs `adapt_lstsq`, `adapt_long` and `adapt_drift`, and the tests added since, so it fails on the five cover points that only those tests reach. The target reruns the whole suite in an instrumented build | The instrumented build is far slower to compile (see "Verification", section "Coverage"), and the instrumented runs took 1% to 55% more CPU time, so a second pass would add about an hour to CI against the half-hour aim. Instrumenting `make test` itself would need the build cost measured first |
| The clipper bound and NCO phase continuity are checked by SVA in simulation but not proved in SymbiYosys | The clipper's reciprocal bound is checked on every input by `scripts/gen_clip_seed.py`, but no SymbiYosys proof of the output bound is written yet, and neither is the NCO proof |
| Fault rows m020, m024, m025 and m026 are open. Each looks equivalent to the original by reading, but its eqy proof does not finish within the time limit | The proofs on `dr_duc_halfband`, `dr_duc_x3` and `dr_cfr_pulse` are too large for the current eqy settings. They run in every `make mutants` and are reported as open |
| Fault row m033 (reset value of `build_read_source` in `dr_loop_regen`) is open. It is equivalent by reading, because `build_read_valid` resets low and the register is overwritten in every clock before it is read | No simulation can see it, and the eqy flow cannot elaborate `dr_loop_regen` on its own because `dr_fp_cmac` and the RAM macro models are outside the loop file lists. With those files added by hand the proof did not finish in 10 minutes |
| Mutant m017 (loop bound in the NCO sync select of `dr_dfe`) is waived | Verilator returns path 0 for the out-of-range read it makes, so no simulation can see it |
| `dr_cap` has no test of its own | It is tested only through the top-level engine tests |
| A software read of a capture buffer waits without limit while `dr_align` reads in every cycle | The single-port banks give `dr_align` every cycle it asks for |
| `dr_align` finds the delay to 1/64 sample only for signals within 0.3 of the capture rate around DC (about ±220 MHz at 737.28 MS/s). Wider signals were not tested, and the pair stream carries more interpolation error outside that band | The 12-tap interpolator is a least-squares design for that band. `align_numpy` uses bandwidths of 0.2 to 0.5 of the rate, and 0.11 for its repeated short captures |
| The integer lag search of `dr_align` leaves about 1,100 cycles of its 75,000-cycle budget | 18 passes of 4,103 reads, so that the 13 sums around any peak from -64 to +64 are real correlations |
| A loop load refused by the actuator keeps `dpd_lock` high until the evaluation of the set has drained, up to about 4,700 cycles, and software requests to that path are refused meanwhile | The writer discards the rest of the load instead of stopping the Horner sequencer |
| Fault row m022 (a third lane generated for the LUT copies in `dr_dpd_branch`) is open. It looks equivalent to the original, because the extra lane only indexes two-element arrays at 2, but `tx_dpd_first_load` does not kill it and its eqy proof does not finish | The proof on `dr_dpd_branch`, read with `-Wno-index-oob` and the register-file model, did not finish in 20 minutes of pdr (the limit of a row is 600 seconds). It runs in every `make mutants` and is reported as open |
| CI takes about an hour, against the half-hour aim | Each top-level testbench build takes several minutes, and the eight-path adaptation tests run for 10 to 50 minutes each. `make test` starts the longest runs first |
| The specification does not say which path the loop visits first after reset, whether a rollback onto the identity set sets the identity flag, or when `obs_select_valid` falls after the loop enable is cleared in the middle of a visit | Found while writing the eight-path tests, which avoid all three cases |
| A pulse build started in the cycle of the previous build's first table write clears the valid flags as the old CFR bench modelled it, but the specification does not give that case | The register rule starts a build only after a commit is applied, which should keep it from happening. No test reaches it |
