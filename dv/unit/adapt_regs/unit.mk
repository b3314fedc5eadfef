# dr_adapt_regs against the engine register table, and the actuator arbiter
ADAPT_REGS_DIR := dv/unit/adapt_regs
ADAPT_REGS_RTL := rtl/common/dr_pkg.sv rtl/regs/dr_regs_counter.sv rtl/adapt/dr_adapt_regs.sv

TESTS += adapt_regs adapt_regs_p2 dpd_arb

.PHONY: test-adapt_regs test-adapt_regs_p2 test-dpd_arb

test-adapt_regs test-adapt_regs_p2: test-adapt_regs%:
	@mkdir -p $(BUILD)/adapt_regs$*
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_adapt_regs \
	  -GPATHS=$(if $*,$(subst _p,,$*),8) -Mdir $(BUILD)/adapt_regs$*/obj \
	  -o tb_adapt_regs $(ADAPT_REGS_RTL) $(ADAPT_REGS_DIR)/tb_adapt_regs.sv
	$(BUILD)/adapt_regs$*/obj/tb_adapt_regs $(VL_RUN_FLAGS)

test-dpd_arb:
	@mkdir -p $(BUILD)/dpd_arb
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_dpd_arb -Mdir $(BUILD)/dpd_arb/obj \
	  -o tb_dpd_arb rtl/common/dr_pkg.sv rtl/top/dr_dpd_arb.sv $(ADAPT_REGS_DIR)/tb_dpd_arb.sv
	$(BUILD)/dpd_arb/obj/tb_dpd_arb $(VL_RUN_FLAGS)
