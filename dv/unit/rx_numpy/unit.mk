# dr_rx_path on NumPy carriers: EVM, alias rejection and level across attenuation steps
RX_NUMPY_DIR := dv/unit/rx_numpy
RX_NUMPY_OUT = $(BUILD)/rx_numpy
RX_NUMPY_RUNS := carriers tones0 tones1 tones2 tones3

TESTS += rx_numpy

.PHONY: test-rx_numpy

test-rx_numpy:
	@test -f rtl/rx/rx.f || { echo "rx_numpy: rtl/rx/rx.f is missing"; echo FAIL; exit 1; }
	@mkdir -p $(RX_NUMPY_OUT)
	$(PYTHON) dv/py/rx.py selfcheck --seed $(SEED) >$(RX_NUMPY_OUT)/selfcheck.log 2>&1 \
	  || { cat $(RX_NUMPY_OUT)/selfcheck.log; echo FAIL; exit 1; }
	$(PYTHON) dv/py/rx.py generate $(RX_NUMPY_OUT) --seed $(SEED)
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_rx_numpy -Mdir $(RX_NUMPY_OUT)/obj -o tb_rx_numpy \
	  -f rtl/common/common.f -f rtl/sim/sim.f -f rtl/rx/rx.f $(RX_NUMPY_DIR)/tb_rx_numpy.sv \
	  >$(RX_NUMPY_OUT)/build.log 2>&1 || { tail -n 40 $(RX_NUMPY_OUT)/build.log; echo FAIL; exit 1; }
	@for run in $(RX_NUMPY_RUNS); do \
	  $(RX_NUMPY_OUT)/obj/tb_rx_numpy $(VL_RUN_FLAGS) +seed=$(SEED) \
	    +stimulus=$(RX_NUMPY_OUT)/rx_$$run.txt +output=$(RX_NUMPY_OUT)/rx_$${run}_out.txt \
	    >$(RX_NUMPY_OUT)/$$run.log 2>&1; status=$$?; \
	  echo "$$run: $$(grep -E '^beats' $(RX_NUMPY_OUT)/$$run.log)"; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(RX_NUMPY_OUT)/$$run.log; then \
	    tail -n 20 $(RX_NUMPY_OUT)/$$run.log; echo FAIL; exit 1; fi; \
	done
	$(PYTHON) dv/py/rx.py measure $(RX_NUMPY_OUT)
