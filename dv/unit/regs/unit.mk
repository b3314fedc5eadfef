# dr_regs and dr_tdd together against dr_tdd_model and dr_regs_model
REGS_DIR := dv/unit/regs
REGS_RTL := rtl/common/dr_pkg.sv rtl/regs/dr_regs_pkg.sv rtl/regs/dr_regs_counter.sv rtl/regs/dr_regs_forward.sv rtl/regs/dr_regs_actuator.sv rtl/regs/dr_regs_irq.sv rtl/regs/dr_regs_port.sv rtl/regs/dr_regs.sv rtl/tdd/dr_tdd.sv
REGS_TB := dv/model/dr_model_pkg.sv dv/unit/common/tb_unit_pkg.sv

TESTS += regs_tdd

.PHONY: test-regs_tdd
test-regs_tdd:
	@mkdir -p $(BUILD)/regs_tdd
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_regs_tdd -Mdir $(BUILD)/regs_tdd/obj \
	  -Idv/tb -Idv/model -Idv/unit/common -o tb_regs_tdd $(REGS_RTL) $(REGS_TB) $(REGS_DIR)/tb_regs_tdd.sv \
	  >$(BUILD)/regs_tdd/build.log 2>&1 || { tail -n 40 $(BUILD)/regs_tdd/build.log; exit 1; }
	$(BUILD)/regs_tdd/obj/tb_regs_tdd $(VL_RUN_FLAGS)

# Every output of dr_regs from flops only, by a cone query in Yosys. It
# simulates nothing, so make coverage leaves it out.
TESTS += regs_outputs
DR_NO_COVERAGE_TESTS += regs_outputs

.PHONY: test-regs_outputs
test-regs_outputs:
	@mkdir -p $(BUILD)/regs_outputs
	yosys -q -l $(BUILD)/regs_outputs/yosys.log $(REGS_DIR)/regs_outputs.ys \
	  >$(BUILD)/regs_outputs/run.log 2>&1 && echo PASS \
	  || { tail -n 20 $(BUILD)/regs_outputs/run.log; echo FAIL; exit 1; }
