# dr_rx_path on NumPy carriers: EVM, alias rejection and level across attenuation
# steps (rx_numpy), and the same carriers beat by beat against the model
# (rx_path_model)
RX_NUMPY_DIR := dv/unit/rx_numpy
RX_NUMPY_OUT = $(BUILD)/rx_numpy
RX_NUMPY_BIN = $(RX_NUMPY_OUT)/obj/tb_rx_numpy
RX_NUMPY_RUNS := carriers tones0 tones1 tones2 tones3

TESTS += rx_numpy rx_path_model

.PHONY: test-rx_numpy test-rx_path_model

RX_NUMPY_SOURCES = $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*/*.f dv/model/*.sv dv/model/*.svh \
  dv/unit/common/* $(RX_NUMPY_DIR)/*.sv)
RX_NUMPY_FLAGS = --top-module tb_rx_numpy -Idv/model -Idv/unit/common -f rtl/common/common.f \
  -f rtl/sim/sim.f -f rtl/duc/dr_duc.f -f rtl/rx/rx.f dv/model/dr_model_pkg.sv \
  $(RX_NUMPY_DIR)/tb_rx_numpy.sv
DR_TB_BINARIES += $(RX_NUMPY_BIN)
$(call dr_binary_of,rx_numpy rx_path_model,$(RX_NUMPY_BIN))

$(RX_NUMPY_BIN): $(RX_NUMPY_SOURCES)
	@test -f rtl/rx/rx.f || { echo "rtl/rx/rx.f is missing"; echo FAIL; exit 1; }
	$(call dr_link,$(RX_NUMPY_FLAGS))

test-rx_numpy:
	$(call dr_binary,$(RX_NUMPY_BIN))
	$(PYTHON) dv/py/rx.py selfcheck --seed $(SEED) >$(RX_NUMPY_OUT)/selfcheck.log 2>&1 \
	  || { cat $(RX_NUMPY_OUT)/selfcheck.log; echo FAIL; exit 1; }
	$(PYTHON) dv/py/rx.py generate $(RX_NUMPY_OUT) --seed $(SEED)
	@for run in $(RX_NUMPY_RUNS); do \
	  $(RX_NUMPY_BIN) $(VL_RUN_FLAGS) +seed=$(SEED) \
	    +stimulus=$(RX_NUMPY_OUT)/rx_$$run.txt +output=$(RX_NUMPY_OUT)/rx_$${run}_out.txt \
	    >$(RX_NUMPY_OUT)/$$run.log 2>&1; status=$$?; \
	  echo "$$run: $$(grep -E '^beats' $(RX_NUMPY_OUT)/$$run.log)"; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(RX_NUMPY_OUT)/$$run.log; then \
	    tail -n 20 $(RX_NUMPY_OUT)/$$run.log; echo FAIL; exit 1; fi; \
	done
	$(PYTHON) dv/py/rx.py measure $(RX_NUMPY_OUT)

test-rx_path_model:
	@mkdir -p $(BUILD)/rx_path_model
	$(call dr_binary,$(RX_NUMPY_BIN))
	$(PYTHON) dv/py/rx.py generate $(BUILD)/rx_path_model --seed $(SEED)
	$(RX_NUMPY_BIN) $(VL_RUN_FLAGS) +seed=$(SEED) +model \
	  +stimulus=$(BUILD)/rx_path_model/rx_carriers.txt +output=$(BUILD)/rx_path_model/rx_carriers_out.txt
