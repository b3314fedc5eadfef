# dr_ddc unit tests against the transaction-level model
DDC_DIR := dv/unit/ddc
DDC_RTL := $(shell cat rtl/common/common.f rtl/duc/dr_duc.f rtl/rx/dr_ddc.f 2>/dev/null)
DDC_BIN := $(BUILD)/ddc_tb/obj/tb_ddc
DDC_TESTS := ddc_random ddc_held ddc_reset ddc_clip

TESTS += $(DDC_TESTS)

$(DDC_BIN): $(DDC_RTL) $(wildcard dv/model/*.sv dv/model/*.svh) $(DDC_DIR)/tb_ddc.sv
	@mkdir -p $(BUILD)/ddc_tb
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_ddc -Mdir $(BUILD)/ddc_tb/obj -o tb_ddc \
	  -Idv/model $(DDC_RTL) dv/model/dr_model_pkg.sv $(DDC_DIR)/tb_ddc.sv

# The tests share one build, serialized with a lock as in the DUC bench
.PHONY: ddc-build $(addprefix test-,$(DDC_TESTS))
ddc-build:
	@mkdir -p $(BUILD)/ddc_tb
	flock $(BUILD)/ddc_tb/build.lock $(MAKE) --no-print-directory $(DDC_BIN)

$(addprefix test-,$(DDC_TESTS)): test-ddc_%: ddc-build
	@mkdir -p $(BUILD)/ddc_$*
	$(DDC_BIN) $(VL_RUN_FLAGS) +TEST=$*
