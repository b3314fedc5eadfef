# dr_cap unit tests against the transaction-level model, one binary for all scenarios
CAP_DIR := dv/unit/cap
CAP_RTL := $(shell cat rtl/common/common.f rtl/sim/sim.f rtl/adapt/dr_cap.f 2>/dev/null)
CAP_MODEL := $(wildcard dv/model/*.sv dv/model/*.svh)
CAP_SCENARIOS := trigger rejects power reads reset reset_write timeout random
CAP_BENCH := $(BUILD)/cap_bench/Vtb_cap

TESTS += $(addprefix cap_,$(CAP_SCENARIOS))

$(CAP_BENCH): $(CAP_RTL) $(CAP_DIR)/tb_cap.sv $(CAP_MODEL) dv/unit/common/tb_unit_pkg.sv
	@mkdir -p $(BUILD)/cap_bench
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_cap -Mdir $(BUILD)/cap_bench -o Vtb_cap \
	  -Idv/model $(CAP_RTL) dv/model/dr_model_pkg.sv dv/unit/common/tb_unit_pkg.sv \
	  $(CAP_DIR)/tb_cap.sv >$(BUILD)/cap_bench/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/cap_bench/build.log; exit 1; }
	@touch $@

# The scenarios share one binary, built under a lock as for the gain-control bench
.PHONY: $(addprefix test-cap_,$(CAP_SCENARIOS))
$(addprefix test-cap_,$(CAP_SCENARIOS)): test-cap_%:
	@mkdir -p $(BUILD)/cap_$*
	flock $(BUILD)/cap_bench.lock $(MAKE) --no-print-directory $(CAP_BENCH)
	cd $(BUILD)/cap_$* && $(abspath $(CAP_BENCH)) $(VL_RUN_FLAGS) +TEST=$*
