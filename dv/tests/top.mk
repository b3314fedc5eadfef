# Top-level tests on tb_top
#
# A test group builds one tb_top binary per path count and runs each of its
# tests in that binary with +TEST=<name>.

DR_TB_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*.svh dv/tb/*.sv dv/tb/*.svh) \
  $(DR_COVER_SOURCES)
DR_TB_FLAGS = --timescale 1ps/1ps --top-module tb_top -Idv/tb \
  -f rtl/dr_dfe.f -f rtl/sim/sim.f -f dv/tb/tb.f $(DR_COVER_SOURCES)

# $(call dr_tb_binary,BUILD_NAME,PATHS,EXTRA_FLAGS,EXTRA_SOURCES)
# EXTRA_FLAGS holds the group's define and file lists, EXTRA_SOURCES its files
define dr_tb_binary
DR_TB_BINARIES += $(BUILD)/tb/$(1)/Vtb_top
$(BUILD)/tb/$(1)/Vtb_top: $(DR_TB_SOURCES) $(4)
	$$(call dr_link,$(DR_TB_FLAGS) -GPATHS=$(2) $(3) dv/tb/tb_top.sv)
endef

# $(call dr_tb_test,TARGET_NAME,TEST_CLASS_NAME,BUILD_NAME,PLUSARGS)
define dr_tb_test
DR_BINARY_$(1) := $(BUILD)/tb/$(3)/Vtb_top
.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(BUILD)/$(1)
	$$(call dr_binary,$(BUILD)/tb/$(3)/Vtb_top)
	cd $(BUILD)/$(1) && $(abspath $(BUILD))/tb/$(3)/Vtb_top +TEST=$(2) $(VL_RUN_FLAGS) $(4)
endef

# Register, commit and reset tests, measurement runs and model checks share
# one binary per path count
DR_TOP_SOURCES := $(wildcard dv/tests/regs/*.sv dv/tests/regs/*.svh dv/tests/metrics/*.sv \
  dv/tests/metrics/*.svh)
DR_TOP_FLAGS = +define+DR_TESTS_REGS +define+DR_TESTS_METRICS -Idv/tests/regs -Idv/tests/metrics \
  dv/tests/regs/dr_counter_preset.sv dv/tests/regs/dr_regs_tests_pkg.sv \
  dv/tests/metrics/dr_metrics_tests_pkg.sv
DR_CFR_DIR = $(BUILD)/tb/cfr

$(eval $(call dr_tb_binary,top_p2,2,$(DR_TOP_FLAGS),$(DR_TOP_SOURCES)))
$(eval $(call dr_tb_binary,top_p8,8,$(DR_TOP_FLAGS),$(DR_TOP_SOURCES)))

DR_REGS_TESTS := regs_access regs_back_to_back regs_reset regs_commit regs_irq regs_counters \
  regs_protect regs_shadow regs_strobes regs_engine regs_saturation
TESTS += $(DR_REGS_TESTS) regs_access_p8 tb_models
$(foreach name,$(DR_REGS_TESTS),$(eval $(call dr_tb_test,$(name),$(name),top_p2)))
$(eval $(call dr_tb_test,regs_access_p8,regs_access,top_p8))

# Amplifier and receiver models against NumPy, the single-band ones and the
# dual-band amplifier, whose check must also reject its own altered records
$(call dr_binary_of,tb_models,$(BUILD)/tb/top_p2/Vtb_top)

.PHONY: test-tb_models
test-tb_models:
	@mkdir -p $(BUILD)/tb_models
	$(call dr_binary,$(BUILD)/tb/top_p2/Vtb_top)
	cd $(BUILD)/tb_models && $(abspath $(BUILD))/tb/top_p2/Vtb_top +TEST=tb_models +MODEL_DIR=. \
	  $(VL_RUN_FLAGS)
	$(PYTHON) dv/py/models.py $(BUILD)/tb_models
	cd $(BUILD)/tb_models && $(abspath $(BUILD))/tb/top_p2/Vtb_top +TEST=tb_models_dual \
	  +MODEL_DIR=. $(VL_RUN_FLAGS) | tee dual_sim.log; \
	  grep -qx PASS dual_sim.log || { echo "tb_models_dual did not pass"; echo FAIL; exit 1; }
	$(PYTHON) dv/py/dual.py models $(BUILD)/tb_models

# PAPR, EVM and ACLR with CFR on, over the symbol seeds in CFR_SEEDS of each
# numerology in CFR_NUMEROLOGIES. Each run carries two draws, one per path of
# the transmit build, whose scoreboard checks every DAC sample.
# cfr-metrics fails only when a figure cannot be computed and prints each
# draw against the targets, and the test cfr_targets also fails when a
# target is missed on any draw.
CFR_NUMEROLOGIES ?= 15 30
CFR_SEEDS ?= 1 2 3 4 5 6
DR_CFR_DRAWS = $(foreach n,$(CFR_NUMEROLOGIES),$(foreach s,$(CFR_SEEDS), \
  $(DR_CFR_DIR)/$(n)k_seed$(s)))

# $(call dr_cfr_run,NUMEROLOGY,SEED_PATH0[,SEED_PATH1])
define dr_cfr_run
	set -e; $(foreach s,$(2) $(3),$(PYTHON) dv/py/cfr.py generate $(DR_CFR_DIR)/$(1)k_seed$(s) \
	  --numerology $(1) --seed $(s);)
	cd $(DR_CFR_DIR) && $(abspath $(BUILD))/tb/tx_p2/Vtb_top +TEST=cfr_metrics \
	  +CFR_DIR=$(1)k_seed$(2) $(if $(3),+CFR_DIR1=$(1)k_seed$(3)) $(VL_RUN_FLAGS) $(DR_TX_PLUSARGS) \
	  | tee $(1)k_seed$(2)/sim.log; \
	  grep -qx PASS $(1)k_seed$(2)/sim.log || { echo "cfr_metrics did not pass"; echo FAIL; exit 1; }

endef

# Seeds go two to a run, path 0 and path 1
dr_cfr_pairs = $(if $(word 2,$(1)),$(word 1,$(1))-$(word 2,$(1)) \
  $(call dr_cfr_pairs,$(wordlist 3,$(words $(1)),$(1))),$(1))

$(call dr_binary_of,cfr_targets,$(BUILD)/tb/tx_p2/Vtb_top)

.PHONY: cfr-metrics test-cfr_targets
cfr-metrics test-cfr_targets:
	rm -rf $(DR_CFR_DIR)
	@mkdir -p $(DR_CFR_DIR)
	$(PYTHON) dv/py/cfr.py selfcheck
	$(call dr_binary,$(BUILD)/tb/tx_p2/Vtb_top)
	$(foreach n,$(CFR_NUMEROLOGIES),$(foreach pair,$(call dr_cfr_pairs,$(CFR_SEEDS)),$(call \
	  dr_cfr_run,$(n),$(word 1,$(subst -, ,$(pair))),$(word 2,$(subst -, ,$(pair))))))
	$(PYTHON) dv/py/cfr.py measure $(DR_CFR_DRAWS) $(if $(filter test-cfr_targets,$@),--strict)
TESTS += cfr_targets
