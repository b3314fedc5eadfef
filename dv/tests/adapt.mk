# Adaptation engine tests at the top level, on two-path and eight-path builds
#
# Make reads this fragment before top.mk, so the binary rule is written out
# here instead of calling dr_tb_binary, whose sources are not known yet.

DR_ADAPT_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*.svh dv/tb/*.sv dv/tb/*.svh \
  dv/model/*.sv dv/model/*.svh dv/tests/tx/*.sv dv/tests/tx/*.svh dv/tests/adapt/*.sv \
  dv/tests/adapt/*.svh) $(DR_COVER_SOURCES)
DR_ADAPT_FLAGS = +define+DR_TESTS_ADAPT -Idv/model -Idv/tests/tx -Idv/tests/adapt \
  dv/model/dr_model_pkg.sv dv/tests/tx/dr_tx_tests_pkg.sv dv/tests/adapt/dr_dpd_port_monitor.sv \
  dv/tests/adapt/dr_adapt_change_probe.sv \
  dv/tests/adapt/dr_adapt_tests_pkg.sv
DR_ADAPT_PLUSARGS = +CFR_PROTO=$(abspath doc/interface/cfr_proto.rst) +ADAPT_DIR=.

# One binary for two paths and one for eight
DR_ADAPT_BIN = $(BUILD)/tb/adapt_p2/Vtb_top
DR_ADAPT8_BIN = $(BUILD)/tb/adapt_p8/Vtb_top
DR_TB_BINARIES += $(DR_ADAPT_BIN) $(DR_ADAPT8_BIN)

$(BUILD)/tb/adapt_p%/Vtb_top: $(DR_ADAPT_SOURCES)
	$(call dr_link,$(DR_TB_FLAGS) -GPATHS=$* $(DR_ADAPT_FLAGS) dv/tb/tb_top.sv)

# $(call dr_adapt_run,FOLDER,TEST[,PATHS[,REDIRECT]]) builds under the lock,
# writes the carrier stimulus into the folder and runs the test there, with
# REDIRECT after the command. PATHS is 2 when it is left out. The engine
# tests (adapt_*) draw their 30 kHz carrier symbols from SEED as well, as
# symbol seed SEED of the CFR measurement.
dr_adapt_seed = $(if $(filter adapt_%,$(1)),--seed $(SEED))

define dr_adapt_run
	@mkdir -p $(1)
	$(call dr_binary,$(BUILD)/tb/adapt_p$(or $(3),2)/Vtb_top)
	$(PYTHON) dv/py/cfr.py generate $(1) $(call dr_adapt_seed,$(2))
	cd $(1) && $(abspath $(BUILD))/tb/adapt_p$(or $(3),2)/Vtb_top +TEST=$(2) $(VL_RUN_FLAGS) \
	  $(DR_ADAPT_PLUSARGS) $(4)
endef

# $(call dr_adapt_test,TEST[,PATHS])
define dr_adapt_test
DR_BINARY_$(1) := $(BUILD)/tb/adapt_p$(or $(2),2)/Vtb_top
.PHONY: test-$(1)
test-$(1):
	$$(call dr_adapt_run,$(BUILD)/$(1),$(1),$(2))
endef

DR_ADAPT_TESTS := adapt_port_loads adapt_overrange adapt_low_drive adapt_long \
  adapt_pending adapt_empty_symbol adapt_ref_gain tx_dpd_immediate_swap
TESTS += $(DR_ADAPT_TESTS)
$(foreach name,$(DR_ADAPT_TESTS),$(eval $(call dr_adapt_test,$(name))))

# Closed loop on path 0, failing when a target is missed
.PHONY: test-adapt_closed_loop
test-adapt_closed_loop:
	$(call dr_adapt_run,$(BUILD)/adapt_closed_loop,adapt_closed_loop)
	$(PYTHON) dv/py/adapt.py measure $(BUILD)/adapt_closed_loop --strict
TESTS += adapt_closed_loop
$(call dr_binary_of,adapt_closed_loop,$(DR_ADAPT_BIN))

# The same closed loop on every seed of ADAPT_SEEDS, JOBS at a time.
# adapt-metrics prints one line per seed and the worst of each figure
# against its target. It fails when a figure cannot be computed or a
# simulation fails its own checks, never on a missed target.
ADAPT_SEEDS ?= 1 2 3 4 5
DR_SEEDS_DIR = $(BUILD)/adapt_metrics_seeds
.PHONY: adapt-metrics
adapt-metrics:
	-$(MAKE) --no-print-directory -k -j $(JOBS) $(ADAPT_SEEDS:%=adapt-metrics-seed-%)
	$(PYTHON) dv/py/adapt.py seeds $(DR_SEEDS_DIR) --seeds $(ADAPT_SEEDS)

adapt-metrics-seed-%: override SEED = $*
adapt-metrics-seed-%:
	rm -f $(DR_SEEDS_DIR)/seed$*/loop.txt $(DR_SEEDS_DIR)/seed$*/pa_set*.txt \
	  $(DR_SEEDS_DIR)/seed$*/ref_set*.txt $(DR_SEEDS_DIR)/seed$*/sim.log
	$(call dr_adapt_run,$(DR_SEEDS_DIR)/seed$*,adapt_closed_loop,2,>sim.log 2>&1)

