# ============================================================================
# targets.mk : detection and implementation-loss trials
# ============================================================================

# Each seed is one trial of the detect test on the default build. A trial
# passes when its run is clean and its folder is written; the two figures
# over all trials are judged by scripts/targets.py.

TARGET_DIR     := $(BUILD_DIR)/targets
TARGET_SEEDS   := $(shell seq 1 40)
TARGET_BUILD   := default
TARGET_TEST    := detect_trial
TARGET_LIST    ?= $(call tb_list,top)
TARGET_TIMEOUT ?= 7200
PYTHON         ?= python3

TARGET_FOLDERS := $(foreach seed,$(TARGET_SEEDS),$(TARGET_DIR)/trial_$(seed))
TARGET_STATUS  := $(addsuffix /status,$(TARGET_FOLDERS))

# ---- One trial ----
define target_rule
$(TARGET_DIR)/trial_$(1)/status: FORCE
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@$$(call require_files,$(TARGET_LIST))
	@start=$$$$(date +%s); \
	if timeout $(TARGET_TIMEOUT) $(call sim_command,$(TARGET_LIST),tb_top,$(TARGET_TEST),$(1),$(call tb_params,top,$(TARGET_BUILD)),$(TB_DUT_top)) \
	    +TRIAL_DIR=$$(@D) > $$(@D)/sim.log 2>&1 && grep -Eq '$(PASS_PATTERN)' $$(@D)/sim.log; then \
	  echo pass > $$@; else echo fail > $$@; fi; \
	echo $$$$(( $$$$(date +%s) - start )) > $$(@D)/seconds; \
	echo "$$$$(cat $$@)  trial $(1), $$$$(cat $$(@D)/seconds) s"
endef

$(foreach seed,$(TARGET_SEEDS),$(eval $(call target_rule,$(seed))))

# ---- All trials and the figures ----
.PHONY: targets target-trials

target-trials: $(TARGET_STATUS)

targets:
	@$(call require_tools,$(SIM_TOOLS) $(PYTHON))
	@$(call require_files,scripts/targets.py dv/model/pa_float_model.py)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(THREADS) target-trials
	@failed=0; \
	for status in $(TARGET_STATUS); do \
	  if [ "$$(cat $$status)" != pass ]; then \
	    failed=$$((failed + 1)); echo "failed: $$(dirname $$status)/sim.log"; fi; \
	done; \
	figures=0; $(PYTHON) scripts/targets.py $(TARGET_FOLDERS) || figures=$$?; \
	echo "$$failed of $(words $(TARGET_SEEDS)) trials failed"; \
	test $$failed -eq 0 && test $$figures -eq 0
