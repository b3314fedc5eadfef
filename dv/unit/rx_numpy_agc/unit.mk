# dr_rx_path in automatic gain control on NumPy carriers, with TDD windows,
# a blocker, transmit leakage, continuous reception and random tready
RX_NUMPY_AGC_DIR := dv/unit/rx_numpy_agc
RX_NUMPY_AGC_OUT = $(BUILD)/rx_numpy_agc
RX_NUMPY_AGC_BIN = $(RX_NUMPY_AGC_OUT)/obj/tb_rx_numpy_agc

TESTS += rx_numpy_agc

.PHONY: test-rx_numpy_agc rx-numpy-agc-build

rx-numpy-agc-build:
	@test -f rtl/rx/rx.f || { echo "rtl/rx/rx.f is missing"; echo FAIL; exit 1; }
	@mkdir -p $(RX_NUMPY_AGC_OUT)
	flock $(RX_NUMPY_AGC_OUT)/build.lock $(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_rx_numpy_agc \
	  -Mdir $(RX_NUMPY_AGC_OUT)/obj -o tb_rx_numpy_agc -Idv/unit/common \
	  -f rtl/common/common.f -f rtl/sim/sim.f -f rtl/duc/dr_duc.f -f rtl/rx/rx.f \
	  $(RX_NUMPY_AGC_DIR)/tb_rx_numpy_agc.sv >$(RX_NUMPY_AGC_OUT)/build.log 2>&1 \
	  || { tail -n 40 $(RX_NUMPY_AGC_OUT)/build.log; echo FAIL; exit 1; }

# The fault run feeds the measurement altered copies of the recording, and
# every alteration must make it fail
test-rx_numpy_agc: rx-numpy-agc-build
	$(PYTHON) dv/py/rx_agc.py generate $(RX_NUMPY_AGC_OUT) --seed $(SEED)
	$(RX_NUMPY_AGC_BIN) $(VL_RUN_FLAGS) +seed=$(SEED) +stimulus=$(RX_NUMPY_AGC_OUT)/stimulus.txt \
	  +output=$(RX_NUMPY_AGC_OUT) >$(RX_NUMPY_AGC_OUT)/run.log 2>&1; status=$$?; \
	  grep -E '^(blocks|beats)' $(RX_NUMPY_AGC_OUT)/run.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(RX_NUMPY_AGC_OUT)/run.log; then \
	    tail -n 20 $(RX_NUMPY_AGC_OUT)/run.log; echo FAIL; exit 1; fi
	$(PYTHON) dv/py/rx_agc.py faults $(RX_NUMPY_AGC_OUT) >$(RX_NUMPY_AGC_OUT)/faults.log 2>&1 \
	  || { cat $(RX_NUMPY_AGC_OUT)/faults.log; echo FAIL; exit 1; }
	$(PYTHON) dv/py/rx_agc.py measure $(RX_NUMPY_AGC_OUT)
