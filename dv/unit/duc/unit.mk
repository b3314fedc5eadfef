# dr_duc unit tests against the transaction-level model
DUC_DIR := dv/unit/duc
DUC_RTL := $(shell cat rtl/common/common.f rtl/duc/dr_duc.f 2>/dev/null)
DUC_BIN := $(BUILD)/duc_tb/obj/tb_duc
DUC_TESTS := duc_rates duc_control duc_underflow duc_spectrum

TESTS += $(DUC_TESTS)

DUC_FLAGS = --top-module tb_duc -Idv/model $(DUC_RTL) dv/model/dr_model_pkg.sv $(DUC_DIR)/tb_duc.sv
DR_TB_BINARIES += $(DUC_BIN)
$(call dr_binary_of,$(DUC_TESTS),$(DUC_BIN))

$(DUC_BIN): $(DUC_RTL) $(wildcard dv/model/*.sv dv/model/*.svh) $(DUC_DIR)/tb_duc.sv
	$(call dr_link,$(DUC_FLAGS))

.PHONY: $(addprefix test-,$(DUC_TESTS))
test-duc_rates test-duc_control test-duc_underflow: test-duc_%:
	@mkdir -p $(BUILD)/duc_$*
	$(call dr_binary,$(DUC_BIN))
	$(DUC_BIN) $(VL_RUN_FLAGS) +TEST=$*

test-duc_spectrum:
	@mkdir -p $(BUILD)/duc_spectrum
	$(call dr_binary,$(DUC_BIN))
	$(DUC_BIN) $(VL_RUN_FLAGS) +TEST=spectrum +dump=$(BUILD)/duc_spectrum/samples.txt
	$(PYTHON) $(DUC_DIR)/spectrum.py $(BUILD)/duc_spectrum/samples.txt
