# dr_rx_agc unit tests against the transaction-level model, one binary for all scenarios
RX_AGC_DIR := dv/unit/rx_agc
RX_AGC_RTL := $(shell cat rtl/common/common.f rtl/rx/dr_rx_agc.f 2>/dev/null)
RX_AGC_MODEL := $(wildcard dv/model/*.sv dv/model/*.svh)
RX_AGC_COMMON := dv/unit/common/tb_agc_setting.svh
RX_AGC_SCENARIOS := tdd continuous manual drops overload random reset closing_hit full_queue
RX_AGC_BENCH := $(BUILD)/rx_agc_bench/Vtb_rx_agc

TESTS += $(addprefix rx_agc_,$(RX_AGC_SCENARIOS))

RX_AGC_FLAGS = --top-module tb_rx_agc -Idv/model -Idv/unit/common $(RX_AGC_RTL) \
  dv/model/dr_model_pkg.sv $(RX_AGC_DIR)/tb_rx_agc.sv
DR_TB_BINARIES += $(RX_AGC_BENCH)
$(call dr_binary_of,$(addprefix rx_agc_,$(RX_AGC_SCENARIOS)),$(RX_AGC_BENCH))

$(RX_AGC_BENCH): $(RX_AGC_RTL) $(RX_AGC_DIR)/tb_rx_agc.sv $(RX_AGC_MODEL) $(RX_AGC_COMMON)
	$(call dr_link,$(RX_AGC_FLAGS))

.PHONY: $(addprefix test-rx_agc_,$(RX_AGC_SCENARIOS))
$(addprefix test-rx_agc_,$(RX_AGC_SCENARIOS)): test-rx_agc_%:
	@mkdir -p $(BUILD)/rx_agc_$*
	$(call dr_binary,$(RX_AGC_BENCH))
	cd $(BUILD)/rx_agc_$* && $(abspath $(RX_AGC_BENCH)) $(VL_RUN_FLAGS) +TEST=$*

# Seeds that once failed the TDD scenario's reach checks, kept as cases of their own
RX_AGC_TDD_SEEDS := 8 13 14 17 34 42 43
RX_AGC_TDD_CASES := $(addprefix rx_agc_tdd_seed,$(RX_AGC_TDD_SEEDS))

TESTS += $(RX_AGC_TDD_CASES)
$(call dr_binary_of,$(RX_AGC_TDD_CASES),$(RX_AGC_BENCH))

.PHONY: $(addprefix test-,$(RX_AGC_TDD_CASES))
test-rx_agc_tdd_seed%: override SEED = $*
$(addprefix test-,$(RX_AGC_TDD_CASES)): test-rx_agc_tdd_seed%:
	@mkdir -p $(BUILD)/rx_agc_tdd_seed$*
	$(call dr_binary,$(RX_AGC_BENCH))
	cd $(BUILD)/rx_agc_tdd_seed$* && $(abspath $(RX_AGC_BENCH)) $(VL_RUN_FLAGS) +TEST=tdd
