# dr_corr bit-exact against its NumPy reference
CORR_DIR := dv/unit/corr
CORR_RTL = $(shell cat rtl/common/common.f rtl/sim/sim.f rtl/adapt/dr_corr.f)

TESTS += corr_numpy

.PHONY: test-corr_numpy

test-corr_numpy:
	@mkdir -p $(BUILD)/corr_numpy
	PYTHONPATH=dv/py $(PYTHON) $(CORR_DIR)/corr_model.py generate $(BUILD)/corr_numpy/corr_cases.txt --seed $(SEED)
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_corr -Mdir $(BUILD)/corr_numpy/obj \
	  -o tb_corr -Idv/unit -I$(CORR_DIR) $(CORR_RTL) $(CORR_DIR)/tb_corr.sv
	$(BUILD)/corr_numpy/obj/tb_corr $(VL_RUN_FLAGS) \
	  +cases=$(BUILD)/corr_numpy/corr_cases.txt +results=$(BUILD)/corr_numpy/corr_results.txt
	PYTHONPATH=dv/py $(PYTHON) $(CORR_DIR)/corr_model.py check $(BUILD)/corr_numpy/corr_cases.txt \
	  $(BUILD)/corr_numpy/corr_results.txt

# dr_corr into dr_solve, NMSE against numpy.linalg.lstsq on the same capture
CHAIN_RTL = $(shell cat rtl/common/common.f rtl/sim/sim.f rtl/adapt/dr_solve.f rtl/adapt/dr_corr.f)

TESTS += corr_solve_lstsq

.PHONY: test-corr_solve_lstsq

test-corr_solve_lstsq:
	@mkdir -p $(BUILD)/corr_solve_lstsq
	PYTHONPATH=dv/py $(PYTHON) $(CORR_DIR)/chain_check.py generate $(BUILD)/corr_solve_lstsq/chain_cases.txt \
	  --seed $(SEED)
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_chain -Mdir $(BUILD)/corr_solve_lstsq/obj \
	  -o tb_chain -Idv/unit -I$(CORR_DIR) $(CHAIN_RTL) $(CORR_DIR)/tb_chain.sv
	$(BUILD)/corr_solve_lstsq/obj/tb_chain $(VL_RUN_FLAGS) \
	  +cases=$(BUILD)/corr_solve_lstsq/chain_cases.txt \
	  +results=$(BUILD)/corr_solve_lstsq/chain_results.txt
	PYTHONPATH=dv/py $(PYTHON) $(CORR_DIR)/chain_check.py check $(BUILD)/corr_solve_lstsq/chain_cases.txt \
	  $(BUILD)/corr_solve_lstsq/chain_results.txt
