# Darter-DFE build and test

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

BUILD ?= build
SEED ?= 1
JOBS ?= 4
TEST_TIMEOUT ?= 600

VERILATOR ?= verilator
PYTHON ?= python3
FLOW_HOME ?= /opt/orfs/flow
MULT_LIMIT ?= 56

# Shipped builds: the product, and one path for layout
PRODUCT_TOP := dr_dfe
PRODUCT_F := rtl/dr_dfe.f
PATH_TOP := dr_path
RX_PATH_TOP := dr_rx_path
RX_PATH_F := rtl/rx/dr_rx_path.f
SIM_F := rtl/sim/sim.f
# The adaptation engine units, also linted and elaborated on their own
ENGINE_F := rtl/adapt/dr_engine.f
ENGINE_TOPS := dr_solve dr_corr dr_loop dr_cap dr_align dr_adapt_regs dr_adapt

export TMPDIR ?= /tmp

# Never add -march=native here, gcc 12 miscompiles under it on some hosts.
# Cold code (constructors, initial and settle blocks) is built at -O0,
# because it runs once and takes a large share of the compile time.
VL_TEST_FLAGS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -x-assign unique -x-initial unique -j 2 $(VL_OPT_FLAGS) $(VL_COVER_FLAGS)
VL_OPT_FLAGS = -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# Verilator's C++ goes through ccache when it is installed. The settings are
# exported, so the fault trees of make mutants share the cache of this build
# folder. The base folder makes the trees' paths relative, and the sloppiness
# lets ccache reuse Verilator's precompiled headers.
CCACHE ?= $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE := $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif
VL_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED) $(VL_COVER_RUN_FLAGS)

RESULTS := $(BUILD)/results

# Coverage instrumentation, set by make coverage for its own build folder.
# Each run writes its data under the test's name, because several unit
# benches run from the repository root. The name comes from the environment
# (DR_TEST_NAME, set by the result rule) and not from $@, because the test
# templates expand their run flags when they are defined.
COVERAGE ?= 0
COVERAGE_BUILD ?= $(BUILD)/coverage
COVERAGE_DATA = $(abspath $(BUILD))/coverage
ifeq ($(COVERAGE),1)
VL_COVER_FLAGS = --coverage-line --coverage-user dv/coverage/coverage.vlt
VL_COVER_RUN_FLAGS = +verilator+coverage+file+$(COVERAGE_DATA)/$${DR_TEST_NAME}.dat
DR_COVER_SOURCES = dv/coverage/dr_cover_points.sv dv/coverage/dr_cover_groups.sv
endif

# Shared testbench binaries
#
# A binary that several tests run is a file target on its sources. Verilator
# links it under a temporary name that is then renamed over the old binary,
# so a running test keeps the file it started and a starting test always
# finds a whole one, even when another test rebuilds it meanwhile. The
# temporary name is removed first, so the link always runs and the binary is
# newer than its sources afterwards. builds.log beside the binary counts the
# links.

# $(call dr_link,ARGUMENTS) is the recipe of the binary $@
define dr_link
	@mkdir -p $(@D)
	@rm -f $@.new
	$(VERILATOR) $(VL_TEST_FLAGS) -Mdir $(@D) -o $(@F).new $(1) >$(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }
	@mv -f $@.new $@
	@echo "linked $@" >>$(@D)/builds.log
endef

# $(call dr_binary,BINARY) brings a binary up to date in a test's recipe. The
# lock makes two test makes that both find it stale link it once.
dr_binary = mkdir -p $(dir $(1)) && flock $(1).lock $(MAKE) --no-print-directory $(1)

# $(call dr_binary_of,TESTS,BINARY) records the binary the tests run, which
# make test builds before it starts them
dr_binary_of = $(foreach name,$(1),$(eval DR_BINARY_$(name) := $(2)))

# Keep this the first rule, so fragments cannot change the default goal
.PHONY: all
all: test

