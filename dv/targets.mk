# ============================================================================
# targets.mk : detection and implementation-loss trials
# ============================================================================

# Each seed is one trial of the detect test on the default build. The figures
# over all trials are judged by scripts/targets.py against the float model.
TARGET_DIR    := $(BUILD_DIR)/targets
TARGET_SEEDS  := $(shell seq 1 40)
TARGET_BUILD  := default
TARGET_STATUS := $(foreach seed,$(TARGET_SEEDS),$(TARGET_DIR)/trial_$(seed)/status)
PYTHON        ?= python3

# ---- One trial ----
$(TARGET_DIR)/trial_%/status: FORCE
	@rm -rf $(@D) && mkdir -p $(@D)
	@TIMEFORMAT='%3U %3S'; \
	if { time timeout $(TEST_TIMEOUT) $(call sim_command,$(call tb_list,top),tb_top,detect_trial,$*,$(call tb_params,top,$(TARGET_BUILD)),$(TB_DUT_top)) \
	    +TRIAL_DIR=$(@D) > $(@D)/sim.log 2>&1; } 2> $(@D)/cpu.txt && grep -Eq '$(PASS_PATTERN)' $(@D)/sim.log; then \
	  echo pass > $@; else echo fail > $@; fi
	@echo "$$(cat $@)  trial $*, $$(awk '{ print $$1 + $$2 }' $(@D)/cpu.txt) s CPU"

# ---- Figures ----
.PHONY: targets

targets: $(TARGET_STATUS)
	@$(call require_tools,$(SIM_TOOLS) $(PYTHON))
	@! grep -l fail $(TARGET_STATUS)
	@$(PYTHON) scripts/targets.py $(dir $(TARGET_STATUS))
