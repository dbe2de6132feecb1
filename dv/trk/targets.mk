# ============================================================================
# targets.mk : loss, combining-gain and closed-loop trials of the tracker
# ============================================================================

# Each prompt SNR trial runs one signal type on the tracker testbench and
# keeps its samples and records. closed_loop judges lock itself and keeps
# its figures. scripts/trk_targets.py judges every folder against the
# limits. The longest trials are listed first, so that parallel jobs
# finish close together.
TRK_TARGET_DIR    := $(BUILD_DIR)/targets/trk
TRK_TARGET_SEED   := 1
TRK_TARGET_LIST   := $(call tb_list,trk)
TRK_SNR_SIGNALS   := e1 ca l5 e5a
TRK_TRIALS        := closed_loop $(addprefix snr_,$(TRK_SNR_SIGNALS))
TRK_TARGET_STATUS := $(foreach trial,$(TRK_TRIALS),$(TRK_TARGET_DIR)/$(trial)/status)
PYTHON            ?= python3

# ---- One trial ----
# $(call trk_trial,TEST,PLUSARGS)
define trk_trial
	@$(call require_files,$(TRK_TARGET_LIST))
	@rm -rf $(@D) && mkdir -p $(@D)
	@start=$$(date +%s); TIMEFORMAT='%3U %3S'; \
	if { time timeout $(TEST_TIMEOUT) $(call sim_command,$(TRK_TARGET_LIST),tb_trk,$(1),$(TRK_TARGET_SEED),,$(TB_DUT_trk)) \
	    +TRIAL_DIR=$(@D) $(2) > $(@D)/sim.log 2>&1; } 2> $(@D)/cpu.txt && grep -Eq '$(PASS_PATTERN)' $(@D)/sim.log; then \
	  echo pass > $@; else echo fail > $@; fi; \
	echo $$(( $$(date +%s) - start )) > $(@D)/time.txt
	@echo "$$(cat $@)  trk $(notdir $(@D)), $$(cat $(@D)/time.txt) s, $$(awk '{ print $$1 + $$2 }' $(@D)/cpu.txt) s CPU"
endef

$(TRK_TARGET_DIR)/snr_%/status: FORCE
	$(call trk_trial,trial_snr,+SIGNAL=$*)

$(TRK_TARGET_DIR)/closed_loop/status: FORCE
	$(call trk_trial,closed_loop,)

# ---- Figures ----
# The script runs even when a trial failed, so its table shows what was
# measured, and the target fails after it.
.PHONY: trk-targets targets

trk-targets: $(TRK_TARGET_STATUS)
	@$(call require_tools,$(SIM_TOOLS) $(PYTHON))
	@failed=0; \
	for status in $(TRK_TARGET_STATUS); do \
	  if [ "$$(cat $$status)" != pass ]; then failed=1; echo "failed: $$(dirname $$status)/sim.log"; fi; \
	done; \
	$(PYTHON) scripts/trk_targets.py $(dir $(TRK_TARGET_STATUS)) || failed=1; \
	test $$failed -eq 0

targets: trk-targets
