# dr_cfr unit tests against the CFR classes of dv/model, one binary for all scenarios
CFR_DIR := dv/unit/cfr
CFR_RTL := $(shell cat rtl/common/common.f rtl/sim/sim.f rtl/cfr/dr_cfr.f 2>/dev/null)
CFR_MODEL := $(wildcard dv/model/*.sv dv/model/*.svh)
CFR_SCENARIOS := random burst windows edges stages restart quick_restarts reset
CFR_BENCH := $(BUILD)/cfr_bench/Vtb_cfr

TESTS += $(addprefix cfr_,$(CFR_SCENARIOS))

CFR_FLAGS = --top-module tb_cfr -Idv/model $(CFR_RTL) dv/model/dr_model_pkg.sv $(CFR_DIR)/tb_cfr.sv
DR_TB_BINARIES += $(CFR_BENCH)
$(call dr_binary_of,$(addprefix cfr_,$(CFR_SCENARIOS)),$(CFR_BENCH))

$(CFR_BENCH): $(CFR_RTL) $(CFR_DIR)/tb_cfr.sv $(CFR_MODEL)
	$(call dr_link,$(CFR_FLAGS))

.PHONY: $(addprefix test-cfr_,$(CFR_SCENARIOS))
$(addprefix test-cfr_,$(CFR_SCENARIOS)): test-cfr_%:
	@mkdir -p $(BUILD)/cfr_$*
	$(call dr_binary,$(CFR_BENCH))
	cd $(BUILD)/cfr_$* && $(abspath $(CFR_BENCH)) $(VL_RUN_FLAGS) +scenario=$* \
	  +CFR_PROTO=$(abspath doc/interface/cfr_proto.rst)
