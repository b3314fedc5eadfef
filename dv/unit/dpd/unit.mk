# dr_dpd_act and dr_txout unit tests, each against its own model
DPD_DIR := dv/unit/dpd
DPD_COMMON := $(shell cat rtl/common/common.f rtl/sim/sim.f 2>/dev/null)
DPD_RTL := $(DPD_COMMON) $(shell cat rtl/dpd/dr_dpd_act.f 2>/dev/null)
TXOUT_RTL := $(DPD_COMMON) $(shell cat rtl/txout/dr_txout.f 2>/dev/null)

TESTS += dpd_act txout_unit

.PHONY: test-dpd_act test-txout_unit
test-dpd_act:
	@mkdir -p $(BUILD)/dpd_act
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_dpd_act -Mdir $(BUILD)/dpd_act/obj \
	  -o tb_dpd_act -I$(DPD_DIR) $(DPD_RTL) $(DPD_DIR)/tb_dpd_act.sv
	$(BUILD)/dpd_act/obj/tb_dpd_act $(VL_RUN_FLAGS)

test-txout_unit:
	@mkdir -p $(BUILD)/txout_unit
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_txout -Mdir $(BUILD)/txout_unit/obj \
	  -o tb_txout -I$(DPD_DIR) $(TXOUT_RTL) $(DPD_DIR)/tb_txout.sv
	$(BUILD)/txout_unit/obj/tb_txout $(VL_RUN_FLAGS)
