# dr_ddc unit tests against the transaction-level model
DDC_DIR := dv/unit/ddc
DDC_RTL := $(shell cat rtl/common/common.f rtl/duc/dr_duc.f rtl/rx/dr_ddc.f 2>/dev/null)
DDC_BIN := $(BUILD)/ddc_tb/obj/tb_ddc
DDC_TESTS := ddc_random ddc_held ddc_reset ddc_clip

TESTS += $(DDC_TESTS)

DDC_FLAGS = --top-module tb_ddc -Idv/model $(DDC_RTL) dv/model/dr_model_pkg.sv $(DDC_DIR)/tb_ddc.sv
DR_TB_BINARIES += $(DDC_BIN)
$(call dr_binary_of,$(DDC_TESTS),$(DDC_BIN))

$(DDC_BIN): $(DDC_RTL) $(wildcard dv/model/*.sv dv/model/*.svh) $(DDC_DIR)/tb_ddc.sv
	$(call dr_link,$(DDC_FLAGS))

.PHONY: $(addprefix test-,$(DDC_TESTS))
$(addprefix test-,$(DDC_TESTS)): test-ddc_%:
	@mkdir -p $(BUILD)/ddc_$*
	$(call dr_binary,$(DDC_BIN))
	$(DDC_BIN) $(VL_RUN_FLAGS) +TEST=$*
