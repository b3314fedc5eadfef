# dr_loop against behavioural models of the engine units and the actuator banks
LOOP_DIR := dv/unit/loop
LOOP_RTL = $(shell cat rtl/common/common.f rtl/sim/sim.f rtl/adapt/dr_solve.f rtl/adapt/dr_loop.f)

TESTS += loop_unit

.PHONY: test-loop_unit

test-loop_unit:
	@mkdir -p $(BUILD)/loop_unit
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_loop -Mdir $(BUILD)/loop_unit/obj \
	  -o tb_loop $(LOOP_RTL) $(LOOP_DIR)/tb_loop.sv
	$(BUILD)/loop_unit/obj/tb_loop $(VL_RUN_FLAGS)
