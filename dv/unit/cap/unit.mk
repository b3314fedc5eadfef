# dr_cap unit tests against the transaction-level model, one binary for all scenarios
CAP_DIR := dv/unit/cap
CAP_RTL := $(shell cat rtl/common/common.f rtl/sim/sim.f rtl/adapt/dr_cap.f 2>/dev/null)
CAP_MODEL := $(wildcard dv/model/*.sv dv/model/*.svh)
CAP_SCENARIOS := trigger rejects power reads reset reset_write timeout random
CAP_BENCH := $(BUILD)/cap_bench/Vtb_cap

TESTS += $(addprefix cap_,$(CAP_SCENARIOS))

CAP_FLAGS = --top-module tb_cap -Idv/model $(CAP_RTL) dv/model/dr_model_pkg.sv \
  dv/unit/common/tb_unit_pkg.sv $(CAP_DIR)/tb_cap.sv
DR_TB_BINARIES += $(CAP_BENCH)
$(call dr_binary_of,$(addprefix cap_,$(CAP_SCENARIOS)),$(CAP_BENCH))

$(CAP_BENCH): $(CAP_RTL) $(CAP_DIR)/tb_cap.sv $(CAP_MODEL) dv/unit/common/tb_unit_pkg.sv
	$(call dr_link,$(CAP_FLAGS))

.PHONY: $(addprefix test-cap_,$(CAP_SCENARIOS))
$(addprefix test-cap_,$(CAP_SCENARIOS)): test-cap_%:
	@mkdir -p $(BUILD)/cap_$*
	$(call dr_binary,$(CAP_BENCH))
	cd $(BUILD)/cap_$* && $(abspath $(CAP_BENCH)) $(VL_RUN_FLAGS) +TEST=$*
