# Transmit-path tests against the reference model, and the model's own checks

DR_TX_SOURCES := $(wildcard dv/model/*.sv dv/model/*.svh dv/tests/tx/*.sv dv/tests/tx/*.svh)
DR_TX_FLAGS = +define+DR_TESTS_TX -Idv/model -Idv/tests/tx \
  dv/model/dr_model_pkg.sv dv/tests/tx/dr_tx_tests_pkg.sv
DR_TX_PLUSARGS = +CFR_PROTO=$(abspath doc/interface/cfr_proto.rst)

$(eval $(call dr_tb_binary,tx_p2,2,$(DR_TX_FLAGS),$(DR_TX_SOURCES)))
$(eval $(call dr_tb_binary,tx_p8,8,$(DR_TX_FLAGS),$(DR_TX_SOURCES)))

DR_TX_TESTS_P2 := tx_fast_carriers tx_slow_carriers tx_mixed_carriers tx_retune tx_cfr_retune \
  tx_cfr_first tx_late_arm tx_window_change tx_lut tx_branch tx_close_windows tx_underflow \
  tx_late_enable tx_nco_sync tx_peak_burst tx_protect tx_protect_clear tx_reset tx_random \
  tx_strobe_move tx_bin_edges tx_dpd_first_load tx_dpd_saturation tx_dpd_edges \
  tx_dpd_strobe_commit tx_dpd_random tx_dpd_reset tx_ramps tx_protect_edge tx_meters tx_clamp \
  tx_frame_min tx_corner_tables tx_corner_swaps tx_cfr_burst
TESTS += $(DR_TX_TESTS_P2) tx_mixed_carriers_p8 tx_random_p8 tx_nco_sync_p8
$(foreach name,$(DR_TX_TESTS_P2),$(eval $(call dr_tb_test,$(name),$(name),tx_p2,$(DR_TX_PLUSARGS))))
$(eval $(call dr_tb_test,tx_mixed_carriers_p8,tx_mixed_carriers,tx_p8,$(DR_TX_PLUSARGS)))
$(eval $(call dr_tb_test,tx_random_p8,tx_random,tx_p8,$(DR_TX_PLUSARGS)))
$(eval $(call dr_tb_test,tx_nco_sync_p8,tx_nco_sync,tx_p8,$(DR_TX_PLUSARGS)))

# Model self-checks, no RTL
TESTS += model_selftest
.PHONY: test-model_selftest
test-model_selftest:
	@mkdir -p $(BUILD)/model_selftest
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module dr_model_selftest -Idv/model \
	  rtl/common/dr_pkg.sv dv/model/dr_model_pkg.sv dv/model/dr_model_selftest.sv \
	  -Mdir $(BUILD)/model_selftest -o Vselftest >$(BUILD)/model_selftest/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/model_selftest/build.log; exit 1; }
	cd $(BUILD)/model_selftest && ./Vselftest $(VL_RUN_FLAGS) $(DR_TX_PLUSARGS)

# A commit taken at a first strobe with a short frame, and a strobe in the next cycle
TESTS += tx_first_strobe_take
$(eval $(call dr_tb_test,tx_first_strobe_take,tx_first_strobe_take,tx_p2,$(DR_TX_PLUSARGS)))

# Build requests just before a commit decision, and clearing peak-meter reads in traffic
TESTS += tx_near_decision tx_peak_clear
$(eval $(call dr_tb_test,tx_near_decision,tx_near_decision,tx_p2,$(DR_TX_PLUSARGS)))

# Pulse builds restarted by carrier writes while the commit is armed
TESTS += tx_build_restart
$(eval $(call dr_tb_test,tx_build_restart,tx_build_restart,tx_p2,$(DR_TX_PLUSARGS)))
$(eval $(call dr_tb_test,tx_peak_clear,tx_peak_clear,tx_p2,$(DR_TX_PLUSARGS)))

# Pair 0 in pair mode: software pair swaps and protection on the summed power
DR_TX_PAIR_TESTS := tx_pair_swap tx_pair_protect
TESTS += $(DR_TX_PAIR_TESTS)
$(foreach name,$(DR_TX_PAIR_TESTS),$(eval $(call dr_tb_test,$(name),$(name),tx_p2,$(DR_TX_PLUSARGS))))
