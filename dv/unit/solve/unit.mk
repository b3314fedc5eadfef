# dr_solve and its float MAC, checked against NumPy and a bit-exact model
SOLVE_DIR := dv/unit/solve
SOLVE_RTL = $(shell cat rtl/common/common.f rtl/sim/sim.f rtl/adapt/dr_solve.f)

TESTS += solve_numpy solve_fp

.PHONY: test-solve_numpy test-solve_fp

test-solve_numpy:
	@mkdir -p $(BUILD)/solve_numpy
	$(PYTHON) $(SOLVE_DIR)/solve_cases.py $(BUILD)/solve_numpy --seed $(SEED)
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_solve -Mdir $(BUILD)/solve_numpy/obj \
	  -o tb_solve -Idv/unit $(SOLVE_RTL) $(SOLVE_DIR)/tb_solve.sv
	$(BUILD)/solve_numpy/obj/tb_solve $(VL_RUN_FLAGS) \
	  +cases=$(BUILD)/solve_numpy/solve_cases.txt +results=$(BUILD)/solve_numpy/solve_results.txt
	PYTHONPATH=dv/py $(PYTHON) $(SOLVE_DIR)/solve_check.py $(BUILD)/solve_numpy/solve_cases.txt \
	  $(BUILD)/solve_numpy/solve_results.txt

test-solve_fp:
	@mkdir -p $(BUILD)/solve_fp
	$(PYTHON) $(SOLVE_DIR)/fp_model.py generate $(BUILD)/solve_fp/vectors.txt --seed $(SEED)
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_fp_cmac -Mdir $(BUILD)/solve_fp/obj \
	  -o tb_fp_cmac -Idv/unit $(SOLVE_RTL) $(SOLVE_DIR)/tb_fp_cmac.sv
	$(BUILD)/solve_fp/obj/tb_fp_cmac $(VL_RUN_FLAGS) \
	  +cases=$(BUILD)/solve_fp/vectors.txt +results=$(BUILD)/solve_fp/results.txt
	$(PYTHON) $(SOLVE_DIR)/fp_model.py check $(BUILD)/solve_fp/vectors.txt \
	  $(BUILD)/solve_fp/results.txt