# The loop's update against numpy.linalg.lstsq, and the NMSE after a drift
.PHONY: test-adapt_lstsq test-adapt_drift
test-adapt_lstsq:
	$(call dr_adapt_run,$(BUILD)/adapt_lstsq,adapt_lstsq)
	$(PYTHON) dv/py/adapt.py lstsq $(BUILD)/adapt_lstsq

test-adapt_drift:
	$(call dr_adapt_run,$(BUILD)/adapt_drift,adapt_drift)
	$(PYTHON) dv/py/adapt.py nmse $(BUILD)/adapt_drift --tag after
TESTS += adapt_lstsq adapt_drift
$(call dr_binary_of,adapt_lstsq adapt_drift,$(DR_ADAPT_BIN))

# The full-size loop runs take longer than the default limit
$(RESULTS)/adapt_closed_loop.result: TEST_TIMEOUT = 1800
$(RESULTS)/adapt_lstsq.result $(RESULTS)/adapt_long.result $(RESULTS)/adapt_drift.result: \
  TEST_TIMEOUT = 1800

# Closed loop on every path of the eight-path build, one amplifier per path.
# adapt-metrics-8 prints the figures of every path and fails only when one
# cannot be computed. Dumps of an earlier run are removed first, so that the
# measurement never reads them.
.PHONY: test-adapt_eight adapt-metrics-8
test-adapt_eight:
	rm -f $(BUILD)/adapt_eight/loop.txt $(BUILD)/adapt_eight/pa_p*.txt $(BUILD)/adapt_eight/ref_p*.txt
	$(call dr_adapt_run,$(BUILD)/adapt_eight,adapt_eight,8)
	$(PYTHON) dv/py/adapt.py eight $(BUILD)/adapt_eight --strict

adapt-metrics-8:
	rm -f $(BUILD)/adapt_metrics_8/loop.txt $(BUILD)/adapt_metrics_8/pa_p*.txt \
	  $(BUILD)/adapt_metrics_8/ref_p*.txt
	$(call dr_adapt_run,$(BUILD)/adapt_metrics_8,adapt_eight,8)
	$(PYTHON) dv/py/adapt.py eight $(BUILD)/adapt_metrics_8
SLOW_TESTS += adapt_eight
$(call dr_binary_of,adapt_eight,$(DR_ADAPT8_BIN))
$(RESULTS)/adapt_eight.result: TEST_TIMEOUT = 5400

# The same test at full size (+ADAPT_FULL), outside CI. It runs for several
# hours, so the binary is copied into the run folder first, and a rebuild
# meanwhile cannot replace it under the running simulation.
DR_ADAPT8_FULL_DIR = $(BUILD)/adapt_metrics_8_full
.PHONY: adapt-metrics-8-full
adapt-metrics-8-full:
	rm -f $(DR_ADAPT8_FULL_DIR)/loop.txt $(DR_ADAPT8_FULL_DIR)/pa_p*.txt \
	  $(DR_ADAPT8_FULL_DIR)/ref_p*.txt
	@mkdir -p $(DR_ADAPT8_FULL_DIR)
	$(call dr_binary,$(DR_ADAPT8_BIN))
	cp $(DR_ADAPT8_BIN) $(DR_ADAPT8_FULL_DIR)/Vtb_top
	$(PYTHON) dv/py/cfr.py generate $(DR_ADAPT8_FULL_DIR) --seed $(SEED)
	cd $(DR_ADAPT8_FULL_DIR) && ./Vtb_top +TEST=adapt_eight +ADAPT_FULL $(VL_RUN_FLAGS) \
	  $(DR_ADAPT_PLUSARGS)
	$(PYTHON) dv/py/adapt.py eight $(DR_ADAPT8_FULL_DIR)
