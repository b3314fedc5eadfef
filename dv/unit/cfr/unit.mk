# dr_cfr unit tests against the CFR classes of dv/model, one binary for all scenarios
CFR_DIR := dv/unit/cfr
CFR_RTL := $(shell cat rtl/common/common.f rtl/sim/sim.f rtl/cfr/dr_cfr.f 2>/dev/null)
CFR_MODEL := $(wildcard dv/model/*.sv dv/model/*.svh)
CFR_SCENARIOS := random burst windows edges stages restart reset
CFR_BENCH := $(BUILD)/cfr_bench/Vtb_cfr

TESTS += $(addprefix cfr_,$(CFR_SCENARIOS))

$(CFR_BENCH): $(CFR_RTL) $(CFR_DIR)/tb_cfr.sv $(CFR_MODEL)
	@mkdir -p $(BUILD)/cfr_bench
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_cfr -Mdir $(BUILD)/cfr_bench -o Vtb_cfr \
	  -Idv/model $(CFR_RTL) dv/model/dr_model_pkg.sv $(CFR_DIR)/tb_cfr.sv \
	  >$(BUILD)/cfr_bench/build.log 2>&1 || { tail -n 40 $(BUILD)/cfr_bench/build.log; exit 1; }

# The scenarios share one binary, and the lock keeps parallel test makes from
# building it at the same time
.PHONY: $(addprefix test-cfr_,$(CFR_SCENARIOS))
$(addprefix test-cfr_,$(CFR_SCENARIOS)): test-cfr_%:
	@mkdir -p $(BUILD)/cfr_$*
	flock $(BUILD)/cfr_bench.lock $(MAKE) --no-print-directory $(CFR_BENCH)
	cd $(BUILD)/cfr_$* && $(abspath $(CFR_BENCH)) $(VL_RUN_FLAGS) +scenario=$* \
	  +CFR_PROTO=$(abspath doc/interface/cfr_proto.rst)
