# Darter-DFE

Darter-DFE is an eight-path transmit digital front end for a massive-MIMO
radio SoC, written in SystemVerilog for one 368.64 MHz clock. Each path takes
up to four carriers as AXI4-Stream, upconverts and combines them into a
737.28 MS/s composite, cuts its peaks in two cancellation stages and a
clipper, predistorts it through look-up tables and gates it to the DAC at two
samples per cycle. Every path also has a receive chain, which sets the ADC
attenuator, takes the attenuation back out digitally and channelizes the ADC
into up to four carriers as AXI4-Stream masters. Software programs the block
over AXI4-Lite through shadow registers committed at the frame strobe.

Release 1.0 covers the transmit paths and the shared adaptation engine,
complete and tested at the top level on two and eight paths. The closed loop
meets its ACLR, NMSE and cycle targets on one path and its ACLR and NMSE
targets on all eight paths at once, and every unit meets the clock of
2,712 ps before placement in the flow's synthesis, three large units in
runs at the earlier 2,713 ps (see Measured results and Area and timing).
The CFR misses its PAPR and EVM targets on most of the symbol draws it is
measured on. The receive chain is the first of the later features. It runs on
every path of the product and is bit-exact against the reference model at
the top level on two and eight paths, and its NumPy figures meet the
customer's targets, with the gain control in manual and in automatic mode.
Four unit layouts pass sign-off at both corners at 2,712 ps with the reset
release timed (`dr_dpd_branch`, `dr_cap`, `dr_txout` and the receive gain
control `dr_rx_agc`). The known issues list what is missing or missed, among them
layouts of anything larger and the whole-product synthesis.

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

                 receive settings (dr_regs_rx)   receive window, switch point (dr_tdd)
                             |                                |
                +------------v--------------------------------v-------------+
  adc_data x2   | dr_rx_path x8                                             |
  ------------->|  dr_rx_agc ----------------------> dr_ddc ----------------|---> m_axis_rx x4
  adc_overrange |  block meter, attack, release,     NCOs, mixers, x3 and  |     AXI4-Stream
  <-------------|  compensation 10^(a/20)            half-band decimators, |     tuser: window,
  rx_atten      |                                    gains, FIFOs          |     frame start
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
| Dual-band pair logic in the units: partner and joint magnitude indices on the one bin grid, an index source per branch stored with the bank's structure, the pair swap of both actuators in one cycle, and pair protection on the sum of both paths' short-window power | built in `dr_dpd_act`, `dr_txout` and `dr_dfe`, set from `PAIR_CTRL` and `STRUCT_SOURCE`. Common swap proved at small size (`make formal`), software pair swap and pair protection simulated on two paths (`tx_pair_swap`, `tx_pair_protect`), loop side not simulated (see Known issues) |
| Output gain, ramps, gate, PA protection to backoff within 16 cycles, average and peak power meters | built |
| AXI4-Lite register file with shadow commit, interrupts, saturating counters, byte-strobe check, C header (`rtl/regs/dr_regs.h`) | built, counter saturation checked by loading counters near the top (`regs_saturation`) |
| Engine registers, event counters and capture-buffer window forwarded from `dr_regs`, one actuator arbiter per path between software and the loop | built, unit level (`adapt_regs`, `dpd_arb`), top-level register tests, software accesses judged cycle by cycle against the loop's lock (`adapt_sw_lock`), and loads abandoned on a pending bank with the drain that holds the lock (`adapt_lock_drain`) |
| Regularized Cholesky solver for up to 32 complex unknowns in floating point with a 24-bit significand | built, unit level and in the closed loop |
| Gram matrix and cross-correlation accumulation on 16 complex MACs in block floating point | built, unit level and in the closed loop |
| Capture of the reference tap and the observation, 8,192 samples each in single-port macros at two samples per cycle, with per-cycle reject checks and a power floor on each quarter of the capture | built, unit bench `cap_*` against the model in every cycle (every reject cause at the edges of its range, trigger and window rules, the power floor, both read ports, resets in every phase, the 2^22-cycle time-out), and the top-level engine tests |
| Software reads of the capture buffers in a fixed 9 cycles, answered `SLVERR` while the engine captures, aligns or correlates | built, checked cycle by cycle against the loop phase (`adapt_capture_read`) |
| Alignment by correlation over lags -64 to +64, delay to 1/64 sample through a 64-phase interpolator, least-squares gain with the reference-gain normalization, and the aligned pair stream | built, unit level and in the closed loop |
| Receive chain on every path, a build option (`CFG.rx_chains`, on in the product): ADC inputs registered once, a receive window per path in ADC time with guards, a signed DAC-to-ADC offset and continuous reception that stays open across a strobe realignment, and a receive switch point at the frame boundary in ADC time where the receive settings and window table take effect with a receive epoch | built, bit-exact against the model at the top level (`rx_basic`, `rx_frame_switch`, `rx_p8`), the window flag of every cycle of held-open and TDD paths across single and consecutive mismatching strobes, commits pending across the realignment and a commit that clears the synchronization (`rx_strobe_resync`), the receive timing against a calculation of its own that uses no model class (`rx_tdd_timing`), and in the unit bench `rx_ctl` |
| Receive gain control: peak and mean over blocks of 2^B in-window samples, attack on overrange or a high block peak with a hold-off, release after quiet blocks at the window close (or at a block boundary in continuous reception), overload at the largest code, manual mode, exact compensation 10^(a/20) switched after the programmed analog latency | built, unit bench `rx_agc_*` and top level `rx_agc_leakage` |
| Four-carrier channelizing downconverter per path: 32-bit phase-continuous NCOs with the phase load from another path, three-multiplier mixers, one time-shared x3 decimator and one half-band engine with fixed per-carrier slots for decimation by 6, 12 or 24, gain, rounding and counted saturation, a nine-sample queue and an AXI4-Stream master per carrier | built, unit bench `ddc_*` and top level; disable and re-rate under a held beat (`rx_disable_held`), reset in mid-traffic (`rx_reset`) |
| Receive register pages at `0x0A000 + 0x100 * p`, shadowed and committed with the rest, with saturating counters and interrupt bits | built, `rx_regs_axi` and the top-level receive tests |
| Direct-learning loop over eight paths in round robin: damped update, NMSE judgement, rollback, identity reload, convergence and tracking, reference-gain rescale at a gain change, rollback at PA protection, software sets and structure changes between iterations | built; unit level (`loop_unit`), closed loop on one path of a two-path build, on all eight paths with eight different amplifiers (`adapt_eight`), and on the eight-path build the round robin, PA protection against the loop and every loop event (`adapt_protect_other`, `adapt_protect_captured`, `adapt_events`) |

## Receive chain

The receive ports sit beside the transmit ports of `dr_dfe` (interface
specification, sections "Top-level ports" and "Receive chain"). With
`CFG.rx_chains` at 0 they stay in place, the outputs are tied to zero and
the receive pages read zero.

