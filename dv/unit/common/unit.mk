# Unit tests of the shared blocks

COMMON_TB_DIR := dv/unit/common

# $(call common_test,NAME,TOP)
define common_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1):
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VL_TEST_FLAGS) --top-module $(2) -Mdir $(BUILD)/$(1) -o V$(2) -I$(COMMON_TB_DIR) \
	  -f rtl/common/common.f -f rtl/sim/sim.f $(COMMON_TB_DIR)/$(2).sv >$(BUILD)/$(1)/build.log 2>&1 \
	  || { tail -n 40 $(BUILD)/$(1)/build.log; exit 1; }
	cd $(BUILD)/$(1) && ./V$(2) $(VL_RUN_FLAGS)
endef

$(eval $(call common_test,common_rsqrt,tb_dr_rsqrt))
$(eval $(call common_test,common_cmul3,tb_dr_cmul3))
$(eval $(call common_test,common_fifo,tb_dr_fifo))
$(eval $(call common_test,common_ram,tb_dr_ram))
$(eval $(call common_test,common_delay,tb_dr_delay))
