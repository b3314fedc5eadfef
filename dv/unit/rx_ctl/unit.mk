# Receive window, switch point and receive register pages: dr_tdd with dr_regs_rx
RX_CTL_DIR := dv/unit/rx_ctl
RX_CTL_RTL := rtl/common/dr_pkg.sv rtl/regs/dr_regs_counter.sv rtl/regs/dr_regs_rx.sv \
  rtl/tdd/dr_tdd_rx.sv rtl/tdd/dr_tdd.sv
RX_CTL_BENCH := $(BUILD)/rx_ctl_bench/tb_rx_ctl

TESTS += rx_ctl

RX_CTL_FLAGS = --top-module tb_rx_ctl -Idv/model -Idv/unit/common $(RX_CTL_RTL) \
  dv/unit/common/tb_unit_pkg.sv $(RX_CTL_DIR)/tb_rx_ctl.sv
DR_TB_BINARIES += $(RX_CTL_BENCH)
$(call dr_binary_of,rx_ctl rx_ctl_offsets,$(RX_CTL_BENCH))

$(RX_CTL_BENCH): $(RX_CTL_RTL) $(RX_CTL_DIR)/tb_rx_ctl.sv $(wildcard dv/model/*.svh) \
  $(wildcard dv/unit/common/tb_*.sv*)
	$(call dr_link,$(RX_CTL_FLAGS))

.PHONY: test-rx_ctl
test-rx_ctl:
	@mkdir -p $(BUILD)/rx_ctl
	$(call dr_binary,$(RX_CTL_BENCH))
	$(RX_CTL_BENCH) $(VL_RUN_FLAGS)

# The same bench with every offset range drawn alike, which reaches offset 0
# and the clamped offsets
TESTS += rx_ctl_offsets

.PHONY: test-rx_ctl_offsets
test-rx_ctl_offsets:
	@mkdir -p $(BUILD)/rx_ctl_offsets
	$(call dr_binary,$(RX_CTL_BENCH))
	$(RX_CTL_BENCH) $(VL_RUN_FLAGS) +OFFSET_RANGES

# The receive pages over AXI4-Lite through dr_regs, with and without receive chains
RX_REGS_RTL := rtl/common/dr_pkg.sv rtl/regs/dr_regs_pkg.sv rtl/regs/dr_regs_counter.sv \
  rtl/regs/dr_regs_forward.sv rtl/regs/dr_regs_actuator.sv rtl/regs/dr_regs_irq.sv \
  rtl/regs/dr_regs_port.sv rtl/regs/dr_regs.sv rtl/regs/dr_regs_rx.sv rtl/tdd/dr_tdd_rx.sv \
  rtl/tdd/dr_tdd.sv

TESTS += rx_regs_axi

.PHONY: test-rx_regs_axi
test-rx_regs_axi:
	@mkdir -p $(BUILD)/rx_regs_axi
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module tb_rx_regs_axi -Mdir $(BUILD)/rx_regs_axi/obj \
	  -Idv/unit/common -o tb_rx_regs_axi $(RX_REGS_RTL) dv/unit/common/tb_unit_pkg.sv \
	  $(RX_CTL_DIR)/tb_rx_regs_axi.sv \
	  >$(BUILD)/rx_regs_axi/build.log 2>&1 || { tail -n 40 $(BUILD)/rx_regs_axi/build.log; exit 1; }
	$(BUILD)/rx_regs_axi/obj/tb_rx_regs_axi $(VL_RUN_FLAGS)