# TESTS run in CI. SLOW_TESTS, the eight-path engine runs that would take
# CI past its budget, run with make slow-tests and in make coverage.
TESTS :=
SLOW_TESTS :=
DR_NO_COVERAGE_TESTS :=
-include $(wildcard dv/unit/*/unit.mk dv/tests/*.mk)

.PHONY: test list-tests slow-tests

# The longest runs start first, so that they do not set the end of the suite
DR_LONG_TESTS ?=
DR_ORDERED_TESTS = $(filter $(TESTS),$(DR_LONG_TESTS)) $(filter-out $(DR_LONG_TESTS),$(TESTS))

list-tests:
	@for name in $(TESTS); do echo $$name; done

slow-tests:
	@$(MAKE) --no-print-directory test TESTS="$(SLOW_TESTS)"

# Each test runs in its own make with -k semantics. A result counts as a pass
# only when the target exits 0 and the last PASS or FAIL line of its log is PASS.
# The shared binaries of the chosen tests are built first, so that a test's
# time limit covers its run and not a build it happened to wait for. A binary
# that fails to build fails every test that needs it.
DR_TEST_BINARIES = $(sort $(foreach name,$(TESTS),$(DR_BINARY_$(name))))

test:
	@if [ -z "$(strip $(TESTS))" ]; then echo "no tests in TESTS"; echo "0 passed, 0 failed"; exit 1; fi
	@rm -rf $(RESULTS)
	@mkdir -p $(RESULTS)
	@echo "building $(words $(DR_TEST_BINARIES)) shared testbench binaries"
	@$(if $(DR_TEST_BINARIES),$(MAKE) --no-print-directory -k -j $(JOBS) \
	  $(addsuffix .prebuild,$(DR_TEST_BINARIES)) || true)
	@$(MAKE) --no-print-directory -k -j $(JOBS) \
	  $(addprefix $(RESULTS)/,$(addsuffix .result,$(DR_ORDERED_TESTS))) || true
	@bash scripts/run_tests.sh summary $(RESULTS) $(TESTS)

.PHONY: tb-binaries
tb-binaries: $(DR_TB_BINARIES)

# The prebuild takes each binary's lock as a test would, in case another make
# works in the same build folder
%.prebuild:
	@$(call dr_binary,$*)

$(RESULTS)/%.result:
	@mkdir -p $(RESULTS)
	@DR_TEST_NAME=$* bash scripts/run_tests.sh one $(RESULTS) $* $(TEST_TIMEOUT) \
	  $(MAKE) --no-print-directory test-$*

# Static checks

.PHONY: lint elab mults formal

lint:
	@test -f $(PRODUCT_F) || { echo "lint: missing $(PRODUCT_F)"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@bash scripts/lint.sh product $(PRODUCT_TOP) $(BUILD)/lint/product $(PRODUCT_F) $(SIM_F) \
	  >$(BUILD)/lint/product.txt 2>&1 & first=$$!; \
	bash scripts/lint.sh path $(PATH_TOP) $(BUILD)/lint/path $(PRODUCT_F) $(SIM_F) \
	  >$(BUILD)/lint/path.txt 2>&1; second=$$?; \
	bash scripts/lint.sh rx_path $(RX_PATH_TOP) $(BUILD)/lint/rx_path $(RX_PATH_F) \
	  >$(BUILD)/lint/rx_path.txt 2>&1 || second=1; \
	wait $$first; first=$$?; \
	engine=0; for top in $(ENGINE_TOPS); do \
	  bash scripts/lint.sh $$top $$top $(BUILD)/lint/$$top $(ENGINE_F) $(SIM_F) \
	    >$(BUILD)/lint/$$top.txt 2>&1 || engine=1; \
	done; \
	cat $(BUILD)/lint/product.txt $(BUILD)/lint/path.txt $(BUILD)/lint/rx_path.txt \
	  $(addprefix $(BUILD)/lint/,$(addsuffix .txt,$(ENGINE_TOPS))); \
	if [ $$first -ne 0 ] || [ $$second -ne 0 ] || [ $$engine -ne 0 ]; then \
	  echo "lint: FAILED"; exit 1; fi; \
	echo "lint: passed"

# Allowed input-to-output paths of the units of the product. The units of
# the opened ones are checked as well, and chains are followed through them.
BOUNDARY_TABLE := syn/boundary_paths.tsv
BOUNDARY_OPENED := dr_path dr_cfr dr_rx_path dr_adapt

elab:
	@test -f $(PRODUCT_F) || { echo "elab: missing $(PRODUCT_F)"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@bash syn/elab.sh $(PRODUCT_TOP) $(BUILD)/elab/product $(PRODUCT_F) $(PATH_TOP) \
	  $(RX_PATH_TOP) >$(BUILD)/elab/product.txt 2>&1 & first=$$!; \
	bash syn/elab.sh $(PATH_TOP) $(BUILD)/elab/path $(PRODUCT_F) \
	  >$(BUILD)/elab/path.txt 2>&1; second=$$?; \
	bash syn/elab.sh $(RX_PATH_TOP) $(BUILD)/elab/rx_path $(PRODUCT_F) \
	  >$(BUILD)/elab/rx_path.txt 2>&1 || second=1; \
	wait $$first; first=$$?; \
	engine=0; for top in $(ENGINE_TOPS); do \
	  bash syn/elab.sh $$top $(BUILD)/elab/$$top $(ENGINE_F) \
	    >$(BUILD)/elab/$$top.txt 2>&1 || engine=1; \
	done; \
	bash syn/boundary.sh $(PRODUCT_TOP) $(BUILD)/elab/boundary $(PRODUCT_F) \
	  $(BOUNDARY_TABLE) $(BOUNDARY_OPENED) >$(BUILD)/elab/boundary.txt 2>&1; boundary=$$?; \
	cat $(BUILD)/elab/product.txt $(BUILD)/elab/path.txt $(BUILD)/elab/rx_path.txt \
	  $(addprefix $(BUILD)/elab/,$(addsuffix .txt,$(ENGINE_TOPS))) $(BUILD)/elab/boundary.txt; \
	if [ $$first -ne 0 ] || [ $$second -ne 0 ] || [ $$engine -ne 0 ] || \
	  [ $$boundary -ne 0 ]; then echo "elab: FAILED"; exit 1; fi; \
	echo "elab: passed"

formal:
	@bash scripts/formal.sh $(BUILD)/formal

# The limit applies to the actuator. The receive path is counted beside it,
# and another MULT_TOP on its own, without a limit.
MULT_TOP ?= dr_dpd_act

mults:
ifeq ($(MULT_TOP),dr_dpd_act)
	@mkdir -p $(BUILD)/mults
	@bash syn/mults.sh $(BUILD)/mults/$(RX_PATH_TOP) $(RX_PATH_TOP) 0 $(RX_PATH_F) \
	  >$(BUILD)/mults/rx_path.txt 2>&1 & receive=$$!; \
	bash syn/mults.sh $(BUILD)/mults dr_dpd_act $(MULT_LIMIT) rtl/common/common.f \
	  rtl/dpd/dr_dpd_act.f; actuator=$$?; \
	wait $$receive; receive=$$?; \
	cat $(BUILD)/mults/rx_path.txt; \
	[ $$actuator -eq 0 ] && [ $$receive -eq 0 ]
else
	@bash syn/mults.sh $(BUILD)/mults/$(MULT_TOP) $(MULT_TOP) 0 $(PRODUCT_F)
endif

# Synthesis and layout in the OpenROAD flow, outside CI

SYNTH_TOP ?= $(PRODUCT_TOP)
PNR_TOP ?= $(PATH_TOP)
FLOW_F ?= $(PRODUCT_F)
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  DR_ROOT=$(CURDIR) DR_FILE_LIST=$(FLOW_F)

.PHONY: synth pnr synth-units

# Units of the path and the shared blocks, one flow synthesis each
SYNTH_UNITS ?= dr_txout dr_tdd dr_regs dr_dpd_arb dr_clip dr_cfr_pulse dr_cfr_table \
  dr_cfr_stage dr_duc_nco dr_duc_feed dr_duc_x3 dr_duc_halfband dr_duc dr_dpd_act

synth:
	@test -d $(FLOW_HOME) || { echo "synth: no flow at $(FLOW_HOME)"; exit 1; }
	$(ORFS) DR_TOP=$(SYNTH_TOP) WORK_HOME=$(abspath $(BUILD)/orfs/$(SYNTH_TOP)) synth
	$(ORFS) DR_TOP=$(SYNTH_TOP) WORK_HOME=$(abspath $(BUILD)/orfs/$(SYNTH_TOP)) run \
	  RUN_SCRIPT=$(CURDIR)/syn/synth_timing.tcl RUN_LOG_NAME_STEM=1_4_timing
	@bash syn/check_flow.sh synth $(abspath $(BUILD)/orfs/$(SYNTH_TOP)) $(SYNTH_TOP)

pnr:
	@test -d $(FLOW_HOME) || { echo "pnr: no flow at $(FLOW_HOME)"; exit 1; }
	$(ORFS) DR_TOP=$(PNR_TOP) WORK_HOME=$(abspath $(BUILD)/pnr/$(PNR_TOP)) finish
	$(ORFS) DR_TOP=$(PNR_TOP) WORK_HOME=$(abspath $(BUILD)/pnr/$(PNR_TOP)) run \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=6_summary
	@bash syn/check_flow.sh pnr $(abspath $(BUILD)/pnr/$(PNR_TOP)) $(PNR_TOP)

synth-units:
	@BUILD=$(BUILD) bash syn/synth_units.sh $(SYNTH_UNITS)

# The listed paths of the boundary table, timed from flop to flop through the
# linked netlists of make synth of their units and the units around them.
# JOINT_TOP may also name an opened unit, for the paths of its own units.
JOINT_TOP ?= $(PRODUCT_TOP)
JOINT_DIR = $(abspath $(BUILD)/joint)

.PHONY: joint-timing

joint-timing:
	@test -d $(FLOW_HOME) || { echo "joint-timing: no flow at $(FLOW_HOME)"; exit 1; }
	@bash syn/joint.sh $(JOINT_TOP) $(JOINT_DIR) $(PRODUCT_F) $(BOUNDARY_TABLE) $(BUILD)
	DR_JOINT_DIR=$(JOINT_DIR) $(ORFS) DR_TOP=dr_joint WORK_HOME=$(JOINT_DIR)/orfs run \
	  RUN_SCRIPT=$(CURDIR)/syn/joint_timing.tcl RUN_LOG_NAME_STEM=joint_timing
	@$(PYTHON) syn/joint.py check $(JOINT_DIR)/chains.tsv $(JOINT_DIR)/joint_timing.txt

# Gate-level run of dr_txout from X, on the synthesized netlist or, with
# GLS_NETLIST=routed, on the netlist of its layout

GLS_NETLIST ?= synth
GLS_SYNTH_V = $(BUILD)/orfs/dr_txout/results/asap7/darter_dr_txout/base/1_2_yosys.v
GLS_ROUTED_V = $(BUILD)/pnr/dr_txout/results/asap7/darter_dr_txout/base/6_final.v

.PHONY: gls

gls:
ifeq ($(GLS_NETLIST),routed)
	@test -f $(GLS_ROUTED_V) || { echo "gls: no $(GLS_ROUTED_V), run make pnr PNR_TOP=dr_txout"; exit 1; }
	@bash dv/gls/run.sh $(BUILD)/gls/routed $(GLS_ROUTED_V)
else
	@test -f $(GLS_SYNTH_V) || $(MAKE) --no-print-directory synth SYNTH_TOP=dr_txout
	@bash dv/gls/run.sh $(BUILD)/gls/synth $(GLS_SYNTH_V)
endif

# Cell area and pre-layout setup timing of one unit, outside CI

AREA_TOP ?= dr_cfr

.PHONY: area

area:
	@bash syn/area.sh $(AREA_TOP) $(BUILD)/area/$(AREA_TOP) $(PRODUCT_F)

# Line and branch coverage of rtl/, the cover points of the test plan and the
# covergroup bins.
# The tests run again in an instrumented build folder of their own, and the
# target fails when that make test fails or the coverage falls short.

# Tests that simulate nothing leave no coverage data and are left out.
COVERAGE_TESTS ?= $(filter-out $(DR_NO_COVERAGE_TESTS),$(TESTS) $(SLOW_TESTS))

.PHONY: coverage

coverage:
	@rm -rf $(COVERAGE_BUILD)/coverage
	@mkdir -p $(COVERAGE_BUILD)/coverage
	@$(MAKE) --no-print-directory BUILD=$(COVERAGE_BUILD) COVERAGE=1 TESTS="$(COVERAGE_TESTS)" \
	  test; tests=$$?; \
	$(PYTHON) scripts/coverage.py $(COVERAGE_BUILD) dv/coverage/exclusions.tsv \
	  dv/coverage/bin_exclusions.tsv $(COVERAGE_TESTS); judged=$$?; \
	if [ $$tests -ne 0 ]; then echo "coverage: FAILED, make test failed in $(COVERAGE_BUILD)"; fi; \
	[ $$tests -eq 0 ] && [ $$judged -eq 0 ]

# One-line RTL faults, the rows of units marked for CI

.PHONY: mutants

mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --ci-only
