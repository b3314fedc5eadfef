# Random tests over seeds 1 to SEEDS, outside CI
#
# Each run is named <test>_seed<n>, so that dv/known_failures.rst can list a
# failing seed as a test of its own. Runs of one test share its run folder,
# which only works for tests that write no files there.

SEEDS ?= 10
REGRESS_TESTS ?= tx_random tx_random_p8 tx_dpd_random tx_retune tx_cfr_retune tx_late_arm \
  tx_window_change tx_clamp tx_build_restart regs_commit regs_shadow $(DR_REGRESS_RX_TESTS)

# Receive tests that draw their settings from the seed
DR_REGRESS_RX_TESTS := rx_basic rx_agc_leakage rx_frame_switch rx_disable_held rx_reset \
  rx_strobe_resync rx_tdd_timing rx_agc_tdd rx_agc_random rx_ctl rx_ctl_offsets ddc_random
REGRESS_DIR ?= $(BUILD)/regress
DR_REGRESS_RUNS = $(foreach seed,$(shell seq 1 $(SEEDS)),$(addsuffix _seed$(seed),$(REGRESS_TESTS)))

.PHONY: regress
regress:
	@rm -rf $(REGRESS_DIR)
	@mkdir -p $(REGRESS_DIR)
	@$(MAKE) --no-print-directory -k -j $(JOBS) \
	  $(addprefix $(REGRESS_DIR)/,$(addsuffix .result,$(DR_REGRESS_RUNS))) || true
	@bash scripts/run_tests.sh summary $(REGRESS_DIR) $(DR_REGRESS_RUNS)

# The first run of a binary builds it, so the limit covers a build as well
$(REGRESS_DIR)/%.result: TEST_TIMEOUT = 2400
$(REGRESS_DIR)/%.result:
	@mkdir -p $(REGRESS_DIR)
	@bash scripts/run_tests.sh one $(REGRESS_DIR) $* $(TEST_TIMEOUT) \
	  $(MAKE) --no-print-directory test-$(word 1,$(subst _seed, ,$*)) \
	  SEED=$(word 2,$(subst _seed, ,$*))