| Port | Dir | Width | Description |
|---|---|---|---|
| `adc_data` | in | `[P-1:0][1:0][31:0]` | Two ADC samples per cycle per path, lane 0 first, I in bits 15:0 |
| `adc_valid`, `adc_overrange` | in | `[P-1:0]` each | Sample valid, and overrange covering both samples of the cycle |
| `rx_atten` | out | `[P-1:0][5:0]` | Attenuator code in 0.5 dB steps, from a flop |
| `m_axis_rx_tvalid`, `m_axis_rx_tready` | out, in | `[P-1:0][C-1:0]` | One AXI4-Stream master per receive carrier per path |
| `m_axis_rx_tdata` | out | `[P-1:0][C-1:0][31:0]` | I in bits 15:0, Q in bits 31:16 |
| `m_axis_rx_tuser` | out | `[P-1:0][C-1:0][1:0]` | Bit 0 receive-window flag, bit 1 frame-start flag |

Each path's receive page (`0x0A000 + 0x100 * p`, header `rtl/regs/dr_regs.h`)
holds the shadowed settings (`RX_CTRL`, `RX_GUARD`, `RX_OFFSET`, per carrier
`RX_CAR_CFG` and `RX_CAR_NCO`, and `AGC_CTRL`, `AGC_HIGH`, `AGC_LOW`,
`AGC_STEP`), `RX_STATUS` with the attenuator code and the overload bit,
`RX_IRQ_STATUS` and `RX_IRQ_ENABLE`, and saturating read-to-clear counters
of ADC overrange, `adc_valid` drops, attacks, releases, overloads, and the
FIFO drops and saturations of each carrier. The settings are committed with
the rest and take effect at the path's receive switch point, the frame
boundary in ADC time.

A pair on `adc_data` reaches `dr_ddc` 7 cycles later. From the `dr_ddc`
input to the first cycle a carrier sample can be presented the latency is
22, 30 and 41 cycles at 122.88, 61.44 and 30.72 MS/s, the same on every
carrier and path (interface specification, "Downconverter (dr_ddc)",
section "Latency").

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `.f` file lists, `rtl/dr_dfe.f` is the product |
| `rtl/sim/` | Simulation models of the ASAP7 memory macros |
| `dv/tb/`, `dv/model/`, `dv/tests/` | Class-based testbench, transaction-level reference model, top-level tests |
| `dv/unit/` | Unit testbenches of the shared blocks, the DUC, CFR and register timer (all stepping `dv/model`), the engine units, the engine registers, the actuator arbiter, the capture unit (`cap`), and the receive units (`ddc`, `rx_agc`, `rx_ctl`, `rx_numpy`, `rx_numpy_agc`) |
| `dv/py/` | NumPy and SciPy references and measurements |
| `dv/gls/` | Gate-level check of `dr_txout` |
| `dv/coverage/` | Cover points, coverage configuration and exclusions |
| `dv/mutants/` | One-line fault table |
| `formal/` | SymbiYosys proofs |
| `doc/` | Interface specification, design description, design review, test plan, verification and flow notes |
| `syn/` | Elaboration, multiplier count, OpenROAD flow configuration and constraints |
| `scripts/` | Test runner, lint, fault runner and constant-table generators |

## Building and testing

The test command, which `.ci/run` runs after installing NumPy, SciPy and (if
they are missing) z3 and ccache, is

```
make lint elab mults formal test mutants
```

