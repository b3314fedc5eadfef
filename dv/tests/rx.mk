# Receive-chain tests at the top level, on builds with the receive chains on
#
# Make reads this fragment before top.mk, so the binary and test rules are
# written out here instead of calling dr_tb_binary and dr_tb_test.

DR_RX_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*.svh dv/tb/*.sv dv/tb/*.svh \
  dv/model/*.sv dv/model/*.svh dv/tests/rx/*.sv dv/tests/rx/*.svh) $(DR_COVER_SOURCES)
DR_RX_FLAGS = -GRX_CHAINS=1 +define+DR_TESTS_RX -Idv/model -Idv/tests/rx \
  dv/tb/dr_adc_if.sv dv/tb/dr_rx_axis_if.sv dv/tb/dr_rx_tb_pkg.sv dv/model/dr_model_pkg.sv \
  dv/tests/rx/dr_rx_tests_pkg.sv dv/tests/rx/dr_rx_tdd_tests_pkg.sv

# One binary for two paths and one for eight
DR_TB_BINARIES += $(BUILD)/tb/rx_p2/Vtb_top $(BUILD)/tb/rx_p8/Vtb_top

$(BUILD)/tb/rx_p%/Vtb_top: $(DR_RX_SOURCES)
	$(call dr_link,$(DR_TB_FLAGS) -GPATHS=$* $(DR_RX_FLAGS) dv/tb/tb_top.sv)

# $(call dr_rx_test,TARGET_NAME,TEST_CLASS_NAME,PATHS)
define dr_rx_test
DR_BINARY_$(1) := $(BUILD)/tb/rx_p$(3)/Vtb_top
.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(BUILD)/$(1)
	$$(call dr_binary,$(BUILD)/tb/rx_p$(3)/Vtb_top)
	cd $(BUILD)/$(1) && $(abspath $(BUILD))/tb/rx_p$(3)/Vtb_top +TEST=$(2) $(VL_RUN_FLAGS)
endef

DR_RX_TESTS := rx_basic rx_agc_leakage rx_frame_switch rx_disable_held rx_reset rx_strobe_resync \
  rx_tdd_timing
TESTS += $(DR_RX_TESTS) rx_p8
$(foreach name,$(DR_RX_TESTS),$(eval $(call dr_rx_test,$(name),$(name),2)))
$(eval $(call dr_rx_test,rx_p8,rx_p8,8))
