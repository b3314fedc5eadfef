# dr_duc unit tests against the transaction-level model
DUC_DIR := dv/unit/duc
DUC_RTL := $(shell cat rtl/common/common.f rtl/duc/dr_duc.f 2>/dev/null)
DUC_BIN := $(BUILD)/duc_tb/obj/tb_duc
DUC_TESTS := duc_rates duc_control duc_underflow duc_spectrum

TESTS += $(DUC_TESTS)

$(DUC_BIN): $(DUC_RTL) $(wildcard dv/model/*.sv dv/model/*.svh) $(DUC_DIR)/tb_duc.sv
	@mkdir -p $(BUILD)/duc_tb
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_duc -Mdir $(BUILD)/duc_tb/obj -o tb_duc \
	  -Idv/model $(DUC_RTL) dv/model/dr_model_pkg.sv $(DUC_DIR)/tb_duc.sv

# The tests share one build. make test runs them as separate makes, so the
# build is serialized with a lock and the later ones find it up to date.
.PHONY: duc-build $(addprefix test-,$(DUC_TESTS))
duc-build:
	@mkdir -p $(BUILD)/duc_tb
	flock $(BUILD)/duc_tb/build.lock $(MAKE) --no-print-directory $(DUC_BIN)

test-duc_rates test-duc_control test-duc_underflow: test-duc_%: duc-build
	@mkdir -p $(BUILD)/duc_$*
	$(DUC_BIN) $(VL_RUN_FLAGS) +TEST=$*

test-duc_spectrum: duc-build
	@mkdir -p $(BUILD)/duc_spectrum
	$(DUC_BIN) $(VL_RUN_FLAGS) +TEST=spectrum +dump=$(BUILD)/duc_spectrum/samples.txt
	$(PYTHON) $(DUC_DIR)/spectrum.py $(BUILD)/duc_spectrum/samples.txt
