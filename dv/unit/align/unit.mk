# dr_align against its NumPy reference, with the truth of each capture
ALIGN_DIR := dv/unit/align
ALIGN_RTL = $(shell cat rtl/common/common.f rtl/sim/sim.f rtl/adapt/dr_solve.f rtl/adapt/dr_align.f)

TESTS += align_numpy

.PHONY: test-align_numpy

test-align_numpy:
	@mkdir -p $(BUILD)/align_numpy
	$(PYTHON) $(ALIGN_DIR)/align_model.py generate $(BUILD)/align_numpy/align_cases.txt --seed $(SEED)
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_align -Mdir $(BUILD)/align_numpy/obj \
	  -o tb_align -Idv/unit $(ALIGN_RTL) $(ALIGN_DIR)/tb_align.sv
	$(BUILD)/align_numpy/obj/tb_align $(VL_RUN_FLAGS) \
	  +cases=$(BUILD)/align_numpy/align_cases.txt +results=$(BUILD)/align_numpy/align_results.txt
	$(PYTHON) $(ALIGN_DIR)/align_model.py check $(BUILD)/align_numpy/align_cases.txt \
	  $(BUILD)/align_numpy/align_results.txt
