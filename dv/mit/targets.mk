# ============================================================================
# targets.mk : signal-to-noise trials of the mitigation front end
# ============================================================================

# Each trial runs twice on the same seed, with the block set for mitigation
# and bypassed, and keeps its output samples, the plant's reference samples
# and its signals. scripts/mit_targets.py judges every folder against the
# limits. The CPU seconds of each run go to cpu.txt beside its log.
MIT_TARGET_DIR    := $(BUILD_DIR)/targets/mit
MIT_TARGET_SEED   := 1
MIT_TARGET_LIST   := $(call tb_list,mit)
MIT_TRIALS        := tone mixed pulses_tone clean
MIT_TRIAL_RUNS    := $(foreach trial,$(MIT_TRIALS),$(trial) $(trial)_bypass)
MIT_TARGET_STATUS := $(foreach run,$(MIT_TRIAL_RUNS),$(MIT_TARGET_DIR)/$(run)/status)
PYTHON            ?= python3

# ---- One run ----
# $(call mit_trial,TEST,PLUSARGS)
define mit_trial
	@$(call require_files,$(MIT_TARGET_LIST))
	@rm -rf $(@D) && mkdir -p $(@D)
	@TIMEFORMAT='%3U %3S'; \
	if { time timeout $(TEST_TIMEOUT) $(call sim_command,$(MIT_TARGET_LIST),tb_mit,$(1),$(MIT_TARGET_SEED),,$(TB_DUT_mit)) \
	    +TRIAL_DIR=$(@D) $(2) > $(@D)/sim.log 2>&1; } 2> $(@D)/cpu.txt && grep -Eq '$(PASS_PATTERN)' $(@D)/sim.log; then \
	  echo pass > $@; else echo fail > $@; fi
	@echo "$$(cat $@)  mit $(notdir $(@D)), $$(awk '{ print $$1 + $$2 }' $(@D)/cpu.txt) s CPU"
endef

$(MIT_TARGET_DIR)/%_bypass/status: FORCE
	$(call mit_trial,trial_$*,+BYPASS)

$(MIT_TARGET_DIR)/%/status: FORCE
	$(call mit_trial,trial_$*,)

# ---- Figures ----
# The script runs even when a run failed, so its table shows what was
# measured, and the target fails after it.
.PHONY: mit-targets targets

mit-targets: $(MIT_TARGET_STATUS)
	@$(call require_tools,$(SIM_TOOLS) $(PYTHON))
	@failed=0; \
	for status in $(MIT_TARGET_STATUS); do \
	  if [ "$$(cat $$status)" != pass ]; then failed=1; echo "failed: $$(dirname $$status)/sim.log"; fi; \
	done; \
	$(PYTHON) scripts/mit_targets.py $(dir $(MIT_TARGET_STATUS)) || failed=1; \
	test $$failed -eq 0

targets: mit-targets