# Gain steps, TDD on-edges after a loop commit and the power floor, on eight paths
DR_ADAPT8_TESTS := adapt_gain_step adapt_tdd_commit adapt_floor_p8
SLOW_TESTS += $(DR_ADAPT8_TESTS)
$(foreach name,$(DR_ADAPT8_TESTS),$(eval $(call dr_adapt_test,$(name),8)))
# The eight-path build runs a few hundred cycles a second, and fewer on a loaded machine
$(DR_ADAPT8_TESTS:%=$(RESULTS)/%.result): TEST_TIMEOUT = 3600

# PA protection and loop events on eight paths
DR_PROTECT8_TESTS := adapt_protect_other adapt_protect_captured adapt_events
TESTS += adapt_protect_captured adapt_events
SLOW_TESTS += adapt_protect_other
$(foreach name,$(DR_PROTECT8_TESTS),$(eval $(call dr_adapt_test,$(name),8)))
$(addprefix $(RESULTS)/,$(addsuffix .result,$(DR_PROTECT8_TESTS))): TEST_TIMEOUT = 3600

# Loop rules on two paths: visit order and obs_select_valid, the identity
# flag after a rollback, and captures while a G_ref rescale is pending
DR_RULES_TESTS := adapt_visit_order adapt_identity_rollback adapt_rescale_capture
TESTS += $(DR_RULES_TESTS)
$(foreach name,$(DR_RULES_TESTS),$(eval $(call dr_adapt_test,$(name))))

# Capture-buffer reads against the loop phases
TESTS += adapt_capture_read
$(eval $(call dr_adapt_test,adapt_capture_read))

# Software actuator accesses against the loop's lock, and loads abandoned
# on a pending bank with the drain that holds the lock
TESTS += adapt_sw_lock adapt_lock_drain
$(eval $(call dr_adapt_test,adapt_sw_lock))
$(eval $(call dr_adapt_test,adapt_lock_drain))

# The loop or path enable cleared during an identity load, and a path muted
# by TX_GAIN while the loop runs
TESTS += adapt_enable_load adapt_mute_ref_gain
$(eval $(call dr_adapt_test,adapt_enable_load))
$(eval $(call dr_adapt_test,adapt_mute_ref_gain))

# Capture rejects, rollbacks, identity reloads and failed solves on every
# path of eight, and protection trips against the loop phases on two paths
DR_PATH8_TESTS := adapt_path_rejects adapt_path_reload
SLOW_TESTS += $(DR_PATH8_TESTS)
TESTS += adapt_protect_phases
$(foreach name,$(DR_PATH8_TESTS),$(eval $(call dr_adapt_test,$(name),8)))
$(eval $(call dr_adapt_test,adapt_protect_phases))
$(DR_PATH8_TESTS:%=$(RESULTS)/%.result): TEST_TIMEOUT = 1800

# Eight-path runs take 10 to 50 minutes each, so make test starts them first
DR_LONG_TESTS += adapt_eight $(DR_PROTECT8_TESTS) $(DR_ADAPT8_TESTS) $(DR_PATH8_TESTS) adapt_closed_loop \
  adapt_lstsq adapt_long adapt_drift

# A structure change while the loop runs, and the first update with the new
# structure against numpy.linalg.lstsq on its capture
.PHONY: test-adapt_structure
test-adapt_structure:
	rm -f $(BUILD)/adapt_structure/lstsq.txt
	$(call dr_adapt_run,$(BUILD)/adapt_structure,adapt_structure)
	$(PYTHON) dv/py/adapt.py lstsq $(BUILD)/adapt_structure
TESTS += adapt_structure
$(call dr_binary_of,adapt_structure,$(DR_ADAPT_BIN))
DR_LONG_TESTS += adapt_structure
$(RESULTS)/adapt_structure.result: TEST_TIMEOUT = 1800
# Clamped capture length and orders past 32 coefficients. The solver probe
# logs into the test package, so it is compiled after it.
DR_ADAPT_FLAGS += dv/tests/adapt/dr_adapt_solve_probe.sv
TESTS += adapt_engine_clamp
$(eval $(call dr_adapt_test,adapt_engine_clamp))