`make test` prints one line per test and closes with `N passed, N failed`.
A test named in `dv/known_failures.rst` that fails is printed as `KNOWN FAIL`
and counted on a line of its own, so it neither fails the run nor is hidden.
Single tests run as `make test-<name>`, and `make list-tests` lists them.
Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Icarus Verilog
and z3 (which Verilator's `randomize()` calls) must be on the path.

CI has a budget of 150 CPU-minutes and a hard limit of 120 minutes on two
cores. A whole `.ci/run` from a fresh clone with an empty `HOME` and
`CI=true`, pinned to cores 0 and 1 with `taskset -c 0,1`, passed on
`0eda2cc` in 62.2 minutes and 100.1 CPU-minutes: lint, elaboration with the
unit-boundary check, 52 and 178 multipliers, the formal proofs,
`147 passed, 0 failed`, and the 42 fault rows with 30 killed, 11 equivalent
and m017 waived. The CPU-minutes are the user and system time of `.ci/run`
and every process it waited for, as `/usr/bin/time` reports them (5,655 s
and 348 s). Other jobs ran on the machine's other six cores, and none on
cores 0 and 1 apart from the last minutes of a stopped earlier run. The
same measurement on `fedf300`, before the capture bench and the other new
tests, gave 65.6 minutes and 103.8 CPU-minutes with 135 tests. The latest
run, on `54b8c9b` with `taskset -c 4-7` and `JOBS=4` while a layout used
the machine's other cores, passed in 36.0 minutes and 100.1 CPU-minutes
(5,770 s user and 234 s system): `153 passed, 0 failed`, the known failure
`cfr_targets` counted apart, and the 42 fault rows with 30 killed, 11
equivalent and m017 waived.

Each Verilator build of a CI run goes through `scripts/verilator_lean.sh`,
which deletes the precompiled headers, objects and archives of its output
folder once the binary is linked, and `make mutants` deletes each fault
tree's build after its verdict. A full run kept some 14 GB on disk before
and now peaks at 2.6 GB, the venv and the compiler cache included (the
clone's size sampled every 20 s in the run on `0eda2cc`). `.ci/run` prints
the free disk at its start and end and stops at once with less than 4 GB
free, because a full disk fails builds and tests at random.

Test configurations come from constrained-random classes (`dv/tb/dr_rand_*.svh`
for carriers, paths, actuator structures, TDD patterns and engine settings).
Directed tests narrow them with inline constraints, and a failing seed prints
its configuration.

These targets run outside CI:

| Target | What it does | Last run |
|---|---|---|
| `make slow-tests` | The seven eight-path engine tests that CI leaves out for its time budget (`adapt_eight`, `adapt_protect_other`, `adapt_gain_step`, `adapt_tdd_commit`, `adapt_floor_p8`, `adapt_path_rejects`, `adapt_path_reload`), about 60 CPU-minutes | Not as one target. All seven passed in the `make coverage` run on `c6494db`, and `adapt_path_rejects` again on `c3653d8` |
| `make regress SEEDS=N` | The random, retune and commit tests and the receive tests that draw their settings, over seeds 1 to N, one line per test and seed | `e4d6282`: 450 passed over 50 seeds, and `tx_random_p8` 5 passed over 5 seeds. The eleven receive tests alone on `d0bda05`: 550 passed over 50 seeds. `rx_tdd_timing`, `rx_agc_full_queue` and `rx_agc_closing_hit` on `6e46256`: 75 passed over 25 seeds (`REGRESS_TESTS` naming the three) |
| `make coverage` | The whole suite, the slow tests included, in `build/coverage` with Verilator coverage on. It reports line and branch coverage of `rtl/`, the cover points of the test plan and the covergroup bins, and fails below 90% or on a point or bin never reached that is not excluded with its reason in `dv/coverage/` (see "Verification", section "Coverage") | `0eda2cc`: passed (see Measured results) |
| `make adapt-metrics` | The two-path closed loop over five seeds, one line per seed | `a639b2b`: every target met on 5 of 5 seeds |
| `make adapt-metrics-8-full` | The eight-path closed loop at 32 coefficients and 8,192-sample captures | Two attempts, neither finished (see Known issues) |
| `make synth SYNTH_TOP=<unit>`, `make synth-units` | The OpenROAD flow's synthesis with ASAP7 of one unit, or of every unit back to back | At 2,712 ps, `fce37c8` for most units and `e700e42` for `dr_duc`, `dr_cfr_pulse` and `dr_loop`. At 2,713 ps, `b977676` for `dr_corr`, `d6b5223` for `dr_path` and `23ab4f6` for `dr_rx_path`. Every unit run met (see Area and timing) |
| `make joint-timing` | The listed paths of the units of `dr_dfe` in the boundary table, timed from flop to flop on the netlists of `make synth` of `dr_regs`, `dr_tdd` and `dr_regs_rx`, linked under a top generated from `dr_dfe`. With `JOINT_TOP=dr_adapt` the listed path of `dr_align`, on the netlists of `dr_loop`, `dr_align` and `dr_corr` | `fce37c8` at 2,712 ps, on the netlists of that commit: all 11 paths met, worst +1,638 ps (see Area and timing). `JOINT_TOP=dr_adapt` at 2,713 ps on the `7cdfa7e` netlists and RTL: met, +1,821 ps |
| `make pnr PNR_TOP=<unit>` | The stock OpenROAD flow to a routed layout, with a summary of both corners that includes recovery and removal of the reset pins and the clock period | At 2,712 ps: `dr_rx_agc` and `dr_txout` on `fce37c8`, `dr_cap` on `17f1159`, `dr_dpd_branch` on `2778044` (see Layout and gate level) |
| `make gls` | The synthesized `dr_txout` netlist in Icarus from X, against its RTL, or with `GLS_NETLIST=routed` the netlist of its layout | `df5de7f` and, with pair protection, `41c0076`: passed on the synthesized netlist. Passed on the routed netlist of the `fce37c8` layout, 3,996 cycles compared, no mismatch, no unknown output |
| `make area AREA_TOP=<unit>` | A quick Yosys and ABC mapping without buffering, an estimate only | Earlier commits, estimates only |

## Measured results

Each figure below names the make target that measured it. Targets are the
customer's figures.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| PAPR at 0.01% CCDF, four-carrier OFDM, CFR on, 12 draws (symbol seeds 1 to 6 at 15 kHz and at 30 kHz) | 7.47 to 7.57 dB on `971ddb8`, missed on 11 of 12 draws | 7.5 dB or lower | `make cfr-metrics` (also the test `cfr_targets`) |
| Per-carrier EVM with CFR, demodulated against the transmitted symbols, worst carrier of each draw, same draws | 2.08 to 2.71 % rms on `971ddb8`, missed on 3 of 12 draws | 2.5 % or less | `make cfr-metrics` |
| ACLR from CFR alone, same draws | 55.6 to 57.2 dBc on `971ddb8` | 55 dBc or better | `make cfr-metrics` |
| Real multipliers in one actuator | 52 | 56 at most | `make mults` |
| Real multipliers in one receive path (`dr_rx_agc` 8, `dr_ddc` 170) | 178 | about 185, the plan's budget | `make mults` |
| Per-carrier EVM through the receive chain, NumPy carriers at all three rates beside a blocker, seeds 1 and 2 | 0.078 to 0.105 % rms | 1 % or less | `make test-rx_numpy` |
| Tone in each alias band, in the carrier's output | 75.5 dB down at worst | 60 dB or more | `make test-rx_numpy` |
| Carrier level across an attenuation step (manual codes 0, 12, 5) | within 0.002 dB | within 0.1 dB | `make test-rx_numpy` |
| Per-carrier EVM through the receive chain with the gain control in automatic mode, TDD windows, a blocker that comes and goes, transmit leakage outside the window and random `tready`, measured in NumPy only, seeds 1 to 8 | 0.116 to 0.231 % rms (seed 1: 0.225, 0.140, 0.179 and 0.170 %) | 1 % or less | `make test-rx_numpy_agc` |
| Carrier level across every automatic attenuation step in the same runs (47 steps per carrier on seed 1) | within 0.016 dB | within 0.1 dB | `make test-rx_numpy_agc` |
| Attacks and releases of the same runs checked against the gain-control rules from the recorded codes alone (seed 1: 21 attacks, 26 releases, 32,004 overrange cycles outside the window causing no attack) | every change kept its rule, and a replay of the rules matched `rx_atten` on every cycle | every rule | `make test-rx_numpy_agc` |
| DUC worst image or NCO spur, tones at all rates | -70.1 dBc | none set | `make test-duc_spectrum` |
| Solver cycles for 32 unknowns | 13,902 | 60,000 budget | `make test-solve_numpy` |
| Gram and vector accumulation, 8,192 pairs, 32 terms | 287,458 cycles | 290,000 budget | `make test-corr_numpy` |
| Integer lag search, 8,192-sample capture | 73,855 cycles | 75,000 budget | `make test-align_numpy` |
| Fractional delay and gain, 8,192-sample capture | 17,467 cycles | 25,000 budget | `make test-align_numpy` |
| Alignment delay error on band-limited captures at 40 dB SNR | within 1/64 sample | 1/64 sample | `make test-align_numpy` |
| Alignment delay spread over twelve 1,024-sample captures of one amplified four-carrier-wide signal | 0.49/64 sample standard deviation, 2/64 span | 1/64 and 3/64 | `make test-align_numpy` |
| NMSE of the solved coefficients against `numpy.linalg.lstsq` on a PA-model capture, 32 terms | -50.50 dB against -50.60 dB | within 0.5 dB | `make test-corr_solve_lstsq` |
| Loop update, LUT regeneration and commit, 32 terms on 8 branches | 4,800 cycles | 30,000 budget | `make test-loop_unit` |
| Closed-loop ACLR improvement after four iterations, path 0 of a two-path build, 32 coefficients, 8,192-sample captures, seeds 1 to 5 (each seed draws its own carrier symbols), on `a639b2b` | 22.18, 21.98, 22.06, 22.61 and 23.11 dB, worst 21.98 dB | 15 dB | `make adapt-metrics` (seed 1 also `make test-adapt_closed_loop`) |
| NMSE after four iterations in the same runs | -61.44, -61.13, -61.44, -61.59 and -61.36 dB, worst -61.13 dB | -35 dB | `make adapt-metrics` |
| End of capture to commit (`ITER_CYCLES`) in the same runs | 392,797 cycles on every seed | 600,000 cycles | `make adapt-metrics` |
| Closed-loop ACLR improvement per path, all eight paths adapting in round robin, each with its own amplifier, 16 coefficients, 2,048-sample captures, four iterations per path (paths 0 to 7), on `c6494db` | 23.85, 21.13, 20.33, 21.32, 22.14, 24.06, 22.16, 22.28 dB | 15 dB | `make test-adapt_eight`, here run in the coverage build of `make coverage` (`make adapt-metrics-8` runs the same simulation) |
| NMSE per path in the same run (paths 0 to 7) | -58.48, -49.61, -57.15, -55.31, -55.76, -57.62, -60.59, -50.43 dB | -35 dB | `make test-adapt_eight` |
| `PATH_NMSE` judged at the fourth visit, all eight paths adapting at 32 coefficients and 8,192-sample captures, paths 0 to 2 (the run had not finished the other paths) | -60.26, -63.90 and -58.63 dB | -35 dB | `make adapt-metrics-8-full` |
| Largest change of the actuator-input to amplifier-output gain over the 20 iterations after convergence, 8 coefficients, 1,024-sample captures | 0.003 dB | within 0.1 dB | `make test-adapt_long` |
| Judged NMSE over the 20 iterations after convergence, same run | -57.7 to -59.8 dB, no divergence | no divergence | `make test-adapt_long` |
| Residual NMSE after the loop's update against `numpy.linalg.lstsq` on the same top-level capture, 32 terms | -61.03 dB against -61.11 dB (seed 1) | within 0.5 dB | `make test-adapt_lstsq` |
| Residual NMSE after the first update following a structure change (16 to 20 terms), against `numpy.linalg.lstsq` on the same capture with the new basis | -59.06 dB against -59.17 dB (seed 1) | within 0.5 dB | `make test-adapt_structure` |
| Line and branch coverage of `rtl/` over the whole suite, the tests of CI and the seven slow tests (153 tests with data, the Yosys query `regs_outputs` left out), exclusions in `dv/coverage/exclusions.tsv`. The suite ran on `0eda2cc` in 22 minutes on six cores and every test passed | 99.7% of lines (7,475 of 7,497), 98.2% of branches (1,687 of 1,718), the receive files and the timer at 100% of both | 90% each | `make coverage` |
| Cover points of the test plan in the same run | 35 of 35 | all 35 | `make coverage` |
| Covergroup bins in the same run | all 586 bins hit, and 6 more excluded as impossible in `dv/coverage/bin_exclusions.tsv`, each with its reason | every bin | `make coverage` |
| Random, retune and commit tests over seeds 1 to 50 (`tx_random`, `tx_dpd_random`, `tx_retune`, `tx_cfr_retune`, `tx_late_arm`, `tx_window_change`, `tx_clamp`, `regs_commit`, `regs_shadow`), and `tx_random_p8` over seeds 1 to 5, on `e4d6282` | 450 passed, 0 failed (42 minutes on two cores), and 5 passed, 0 failed | no failure | `make regress SEEDS=50 REGRESS_TESTS="..."` with the nine tests, `make regress SEEDS=5 REGRESS_TESTS=tx_random_p8` |
| Receive tests that draw their settings, over seeds 1 to 50 (`rx_basic`, `rx_agc_leakage`, `rx_frame_switch`, `rx_disable_held`, `rx_reset`, `rx_strobe_resync`, `rx_agc_tdd`, `rx_agc_random`, `rx_ctl`, `rx_ctl_offsets`, `ddc_random`), one job at a time, on `df5a25a` | 543 passed, 7 failed, all seven in `rx_agc_tdd` (seeds 8, 13, 14, 17, 34, 42 and 43), in 47 minutes (29.5 CPU-minutes in the tests) | no failure | `make regress SEEDS=50 REGRESS_TESTS="..."` with the eleven tests |
| The same eleven receive tests over seeds 1 to 50 on `d0bda05`, after the scene rules, the registered strobe and the shared bench set-up, four jobs at a time | 550 passed, 0 failed, in 10.5 minutes (27.8 CPU-minutes in the tests) | no failure | `make regress SEEDS=50 REGRESS_TESTS="..."` with the eleven tests |
| `rx_tdd_timing` over seeds 1 to 10, two paths, every window and frame-start flag of every cycle, every carrier 3 beat, the status reads against the test's own calculation | 10 passed, 0 failed, 5.4 to 11.8 CPU-seconds per run (seed 1: 11.6) | no failure | `make regress SEEDS=10 REGRESS_TESTS=rx_tdd_timing` |
| `rx_agc_tdd` and `rx_agc_random` over seeds 1 to 50, after the TDD scene rules of the test plan (section "Gain-control TDD scene"), on `6301e69` | 50 passed each, 0 failed | no failure | `make regress SEEDS=50 REGRESS_TESTS=rx_agc_tdd`, and the same for `rx_agc_random` |

The CFR figures use both stages at 7.8 dB and the clipper at 7.5 dB above the
composite rms. Each draw is four 20 MHz NR carriers of 64-QAM at 30.72 MS/s,
placed at -30, -10, 10 and 30 MHz, each at -20 dBFS rms. The 15 kHz carriers
have 1,272 subcarriers of a 2,048-point FFT, and the 30 kHz carriers 612 of
1,024. Two draws run at once, one on each path of the two-path transmit
build, whose scoreboard compares every DAC sample with the reference model.
Without CFR the same path gives an EVM of 0.3 to 0.8 % (the band limit of the
stimulus itself) and an ACLR near 78 dBc.

## Area and timing

Area per path sets the die size. The figures below come from the OpenROAD
flow's own synthesis with ASAP7 (`make synth SYNTH_TOP=<unit>`, run back to
back by `make synth-units`), timed at the slow corner before placement,
data pins only. Areas are in um2 and include the memory macros at their
liberty area. The flow notes ("Build and flow", section "Synthesis
results") give every run with the latest output arrival of each unit. Most
units ran at the clock of 2,712 ps on `fce37c8`, and `dr_cfr_pulse` and
`dr_loop`, whose RTL changed after it, on `e700e42` with `dr_duc`. `dr_corr`, `dr_path` and `dr_rx_path`
were not run again and keep their figures at the earlier 2,713 ps (see
Known issues).

| Unit | Cells | Area | Worst slack (ps) | Failing endpoints | Commit, clock |
|---|---|---|---|---|---|
| `dr_duc` (one per path) | 347,790 | 45,192 | +717 | 0 of 29,387 | `e700e42`, 2,712 ps |
| `dr_cfr_stage` (two per path) | 124,351 | 17,135 | +413 | 0 of 11,725 | `fce37c8`, 2,712 ps |
| `dr_cfr_table` (one per path) | 119,162 | 15,952 | +1,549 | 0 of 20,548 | `fce37c8`, 2,712 ps |
| `dr_cfr_pulse` (one per path) | 19,008 | 2,269 | +543 | 0 of 1,005 | `e700e42`, 2,712 ps |
| `dr_clip` (one per path) | 28,871 | 4,239 | +505 | 0 of 3,931 | `fce37c8`, 2,712 ps |
| `dr_dpd_act` (one per path, 16 `fakeregfile_128x64`) | 153,409 | 24,288 | +1,262 | 0 of 13,386 | `fce37c8`, 2,712 ps |
| `dr_dpd_branch` (eight per actuator, two `fakeregfile_128x64`), laid out | 16,304 | 2,589 | +1,262 | 0 of 1,269 | `fce37c8`, 2,712 ps |
| `dr_txout` (one per path) | 29,675 | 3,814 | +374 | 0 of 2,380 | `fce37c8`, 2,712 ps |
| `dr_rx_agc` (one per receive path), laid out | 22,553 | 2,874 | +986 | 0 of 1,863 | `fce37c8`, 2,712 ps |
| `dr_regs` | 56,348 | 7,743 | +1,180 | 0 of 14,424 | `fce37c8`, 2,712 ps |
| `dr_tdd`, with the receive window of every path | 35,656 | 5,704 | +1,362 | 0 of 8,004 | `fce37c8`, 2,712 ps |
| `dr_regs_rx`, the receive pages of every path | 45,331 | 6,886 | +985 | 0 of 11,969 | `fce37c8`, 2,712 ps |
| `dr_cap` (eight `fakeram7_2048x39`) | 12,381 | 28,418 | +1,205 | 0 of 1,486 | `fce37c8`, 2,712 ps |
| `dr_align` | 211,230 | 27,016 | +675 | 0 of 14,661 | `fce37c8`, 2,712 ps |
| `dr_adapt_regs` | 15,643 | 2,271 | +1,299 | 0 of 4,063 | `fce37c8`, 2,712 ps |
| `dr_solve` | 61,955 | 10,785 | +1,003 | 0 of 6,718 | `fce37c8`, 2,712 ps |
| `dr_loop` | 71,107 | 12,130 | +798 | 0 of 11,514 | `e700e42`, 2,712 ps |
| `dr_corr` | 556,938 | 64,541 | +407 | 0 of 23,302 | `b977676`, 2,713 ps |
| `dr_path`, a whole path, with its actuator arbiter | 959,704 | 132,113 | +933 | 0 of 92,659 | `d6b5223`, 2,713 ps |
| `dr_rx_path`, a whole receive path (one per path) | 417,537 | 57,232 | +656 | 0 of 46,788 | `23ab4f6`, 2,713 ps |

Every unit meets its clock before placement. The path sums below come
from the earlier runs at 2,713 ps, before the pair logic. One path, as a sum of the unit
runs (`dr_duc`, two `dr_cfr_stage`, `dr_cfr_table`, `dr_cfr_pulse`,
`dr_clip`, `dr_dpd_act` and `dr_txout`), is 936,245 cells and 128,784 um2.
The whole `dr_path`, synthesized as one unit with its actuator arbiter, is
959,704 cells and 132,113 um2 and meets with +933 ps. The receive path
(`dr_rx_path`) adds 417,537 cells and 57,232 um2 per path, so with receive
chains a path is about 189,300 um2, and the receive chain is 30% of it (43%
of a transmit path). The compensation queue of the gain control took the
receive path from 58,126 um2 on `68b2213` to 57,232 um2 on `23ab4f6`, both
runs of `make synth SYNTH_TOP=dr_rx_path` (the queue alone from 2,331 to
1,654 um2). The whole product, eight paths with their receive chains and
the shared units, comes to about 12.1 million cells and 1.68 mm2, a sum of
the unit runs. `dr_dfe` was not run through the flow. At about 12 million
cells before mapping, and with one whole path taking about an hour of
Yosys here, a full-size run would not fit in a session, so it is not
asked for. The boundary check of `make elab` covers the chains between
units instead, and `make joint-timing` times the listed ones across their
units.

No input reaches an output through two units. `make elab` reads every
unit of `dr_dfe` and every unit inside `dr_path` (with `dr_cfr` opened in
turn), `dr_rx_path` and `dr_adapt`, 26 units in all. It lists the paths
from an input port to an output port that no flop cuts, compares them with
the table `syn/boundary_paths.tsv`, and fails on an unlisted path, a listed
path that is gone, and two listed paths that join across a connection,
also one that leaves a path or the engine and enters another unit (design
description, section "Outputs between units"). The table has 34 rows: the
11 of `dr_tdd` and `dr_regs_rx`, 20 inside the path (nine of the actuator
arbiter and eight of the pulse builder among them), two of `dr_ddc` and one
of `dr_align` in the engine. No two of them join. The flow runs of
`dr_path` and `dr_rx_path` time the rows inside them from flop to flop, and
`make joint-timing JOINT_TOP=dr_adapt` times the row of `dr_align` through
the netlists of `dr_loop`, `dr_align` and `dr_corr`. It meets with
+1,821 ps, `pass_ready` leaving `dr_align` at 287 ps (run on the netlists
of `7cdfa7e`, see the flow notes, section "Joint timing of the listed
paths"). `dr_loop` now registers the solve time it passes to `status`,
which removed a second row inside the engine. The software
ready of the actuator arbiter leaves a flop, and `dr_path`'s latest output
is now a status bit at 351 ps. Two listed paths of the units of `dr_dfe`
arrive after the 800 ps output budget in their unit runs, the commit
outputs of `dr_tdd` (1,240 ps) and `req_ready` of `dr_regs_rx` (1,445 ps),
because a unit run takes the whole input budget before its own logic.
`make joint-timing` times every listed path of those units through
the synthesized netlists of `dr_regs`, `dr_tdd` and `dr_regs_rx`, linked
as `dr_dfe` connects them, from the launching flop to the capturing flop.
All 11 paths meet at 2,712 ps, with the same constraints and corner as the
unit runs (netlists and run on `fce37c8`).

| Path | Worst slack (ps) | Start flop | End flop |
|---|---|---|---|
| `dr_regs` flop, `dr_tdd` from `commit_armed` or `builds_busy` to `commit_take` or `commit_apply`, into `dr_regs` | +1,638 | `u_regs/commit_armed` | `u_regs/u_actuator/sample_delay[100]` |
| The same, into `dr_regs_rx` | +2,048 | `u_regs/commit_armed` | `u_regs_rx/cfg[329]` |
| `dr_regs` flop, `dr_tdd` to the status pulses `commit_deferred` and `table_late`, into `dr_regs` | +2,343 | `u_regs/commit_armed` | `u_regs/u_irq.irq_status_q[10]` |
| `dr_regs` or `dr_tdd` flop, `dr_regs_rx` from `req`, `decision_slot`, `commit_armed` or `builds_busy` to `req_ready`, into `dr_regs` | +2,110 | `u_regs/u_forward_rx.reg_req[38]` | `u_regs/u_forward_rx.reg_req_valid` |

In the joint run `commit_take` leaves `dr_tdd` at 436 ps at the latest and
`req_ready` leaves `dr_regs_rx` at 514 ps, both within the 800 ps budget.
The flow notes ("Build and flow", section "Joint timing of the listed
paths") give every path.

`make area AREA_TOP=<unit>` maps with Yosys and ABC without buffering, so a
net with a large fanout is timed as one small gate. It is a quick estimate
only. The DUC, for example, fails by up to 63,985 ps under `make area` and
meets with +835 ps in the flow.

### Layout and gate level

These layouts sign off the units laid out so far, at 2,712 ps with the
reset release timed by recovery and removal checks at both corners. Each
ran with `make pnr PNR_TOP=<unit>` on the commit named, whose RTL of the
unit is that of the current tree. The flow notes ("Build and flow",
section "Layout") keep the earlier runs.

| Run | Result | Make target |
|---|---|---|
| `dr_rx_agc` on `fce37c8`, hold margin 50 ps | Passed: every net routed with no router DRC violation, core 7,156 um2 at 48.3% utilization, 2,489 hold buffers from clock tree synthesis. Setup +624.2 ps (WC) and +1,180.2 ps (BC), hold +101.8 and +12.3 ps, recovery +1,209.5 and +1,418.7 ps and removal +112.0 and +167.8 ps on 978 reset pins. Power 5.34 mW (WC), 8.65 mW (BC). 34 minutes on four threads, 8.8 GB at the peak | `make pnr PNR_TOP=dr_rx_agc` |
| `dr_txout` on `fce37c8`, hold margin 50 ps | Passed: every net routed with no router DRC violation, core 9,511 um2 at 49.3% utilization, 9,704 hold buffers. Setup +149.2 ps (WC) and +950.5 ps (BC), hold +111.8 and +14.2 ps, recovery +1,093.5 and +1,392.7 ps and removal +116.5 and +178.1 ps on 1,632 reset pins. Power 15.99 mW (WC), 26.65 mW (BC). 36 minutes, 10.9 GB | `make pnr PNR_TOP=dr_txout` |
| `dr_cap` on `17f1159` (eight `fakeram7_2048x39`), hold margin 50 ps | Passed: every net routed with no router DRC violation, all eight macros placed, core 71,623 um2 at 41.1% utilization. Setup +861.2 ps (WC) and +1,344.9 ps (BC), hold +76.4 and +10.1 ps, recovery +1,211.3 and +1,424.7 ps and removal +269.3 and +238.5 ps on 309 reset pins. Power 23.37 mW (WC), 32.97 mW (BC). 42 minutes, 18.3 GB at the peak. Its first run on `fce37c8`, with 20 ps of hold margin, missed fast-corner hold by 0.5 ps on one endpoint | `make pnr PNR_TOP=dr_cap` |
| `dr_dpd_branch` on `2778044` (two `fakeregfile_128x64`), hold margin 50 ps | Passed: every net routed with no router DRC violation, both macros placed, core 6,483 um2 at 46.0% utilization, 715 hold buffers. Setup +928.2 ps (WC) and +1,317.1 ps (BC), hold +100.2 and +20.2 ps, recovery +1,716.4 and +1,679.2 ps and removal +115.5 and +162.3 ps on 7 reset pins. Power 5.38 mW (WC), 6.02 mW (BC). 19 minutes, 6.6 GB. Its first run on `17f1159`, with 20 ps of hold margin, missed fast-corner hold by 5.6 ps | `make pnr PNR_TOP=dr_dpd_branch` |
| Gate-level check of the routed `dr_txout` netlist of the layout above, in Icarus from X, against the RTL | Every output known after reset and equal to the RTL's on all 3,996 cycles | `make gls GLS_NETLIST=routed` |
| Gate-level check of the synthesized `dr_txout` netlist, on `df5de7f` and `41c0076` | Passed the same check | `make gls` |

The whole product is not laid out on this machine. At about 8.5 million
cells it would take some 280 hours to route at the flow's rate here.

## Proofs and faults

`make formal` runs these SymbiYosys proofs. Each property is also written as
concurrent SVA, which the simulations check.

| Property | Unit | Proof |
|---|---|---|
| Every detected peak is assigned to exactly one generator or counted as dropped | `dr_cfr_det` | k-induction, depth 4 |
| No two generators read one pulse-table bank in the same cycle | `dr_cfr_gen`, three generators | bounded, depth 40 |
| Every output sample comes wholly from one bank, and writes reach only the idle bank | `dr_dpd_bank`, `dr_dpd_act` | k-induction, depths 8 and 16 |
| Both actuators of a dual-band pair make every bank swap in the same cycle | two `dr_dpd_act`, one branch each, wired as a pair | k-induction, depth 16 |
| The loop names only the idle bank in a LUT or structure write, and has at most one actuator request outstanding, with software committing or making banks pending while the lock is low | `dr_loop_regen`, two paths, MAC and RAM outputs cut free | bounded, depth 24 |
| NCO phase is continuous across a retune: each sample's phase is the previous sample's phase plus the step of the previous sample's cycle, except after a sync load, which gives the source phase plus four steps | `dr_duc_nco`, four carriers, 32-bit accumulators | k-induction, depth 8 |
| The clipper's reciprocal square root never exceeds 1/sqrt(P), from a correctly normalized P | `dr_clip_rsqrt`, full width | bounded, depth 11, which checks every input because the pipeline has no feedback |
| The clipper's scale and output products round down | `dr_clip`, full width | bounded, depth 15, every input |
| The clipper's output never leaves the circle of its threshold (y.i^2 + y.q^2 <= C^2 for every nonzero C), with the reciprocal bound assumed | `dr_clip`, samples up to 32 in magnitude and thresholds below 64 | bounded, depth 15, every input of that size |

`make mutants` applies each of the 42 one-line faults in
`dv/mutants/mutants.tsv` to a copy of the tree and runs the test named in its
row. Forty-four rows were drawn. One left the table when the unused function
that held its line was removed, and one (m015) when the actuator's LUT write
enable became a single line. Rows m036 to m043 are the receive chain's,
drawn from its files only (`scripts/mutants.py draw --file`, seeds 41 and
43), four of them in control logic. m036 (`dr_tdd_rx`), m037 and m038
(`dr_ddc`) and m042 (`dr_rx_agc`) are killed by their unit benches. m042
survived its first run, because every drawn TDD window held enough quiet
blocks, and `rx_agc_tdd` now draws windows short enough that a release must
count quiet blocks over several of them.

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
| m039 | `dr_ddc_x3` | The extra pass of the loop writes `result` past the end of the array | sby, depth 1 |
| m040 | `dr_ddc_halfband` | The extra pass of the loop over the carriers writes past the end of its arrays | sby, depth 1 |
| m041 | `dr_ddc_halfband` | The extra pass of the clear loop clears `even_line` past the end of the array | sby, depth 1 |
| m043 | `dr_rx_agc` | `<` and `<=` against the smallest block size both give that size for it, so the clamped block size is the same for every input | sby, depth 1, with the meter and compensation cut out |

Row m017 is waived in `dv/mutants/waivers.tsv`, with its reason. No row is
open.

## Known issues

| Issue | Reason |
|---|---|
| Dual-band predistortion (pairs of paths, a second observation receiver) is specified in the interface specification, section "Dual-band pairs", and only partly built. Built: the types and fields of `dr_pkg`, the register header, `PAIR_CTRL` and `STRUCT_SOURCE` in `dr_regs` (checked by `regs_access`, `regs_reset` and `regs_commit`, which reads `PATH_STATUS` bit 8 after a commit), the actuator's partner and joint indices with an index source per branch and the pair swap, and pair protection in `dr_txout`, with the partner wires between paths 2k and 2k+1 in `dr_dfe`. Not built: the second observation port, the engine's pair captures, alignment, correlation, solve and pair visits, and the engine's pair pulse, which `dr_dfe` ties low. `tx_pair_swap` and `tx_pair_protect` run the software pair swap and pair protection on pair 0 of the two-path build against the model. The loop's side of the pair has run in no project test: the common swap is proved on two small actuators (`make formal`) and asserted in `dr_dfe`, and out of pair mode the tests show both units unchanged. The other dual-band tests and the targets are planned and not in the suite (test plan, section "Dual-band tests") | The feature is built unit by unit behind its specification. The engine's pair side and the closed-loop pair tests come next |
| The dual-band amplifier model folds the fifth- and seventh-order products of a pair to 368.64 MHz from a band centre, inside each receiver's passband from 88.6 MHz out. The dual-band basis cannot fit them, so they count in a pair's NMSE but not in its ACLR | An artefact of the composite at four times the band rate, on which products fold modulo 2,949.12 MHz. The band offset of 552.96 MHz keeps every product up to the seventh order out of the measured spans (verification description, section "Dual-band amplifier") |
| `dual_numpy` checks the dual-band amplifier model and basis in NumPy only. No top-level test writes a pair capture yet, so the pair `lstsq` check has run only on records of the NumPy loop, and its receiver isolation check (about -174 dB against a limit of -70 dB) sees only linear leakage, not folded products | The dual-band RTL is not yet in the top level |
| Every unit laid out passes only with a hold margin of 50 ps in `syn/config.mk`. With 20 ps, fast-corner hold was missed after detailed routing by 20.2 ps (`dr_txout`, at 2,713 ps), 12.2 ps (`dr_rx_agc`, at 2,713 ps), 5.6 ps (`dr_dpd_branch`) and 0.5 ps (`dr_cap`). The margin takes `dr_txout` to 9,704 hold buffers. No unit larger than `dr_cap` (about 30,000 cells with its hold buffers) and no whole path, receive path or product was laid out | Most likely the routed parasitics at the fast corner take more than 20 ps from the hold repair made before detailed routing (not checked path by path). A path is about 960,000 cells, some 30 hours of routing here at 30,000 cells an hour, and the product about 12 million |
| `dr_corr`, `dr_path` and `dr_rx_path` were not synthesized again at 2,712 ps, and their figures are from runs at 2,713 ps. The `dr_path` run also predates the pair logic and the in-flight count of the pulse builder, and `dr_corr` the split of its MACs | Each takes one to two hours of Yosys here, which did not fit beside the four layouts. Their worst slacks (+407 ps and more) are far larger than the 1 ps by which the clock tightened, and every unit inside `dr_path` met in its own run at 2,712 ps |
| The reset release is timed only in the unit layouts, from `rst_n` at the unit's port with the port delays of the constraints. The net from the reset synchronizer of `dr_dfe` to every flop of the product is timed in no run, because `dr_dfe` is neither synthesized nor laid out whole | A product layout would time it as an ordinary flop-to-pin path, since the false path from `rst_n` ends at the synchronizer |
| `make synth` was not run on the whole product, neither at full size nor with two paths | The full-size `dr_dfe` is about 12 million cells before mapping, and one whole path alone takes about an hour of Yosys here, so one run is longer than a session. The boundary check of `make elab` covers the chains between the units of `dr_dfe` and between the units inside the paths and the engine, every unit of `dr_dfe` has its own run, and `make joint-timing` times the listed paths between `dr_regs`, `dr_tdd` and `dr_regs_rx` together |
| The joint timing of the engine (`make joint-timing JOINT_TOP=dr_adapt`) ran at 2,713 ps on the `make synth` netlists of `7cdfa7e`, before the solve-time register of `dr_loop`, which its own run at 2,712 ps on `e700e42` contains | The netlists of `dr_loop`, `dr_align` and `dr_corr` were made on `7cdfa7e`, and the run used a copy of the tree with that RTL, because the target refuses netlists older than the RTL. The register lies off the timed path, from `align_req_valid` of `dr_loop` through `pass_ready` of `dr_align` into `dr_corr`. `pass_ready` still arrives at 1,166 ps in the unit run of `dr_align`, which takes its input at 800 ps |
| The full-size eight-path closed loop (32 coefficients, 8,192-sample captures, four iterations per path) did not finish. Its best run judged `PATH_NMSE` at the fourth visit of paths 0 to 2 only (-60.26, -63.90 and -58.63 dB) and gives no ACLR figure. On eight paths the ACLR and NMSE targets are measured at 16 coefficients and 2,048-sample captures | The run is about 13 million cycles, over four hours at the eight-path build's 800 cycles per second, longer than a session. Two attempts were made (`make adapt-metrics-8-full`) |
| Of the receive chain only `dr_rx_agc` has been through the layout flow (passed on its second run, with a hold margin of 50 ps). `dr_ddc` and the whole receive path were not laid out | The receive path is 417,537 cells and `dr_ddc` most of it, far above the size that the flow routes here in a session |
| `rx_agc_full_queue` turns every assertion off during its commit bursts, not only `a_dropped_change_spent` of the compensation, which must fail there | `$assertoff` in Verilator 5.052 ignores its scope. The outputs are still checked against the model in every cycle, and every assertion is on again between the bursts |
| The unit benches of `dr_ddc` and `dr_rx_agc` and the top-level receive tests step the same model classes, so a misreading of the specification shared by the model and the RTL would pass them. Three tests are independent of the model. `rx_numpy` (manual gain, window held open) and `rx_numpy_agc` (automatic gain, TDD windows, random `tready`) drive `dr_rx_path` alone, with the receive window computed by the testbench. `rx_tdd_timing` checks the receive timing of `dr_tdd` through `dr_dfe` on two paths against its own calculation from the specification: the window and frame-start flags of every cycle, the cycle in which each switch point with a commit starts or stops a carrier, the receive epoch and the timer's events, over commits at random frame positions and moved, doubled and missing strobes. The sample values at the receive ports of the product are still compared with the model only | The receive model was written from the specification without reading the RTL |
| The receive path is 57,232 um2 (`dr_rx_path` in the flow), 43% of a transmit path. The half-band decimator holds 19,008 bits of delay lines in flops. The compensation queue holds 54 code changes (756 flops), because releases may come one per block end, eight cycles apart, whatever the analog latency. Each path keeps its receive settings in `dr_regs_rx` (shadow and committed, 343 bits each) and in `dr_rx_path` (the AGC settings once and the carrier settings twice, 521 bits) | Only the compensation was made smaller (894 um2 per path). The second carrier copy stays, because the committed copy can change within five cycles of a switch point, for example with a commit at the first strobe and another at the next boundary (receive gain control design, section "Settings in the receive path"). Dropping it would need a limit on the receive offset or a longer hold of the committed copy, both changes to the timer's specified behaviour |
| The widest products of `dr_ddc` (22 by 17 and 23 by 16 bits) sit in one stage each, beyond the one-16-by-16-multiply rule of the timing plan | The flow run meets with +656 ps, with the half-band engine as the worst unit |
| A strobe realignment closes the receive window of every TDD path from three cycles after the mismatching strobe until the path's next switch point, from the first boundary of the resynchronized timer. A commit taken at the first strobe and another at the first boundary leave the first one's receive settings unused | As specified (TDD timer, "Receive window and switch point" and "Closed window"), because the receive side has no look-ahead to place the new frame's windows. Paths held open for continuous reception are not closed and keep their last settings until that switch point, and two mismatching strobes in consecutive cycles close the TDD windows from the first one (`rx_strobe_resync`) |
| Verilator 5.052 evaluated a `|=>` property on the signals of one generate iteration of `dr_tdd_rx` with the antecedent of another, so `a_continuous_stays_live` fired on TDD paths while path 0 was held open. Its antecedent is now registered by hand and the assertion uses `|->` | Seen on this one assertion only, by its failures in `rx_ctl`, `rx_strobe_resync` and `rx_tdd_timing`. The other `|=>` properties of the RTL index arrays by the loop variable instead of using a generate block's own signals, and were not checked one by one for the same fault |
| Seven eight-path engine tests run outside CI, in `make slow-tests` and `make coverage` | Together they take about 60 CPU-minutes, which CI's budget of 150 CPU-minutes on two cores cannot hold. `adapt_events` and `adapt_protect_captured` run the round robin, every loop event and protection against the loop on eight paths in CI |
| No formal proof covers `dr_regs` or `dr_tdd`. A commit is decided once per arm by construction (`a_take_once_per_arm`) | The rule is checked by simulation (`tx_frame_min`, `tx_first_strobe_take`) and the assertion only |
| The loop proof is bounded at depth 24 and covers `dr_loop_regen` with `dr_loop_writer` only. The clipper's output bound is proved end to end only at a reduced size (samples up to 32 in magnitude, thresholds below 64) | At full width bitwuzla did not decide the clipper bound within 29 minutes. It follows by one line of algebra from the full-width proofs of the reciprocal and of the two truncations (CFR design description, section "Formal") |
| Six fault rows (m020, m022, m024, m025, m026, m033) are proved equal to the original by a register-matching miter in SymbiYosys, not by eqy or mcy as the requirements name | eqy did not finish within the 600-second row limit on `dr_duc_halfband`, `dr_duc_x3`, `dr_cfr_pulse`, `dr_dpd_branch` or `dr_loop_regen`. The miter is also a formal equivalence proof, and m033 holds only from the all-zero state (see Proofs and faults) |
| Mutant m017 (loop bound in `dr_nco_sync_select`, the NCO phase select that the transmit and receive sides share) is waived | Verilator returns path 0 for the out-of-range read it makes, so no simulation can see it |
| Row m014 of the fault table names `clear` and `!clear` in `dr_corr_mac` since the split of `dr_corr`, an operator the draw script does not produce | The statement it faults moved into `dr_corr_mac`, where the parent's `state == S_SETUP` arrives as the port `clear`. The fault still inverts the same energy clear |
| `adapt_mute_ref_gain` judges rollbacks only on the first visit after the gain returns, and its check that no visit of the muted path starts leaves out the first 16 cycles after the commit shows as applied. `adapt_enable_load` does not check that `G_ref` is kept through the identity loads. The drawn rounds of `tx_build_restart` alone caught the pulse-build fault on 3 of 5 seeds, and its directed round on every seed | With this basis and capture length an update sometimes measures worse than the rollback margin on either path, muted or not (one rollback at -30.7 dB on seed 3), so a later rollback is reported but not failed. The return to a nonzero gain can start a visit one or two cycles before the rescale is pending, because the loop sees the new gain a cycle before its `gain_change` pulse. That visit ends at its settle step with no capture, as the specification has it for a pending rescale |
| The CFR figures of `cfr_targets` and `make cfr-metrics` depend on the cycle in which the carrier sources start, because the stimulus loop is not a whole number of NCO periods. The EVM includes the generator's own band-limit floor (about 0.4 % at 15 kHz and 0.8 % at 30 kHz) | The runs are deterministic for a given register sequence. Seed 1 at 30 kHz alone on path 0 gave 2.20 % and 56.56 dBc against 2.08 % and 57.23 dBc beside seed 2 |
| Some checks rest on seed 1 or on one setting. `adapt_drift` needs the drift to push the last good set past the margin, `adapt_structure` needs the old basis to fit more than 0.5 dB worse than the new one, and `tx_cfr_burst` predicts its counts from peaks at the centre of each impulse, which was worked out from the filter and pulse taps and holds on seeds 1 to 7 but is not proved for every allowed setting | The tests fail, rather than pass, when their premise does not hold. None of them is in `make regress` |
| `adapt_gain_step` counts divergences, rollbacks and identity reloads from 1,000 cycles after the step's strobe, and `regs_access` sees only two read-to-clear counters nonzero (the rest have no event source in that test and are preset only in `regs_saturation`). The scoreboard's floor of nonzero window samples uses the model's own window flag | An event in the first 1,000 cycles would not be counted. The counters' counting is checked by `regs_counters` and the transmit tests |
| `loop_unit` cannot see a skipped load of a branch of order 0 | Its LUT copy starts at zero. `adapt_engine_clamp` catches it at the top level |
| The drain of an abandoned loop load is timed only for a load abandoned on a pending bank at its first request (`adapt_lock_drain`, seeds 1 to 8: 144 cycles per power of every enabled branch plus 20 to 25 cycles). A loop request refused by the actuator is reached only in `loop_unit`, which does not time the drain | At the ports of `dr_dfe` software cannot make a bank pending once the lock is up, so the loop never offers a request that the actuator refuses. The fixed part of the drain differs by a few cycles from load to load, so the specification bounds it (12 to 32 cycles) instead of giving it to the cycle. The bound is an allowance around the 20 to 25 cycles seen, not derived from the writer's schedule |
| `make regress` runs `tx_random_p8` over five seeds only, and runs no adaptation test | The eight-path build is several times slower, and each adaptation run takes minutes |
| Only one forwarded engine or capture-buffer access is outstanding at a time, and `dr_adapt_regs` takes one request every two cycles. Reading both buffers takes at least 16,384 forwarded reads | Register traffic has no throughput figure. A burst reader was not needed for the loop |
| `dr_adapt_regs` is large for a register block. About a third of it is its 40 counters of 32 bits, and most of the rest is the read multiplexer over the settings and the loop status | Every counter is specified as 32 bits, and the status is read straight from `dr_loop` |
| Area is high. The DUC has 216 multipliers per path (88 of them general) and the CFR pulse table is 16 kbit of flops per path | Microarchitecture not yet optimized for area. The CFR table stays in flops because it needs 32 read ports per stage (see the CFR design description, section "Area and timing") |
| The CFR target is missed. Over symbol seeds 1 to 6 of both numerologies, PAPR at 0.01% CCDF reaches 7.57 dB at worst (above 7.5 dB on 11 of 12 draws) and per-carrier EVM 2.71 % (above 2.5 % on 3 of 12), while ACLR keeps 55.6 dBc or better. `cfr_targets` fails for this and is listed in `dv/known_failures.rst` | No threshold setting meets all three on the four worst draws. A lower stage threshold buys ACLR with EVM, and a higher one the reverse. With the clipper at 7.45 dB, stage thresholds of 7.75 dB give ACLR 55.4 dBc and EVM 2.79 % at worst, and 8.0 dB give EVM 2.51 % and ACLR 49.7 dBc. Separate thresholds for the two stages and a half window of 32 change nothing. The clipper has to come down to about 7.4 dB to bring PAPR under 7.5 dB on the worst draws, which costs about 3 dB of ACLR |
| NCO spurs sit at -70 dBc, set by a 12-bit phase | A 13-bit phase would give about -76 dBc |
| The write channel stalls for up to about 556 cycles while a taken commit waits for its strobe, and only one actuator request can be outstanding | By design of the commit rule and the register-to-actuator path |
| `dr_cap` has its own bench (`cap_*`), which checks every output in every cycle against `dr_cap_model`, but only on a three-path build. The bench and the model come from one reading of the specification, so a misreading shared with the RTL would pass | The eight-way tap mux is exercised by the eight-path engine tests only. The capture model was written from the specification without reading the RTL |
| `dr_align` finds the delay to 1/64 sample only for signals within 0.3 of the capture rate around DC (about ±220 MHz at 737.28 MS/s). Wider signals were not tested, and the pair stream carries more interpolation error outside that band | The 12-tap interpolator is a least-squares design for that band. `align_numpy` uses bandwidths of 0.2 to 0.5 of the rate, and 0.11 for its repeated short captures |
| The integer lag search of `dr_align` leaves about 1,100 cycles of its 75,000-cycle budget | 18 passes of 4,103 reads, so that the 13 sums around any peak from -64 to +64 are real correlations |
| An abandoned loop load (a bank pending at its first request, or a request refused by the actuator) keeps `dpd_lock` high until the evaluation of the set has drained (4,620 to 4,640 cycles for 32 terms), and software requests to that path are refused meanwhile. `adapt_lock_drain` checks that requests are refused during the drain and reach the actuator after it, and that the other path keeps adapting | The writer discards the rest of the load instead of stopping the Horner sequencer |
