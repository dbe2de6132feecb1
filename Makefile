# ============================================================================
# Makefile : lint, tests, synthesis and layout of the Pasilla blocks
# ============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

include tools/flow.mk

# ---- Design ----
TOP            := pa_top
CLOCK_PORT     := clk
RESET_PORT     := rst_n
RTL_LIST       := rtl/pa_rtl.f
MACRO_LIST     := rtl/pa_macros_sim.f
SDC_FILE       := syn/pa_top.sdc
PNR_CONFIG     := syn/config.mk
SIGNOFF_SCRIPT := syn/signoff.tcl
BUILD_DIR      := build
THREADS        ?= $(shell nproc)

MACROS         := fakeram7_256x256 fakeram7_256x32 fakeregfile_32x46

# File lists hold one path a line, with # or // comments.
list_files   = $(filter-out -% +%,$(shell sed -e 's,//.*,,' -e 's,#.*,,' $(1)))
MACRO_SOURCES = $(call list_files,$(MACRO_LIST))

# ---- Tracker ----
# Pasilla-TRK has one build and its own file list, top-level testbench and
# unit testbenches.
TRK_TOP        := pa_trk
TRK_LIST       := rtl/pa_trk.f

# ---- Mitigation front end ----
# Pasilla-MIT has one build and its own file list, top-level testbench and
# unit testbenches.
MIT_TOP        := pa_mit
MIT_LIST       := rtl/pa_mit.f
MIT_MACRO_LIST := rtl/pa_mit_macros_sim.f
TRK_MACRO_LIST := $(MACRO_LIST)

# ---- Builds ----
BUILDS                 := default minimal
BUILD_PARAMETERS       := PORT1_EN BOC_DIRECT_EN BLANKING_EN
PARAMETERS_default     := $(addsuffix =1,$(BUILD_PARAMETERS))
PARAMETERS_minimal     := $(addsuffix =0,$(BUILD_PARAMETERS))

# ---- ASAP7 libraries ----
# The slow and fast corners of the platform's regular-Vt cells, as the layout
# flow uses them, and the Liberty views of the macros (in ns, so they are read
# last).
ASAP7_DIR      ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR  := $(ASAP7_DIR)/lib/NLDM
CELL_LIBS_WC   := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
CELL_LIBS_BC   := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
                  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz
MACRO_LIBS     := $(addprefix $(ASAP7_LIB_DIR)/,$(addsuffix .lib,$(MACROS)))
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
TIE_CELLS      := TIEHIx1_ASAP7_75t_R H TIELOx1_ASAP7_75t_R L

# ---- Lint programs ----
VERILATOR     ?= verilator
SLANG         ?= slang
LINT_WAIVERS  := rtl/lint_waivers.vlt
SLANG_WAIVERS := rtl/lint_waivers_slang.f
SLANG_WARNINGS := -Wextra -Wunused -Wconversion -Werror

# ---- Helpers ----
# Each step stops if a program or an input that it needs is missing.
require_tools = for tool in $(1); do \
                  command -v $$tool > /dev/null || { echo "error: $$tool not found" >&2; exit 1; }; \
                done
require_files = for file in $(1); do \
                  test -f $$file || { echo "error: $$file is missing" >&2; exit 1; }; \
                done

.PHONY: all lint lint-verilator lint-slang elab test synth pnr equivalence coverage formal mutants print-tools print-tests clean FORCE

all: lint test elab

# ---- Lint ----
lint: lint-verilator lint-slang

lint-verilator:
	@$(call require_tools,$(VERILATOR))
	@$(call require_files,$(RTL_LIST) $(MACRO_LIST))
	@$(foreach build,$(BUILDS), \
	  echo "lint: verilator, $(build) build"; \
	  $(VERILATOR) --lint-only -Wall --top-module $(TOP) \
	    $(wildcard $(LINT_WAIVERS)) \
	    $(addprefix -G,$(PARAMETERS_$(build))) \
	    -f $(RTL_LIST) -f $(MACRO_LIST);)
	@$(foreach block,TRK MIT, \
	  echo "lint: verilator, $($(block)_TOP)"; \
	  $(call require_files,$($(block)_LIST)); \
	  $(VERILATOR) --lint-only -Wall --top-module $($(block)_TOP) \
	    $(wildcard $(LINT_WAIVERS)) -f $($(block)_LIST) -f $($(block)_MACRO_LIST);)

lint-slang:
	@$(call require_tools,$(SLANG))
	@$(call require_files,$(RTL_LIST) $(MACRO_LIST))
	@$(foreach build,$(BUILDS), \
	  echo "lint: slang, $(build) build"; \
	  $(SLANG) --top $(TOP) $(SLANG_WARNINGS) \
	    $(addprefix -f ,$(wildcard $(SLANG_WAIVERS))) \
	    $(foreach parameter,$(PARAMETERS_$(build)),-G $(parameter)) \
	    -f $(RTL_LIST) -f $(MACRO_LIST);)
	@$(foreach block,TRK MIT, \
	  echo "lint: slang, $($(block)_TOP)"; \
	  $(call require_files,$($(block)_LIST)); \
	  $(SLANG) --top $($(block)_TOP) $(SLANG_WARNINGS) \
	    $(addprefix -f ,$(wildcard $(SLANG_WAIVERS))) -f $($(block)_LIST) -f $($(block)_MACRO_LIST);)

# ---- Elaboration ----
elab:
	@$(call require_tools,$(ELAB_TOOLS))
	@$(call require_files,$(RTL_LIST) $(MACRO_LIST) $(MACRO_SOURCES))
	@$(foreach build,$(BUILDS), \
	  echo "elab: $(build) build"; \
	  $(call elab_command,$(TOP),$(RTL_LIST),$(MACRO_SOURCES),$(MACROS),$(PARAMETERS_$(build)));)
	@$(foreach block,TRK MIT, \
	  echo "elab: $($(block)_TOP)"; \
	  $(call require_files,$($(block)_LIST)); \
	  $(call elab_command,$($(block)_TOP),$($(block)_LIST),$(MACRO_SOURCES),$(MACROS),);)

# ---- Tests ----
# A test is TESTBENCH:TEST:SEED:BUILD. The testbench "top" is dv/tb/tb.f with
# module tb_top, and "trk" and "mit" are dv/trk/tb/tb.f and dv/mit/tb/tb.f
# with modules tb_trk and tb_mit. A name trk_NAME or mit_NAME is
# dv/trk/unit/NAME/tb.f or dv/mit/unit/NAME/tb.f, except mit_system, which
# is dv/mit/system/tb.f, and any other name dv/unit/NAME/tb.f, each with
# module tb_<name>. The tracker and the mitigation front end have one build
# each, named default.
# Test lists add entries with TESTS += ... in the fragments below.
TESTS ?=
-include $(sort $(wildcard dv/tests.mk dv/unit/*/tests.mk dv/trk/tests.mk dv/trk/unit/*/tests.mk \
                           dv/mit/tests.mk dv/mit/unit/*/tests.mk dv/mit/system/tests.mk))

TEST_DIR     := $(BUILD_DIR)/test
TEST_TIMEOUT ?= 3600
# A run that writes more log than this is cut off and fails.
TEST_LOG_BYTES ?= 20000000
PASS_PATTERN ?= ^TEST( [^ ]+)? PASSED

# Parameters that a testbench takes from the build, and the module whose
# state starts random.
TB_PARAMETERS_top ?= $(BUILD_PARAMETERS)
TB_DUT_top        ?= $(TOP)
TB_DUT_trk        ?= $(TRK_TOP)
TB_DUT_mit        ?= $(MIT_TOP)

test_field = $(word $(2),$(subst :, ,$(1)))
test_name  = $(subst :,.,$(1))
tb_list    = $(if $(filter top,$(1)),dv/tb/tb.f, \
               $(if $(filter trk mit,$(1)),dv/$(1)/tb/tb.f, \
               $(if $(filter mit_system,$(1)),dv/mit/system/tb.f, \
               $(if $(filter trk_% mit_%,$(1)),dv/$(firstword $(subst _, ,$(1)))/unit/$(patsubst $(firstword $(subst _, ,$(1)))_%,%,$(1))/tb.f, \
               dv/unit/$(1)/tb.f))))
tb_params  = $(filter $(addsuffix =%,$(TB_PARAMETERS_$(1))),$(PARAMETERS_$(2)))

# Each run keeps its CPU seconds (user and system) in cpu.txt beside its log.
# A run passes when the simulator exits with 0 and the testbench printed its
# pass line. A failed run does not stop make, so every listed run is reported.
define test_rule
$(TEST_DIR)/$(call test_name,$(1))/status: FORCE
	@mkdir -p $$(@D)
	@$$(call require_files,$(call tb_list,$(call test_field,$(1),1)))
	@TIMEFORMAT='%3U %3S'; \
	if { time timeout $(TEST_TIMEOUT) $(call sim_command,$(call tb_list,$(call test_field,$(1),1)),tb_$(call test_field,$(1),1),$(call test_field,$(1),2),$(call test_field,$(1),3),$(call tb_params,$(call test_field,$(1),1),$(call test_field,$(1),4)),$(TB_DUT_$(call test_field,$(1),1))) \
	    2>&1 | head -c $(TEST_LOG_BYTES) > $$(@D)/sim.log; } 2> $$(@D)/cpu.txt && grep -Eq '$(PASS_PATTERN)' $$(@D)/sim.log; then \
	  echo pass > $$@; else echo fail > $$@; fi
	@echo "$$$$(cat $$@)  $(1), $$$$(awk '{ print $$$$1 + $$$$2 }' $$(@D)/cpu.txt) s CPU"
endef

$(foreach entry,$(TESTS),$(eval $(call test_rule,$(entry))))

TEST_STATUS := $(foreach entry,$(TESTS),$(TEST_DIR)/$(call test_name,$(entry))/status)

# A test in KNOWN_FAILURES fails for a reason that doc/known_issues.rst
# gives. Its failure is reported and does not fail the target, and a pass is
# reported too, so that the list can be brought up to date.
KNOWN_FAILURES ?=
KNOWN_STATUS := $(foreach entry,$(KNOWN_FAILURES),$(TEST_DIR)/$(call test_name,$(entry))/status)

test: $(TEST_STATUS)
	@$(call require_tools,$(SIM_TOOLS))
	@test -n "$(strip $(TESTS))" || { echo "error: no tests are listed" >&2; exit 1; }
	@passed=0; failed=0; known=0; \
	for status in $(TEST_STATUS); do \
	  if [ "$$(cat $$status)" = pass ]; then passed=$$((passed + 1)); \
	    case " $(KNOWN_STATUS) " in *" $$status "*) echo "known failure passes now: $$(dirname $$status)";; esac; \
	  else case " $(KNOWN_STATUS) " in \
	    *" $$status "*) known=$$((known + 1)); echo "known failure: $$(dirname $$status)/sim.log";; \
	    *) failed=$$((failed + 1)); echo "failed: $$(dirname $$status)/sim.log";; esac; fi; \
	done; \
	echo "$$passed passed, $$failed failed, $$known known failures"; \
	test $$failed -eq 0

# ---- Detection and implementation-loss trials ----
-include dv/targets.mk dv/trk/targets.mk dv/mit/targets.mk

# ---- Synthesis ----
SYNTH_DIR := $(BUILD_DIR)/synth

synth: $(foreach build,$(BUILDS) trk mit,$(SYNTH_DIR)/$(build)/area_split.rpt)
	@$(foreach build,$(BUILDS) trk mit, \
	  echo "synth: $(build)"; \
	  cat $(SYNTH_DIR)/$(build)/area_split.rpt $(SYNTH_DIR)/$(build)/results.rpt $(SYNTH_DIR)/$(build)/wns.rpt;)

# The tracker and the mitigation front end have one build each, synthesized
# from their own file lists.
# $(call block_synth_rule,BUILD,BLOCK)
define block_synth_rule
$(SYNTH_DIR)/$(1)/area_split.rpt: FORCE
	@$$(call require_tools,$$(SYNTH_TOOLS))
	@$$(call require_files,$$($(2)_LIST) $$(SDC_FILE) $$(CELL_LIBS_WC) $$(MACRO_LIBS))
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@$$(call synth_command,$$($(2)_TOP),$$($(2)_LIST),,$$(@D)) 2>&1 | tee $$(@D)/synth.log
	@$$(call require_files,$$@ $$(call synth_netlist,$$(@D),$$($(2)_TOP)))
endef

$(eval $(call block_synth_rule,trk,TRK))
$(eval $(call block_synth_rule,mit,MIT))

$(SYNTH_DIR)/%/area_split.rpt: FORCE
	@$(call require_tools,$(SYNTH_TOOLS))
	@$(call require_files,$(RTL_LIST) $(SDC_FILE) $(CELL_LIBS_WC) $(MACRO_LIBS))
	@rm -rf $(@D) && mkdir -p $(@D)
	@$(call synth_command,$(TOP),$(RTL_LIST),$(PARAMETERS_$*),$(@D)) 2>&1 | tee $(@D)/synth.log
	@$(call require_files,$@ $(call synth_netlist,$(@D),$(TOP)))

# ---- Gate-level runs ----
# Each netlist from a fresh synthesis runs a gate-level testbench that sees
# only the ports of its block. On both builds of pa_top, x_start checks the
# control outputs after a reset from unknown values and short_job one job
# against the model. The tracker's netlist runs its own x_start and the
# top-level test smoke.
GL_DIR      := $(BUILD_DIR)/gl
GL_SEED     ?= 1
CELL_MODELS := $(addprefix $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_, \
                 AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
                 SEQ_RVT_TT_220101.v SIMPLE_RVT_TT_201020.v)

GL_TESTS     := x_start short_job
GL_TRK_TESTS := x_start smoke

gl_list  = $(if $(filter trk,$(1)),dv/trk/gl/tb_trk_gl.f,dv/gl/tb_gl.f)
gl_bench = $(if $(filter trk,$(1)),tb_trk_gl,tb_gl)
gl_dut   = $(if $(filter trk,$(1)),$(TRK_TOP),$(TOP))
gl_label = $(if $(filter trk,$(1)),tracker,$(1) build)

.PHONY: gl gl-reset gl-test

# $(call gl_rule,BUILD,TEST), where the build trk is the tracker
define gl_rule
$(GL_DIR)/$(1)/$(2)/passed: $(SYNTH_DIR)/$(1)/area_split.rpt
	@$$(call require_tools,$$(SIM_TOOLS))
	@$$(call require_files,$(call gl_list,$(1)) $$(call synth_netlist,$(SYNTH_DIR)/$(1),$(call gl_dut,$(1))) $$(CELL_MODELS) $$(MACRO_SOURCES))
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@start=$$$$(date +%s); \
	if timeout $$(TEST_TIMEOUT) $$(call gl_sim_command,$(call gl_list,$(1)),$$(call synth_netlist,$(SYNTH_DIR)/$(1),$(call gl_dut,$(1))),$$(CELL_MODELS),$(call gl_bench,$(1)),$(2),$$(GL_SEED),$$(PARAMETERS_$(1))) \
	    > $$(@D)/sim.log 2>&1 && grep -Eq '$$(PASS_PATTERN)' $$(@D)/sim.log; then result=pass; else result=fail; fi; \
	echo "$$$$result  gl $(2), $(call gl_label,$(1)), $$$$(( $$$$(date +%s) - start )) s, $$$$(grep -o '[0-9]* cycles simulated' $$(@D)/sim.log || echo 'no cycle count')"; \
	test $$$$result = pass
	@touch $$@
endef

$(foreach build,$(BUILDS),$(foreach test,$(GL_TESTS),$(eval $(call gl_rule,$(build),$(test)))))
$(foreach test,$(GL_TRK_TESTS),$(eval $(call gl_rule,trk,$(test))))

gl-reset: $(foreach build,$(BUILDS) trk,$(GL_DIR)/$(build)/x_start/passed)
gl-test: $(foreach build,$(BUILDS),$(GL_DIR)/$(build)/short_job/passed) $(GL_DIR)/trk/smoke/passed
gl: gl-reset gl-test

# ---- Layout ----
# The design is past the router's whole-block limit, so each unit is laid out
# on its own, from a flat-port wrapper, with the design's one layout config
# and constraints. The minimal build lays out again only the units that take
# a build parameter, since the others are the same netlist in both builds.
# The tracker's units form the layout build trk. One lane and one channel
# memory (GROUP 0) stand for all of their instances.
# UNITS and LAYOUT_BUILD pick the units and the builds.
PNR_DIR          := $(BUILD_DIR)/pnr
UNIT_LIST        := syn/units/pa_units.f
TRK_UNIT_LIST    := syn/units/pa_trk_units.f
LAYOUT_UNITS     := pa_frontend pa_code pa_mf pa_fft pa_nc pa_peak pa_ctrl
TRK_LAYOUT_UNITS := pa_trk_input pa_trk_lane pa_trk_chanmem pa_trk_code pa_trk_comb pa_trk_record pa_trk_ctrl
UNITS            ?= $(LAYOUT_UNITS) $(TRK_LAYOUT_UNITS)
LAYOUT_BUILD     ?= $(BUILDS) trk

UNIT_PARAMETERS_pa_frontend := BLANKING_EN
UNIT_PARAMETERS_pa_code     := BOC_DIRECT_EN
UNIT_PARAMETERS_pa_ctrl     := $(BUILD_PARAMETERS)

unit_top        = $(1)_unit
unit_parameters = $(filter $(addsuffix =%,$(UNIT_PARAMETERS_$(1))),$(PARAMETERS_$(2)))
unit_sources    = $(if $(filter trk,$(1)),$(TRK_LIST) $(TRK_UNIT_LIST),$(RTL_LIST) $(UNIT_LIST))
build_units     = $(filter $(UNITS),$(if $(filter trk,$(1)),$(TRK_LAYOUT_UNITS), \
                    $(if $(filter default,$(1)),$(LAYOUT_UNITS), \
                    $(foreach unit,$(LAYOUT_UNITS),$(if $(UNIT_PARAMETERS_$(unit)),$(unit))))))
layout_runs     = $(foreach build,$(LAYOUT_BUILD),$(addprefix $(build)/,$(call build_units,$(build))))

# Each unit is synthesized, laid out, signed off and checked against its RTL.
# $(call unit_rules,UNIT,BUILD)
define unit_rules
$(SYNTH_DIR)/units/$(2)/$(1)/area_split.rpt: FORCE
	@$$(call require_tools,$$(SYNTH_TOOLS))
	@$$(call require_files,$(call unit_sources,$(2)) $$(SDC_FILE) $$(CELL_LIBS_WC) $$(MACRO_LIBS))
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@$$(call synth_command,$(call unit_top,$(1)),$(call unit_sources,$(2)),$(call unit_parameters,$(1),$(2)),$$(@D)) 2>&1 | tee $$(@D)/synth.log
	@$$(call require_files,$$@ $$(call synth_netlist,$$(@D),$(call unit_top,$(1))))

$(PNR_DIR)/$(2)/$(1)/flow.done: $(SYNTH_DIR)/units/$(2)/$(1)/area_split.rpt
	@$$(call require_tools,$$(PNR_TOOLS))
	@$$(call require_files,$$(PNR_CONFIG) $$(SIGNOFF_SCRIPT))
	@rm -rf $$(@D) && mkdir -p $$(@D) && date +%s > $$(@D)/start.txt
	$$(call pnr_command,$$(@D),$$(call synth_netlist,$(SYNTH_DIR)/units/$(2)/$(1),$(call unit_top,$(1))),$(call unit_top,$(1))) 2>&1 | tee $$(@D)/flow.log
	$$(call signoff_command,$$(@D),$(call unit_top,$(1))) 2>&1 | tee $$(@D)/signoff.log
	@echo "layout time $$$$(( $$$$(date +%s) - $$$$(cat $$(@D)/start.txt) )) s" | tee -a $$(@D)/signoff.log
	@touch $$@

$(PNR_DIR)/$(2)/$(1)/equivalence/passed: FORCE
	@$$(call require_tools,$$(PNR_TOOLS))
	@$$(call require_files,$$(call pnr_netlist,$(PNR_DIR)/$(2)/$(1),$(call unit_top,$(1))) $(SYNTH_DIR)/units/$(2)/$(1)/stages/mapped.v)
	@rm -rf $$(@D) && mkdir -p $$(@D)
	$$(call reference_command,$(call unit_top,$(1)),$(call unit_sources,$(2)),$(call unit_parameters,$(1),$(2)),$(PNR_DIR)/$(2)/$(1)/reference.v)
	$$(call equivalence_command,$$(@D),$(PNR_DIR)/$(2)/$(1)/reference.v,$$(call pnr_netlist,$(PNR_DIR)/$(2)/$(1),$(call unit_top,$(1))),$(SYNTH_DIR)/units/$(2)/$(1)/stages,$(call unit_top,$(1)))
	@touch $$@
endef

$(foreach build,$(BUILDS),$(foreach unit,$(LAYOUT_UNITS),$(eval $(call unit_rules,$(unit),$(build)))))
$(foreach unit,$(TRK_LAYOUT_UNITS),$(eval $(call unit_rules,$(unit),trk)))

pnr: $(foreach run,$(layout_runs),$(PNR_DIR)/$(run)/flow.done)
	$(MAKE) equivalence
	@$(foreach run,$(layout_runs), \
	  echo "pnr: $(run)"; \
	  grep -E '^(WC|BC) |^(insertion_median|unrouted_nets|drc_violations|cells|cell_area|hold_buffers|macros|layout time) ' $(PNR_DIR)/$(run)/signoff.log; \
	  grep -o 'Verdict: [A-Z]*' $(PNR_DIR)/$(run)/equivalence/eqcheck.log | tail -1;)

# ---- Equivalence of the routed netlists ----
equivalence: $(foreach run,$(layout_runs),$(PNR_DIR)/$(run)/equivalence/passed)

# ---- Coverage, formal proofs and mutants ----
# Each runs a script of the project, which must exist. Every coverage build
# and run, every proof and every mutant is a make job of its own, so that
# they share the job slots with the tests, and each script reports once all
# of its jobs have run.
export SIMULATOR VERILATOR BUILD_DIR TOP RTL_LIST MACRO_LIST PASS_PATTERN COVERAGE_SKIP

# Coverage builds one model for each testbench and build, and then runs
# that model's tests in a make of its own, which takes its jobs from the
# same pool. A run that waited on its model in this make would only start
# once make had passed over the whole list of CI jobs. A test list leaves a
# test out of coverage with COVERAGE_SKIP and gives the reason there.
# A testbench named in COVERAGE_RUNS (dv/coverage.mk) is measured on the
# runs listed there, and any other testbench on all of its runs.
# COVERAGE_ALL=1 measures every run of the test lists, which is how the list
# is checked.
include dv/coverage.mk

# A test of KNOWN_FAILURES fails and leaves no coverage data, so it is left
# out as the tests of COVERAGE_SKIP are.
COVERAGE_SKIP   += $(KNOWN_FAILURES)
COVERAGE_DIR    := $(BUILD_DIR)/coverage
COVERAGE_ALL    ?=
COVERAGE_LISTED := $(sort $(foreach entry,$(COVERAGE_RUNS),$(call test_field,$(entry),1)))
COVERAGE_STALE  := $(filter-out $(TESTS),$(COVERAGE_RUNS))
COVERAGE_TESTS  := $(filter-out $(COVERAGE_SKIP),$(if $(COVERAGE_ALL),$(TESTS), \
                     $(foreach entry,$(TESTS),$(if $(filter $(call test_field,$(entry),1),$(COVERAGE_LISTED)), \
                       $(filter $(entry),$(COVERAGE_RUNS)),$(entry)))))
COVERAGE_MODELS := $(sort $(foreach entry,$(COVERAGE_TESTS),$(call test_field,$(entry),1).$(call test_field,$(entry),4)))
COVERAGE_MODEL  ?=

coverage_runs = $(foreach entry,$(filter $(basename $(1)):%:$(patsubst .%,%,$(suffix $(1))),$(COVERAGE_TESTS)), \
                  $(COVERAGE_DIR)/data/$(call test_name,$(entry)).status)

# $(call coverage_rules,TESTBENCH,BUILD)
define coverage_rules
$(COVERAGE_DIR)/$(1).$(2).status: FORCE
	@$$(call require_files,scripts/coverage.sh)
	@bash scripts/coverage.sh build $(1) $(2) $(call tb_list,$(1)) $(call tb_params,$(1),$(2))
	+@$$(MAKE) --no-print-directory coverage-runs COVERAGE_MODEL=$(1).$(2)
endef

$(foreach model,$(COVERAGE_MODELS),$(eval $(call coverage_rules,$(basename $(model)),$(patsubst .%,%,$(suffix $(model))))))

$(COVERAGE_DIR)/data/%.status: FORCE
	@bash scripts/coverage.sh run $(subst .,:,$*)

.PHONY: coverage-runs

coverage-runs: $(call coverage_runs,$(COVERAGE_MODEL))

# A listed run that no test list holds any more fails the target.
coverage: $(foreach model,$(COVERAGE_MODELS),$(COVERAGE_DIR)/$(model).status)
	@$(call require_files,scripts/$@.sh)
	@test -z "$(strip $(COVERAGE_STALE))" || { echo "error: coverage runs not in the test lists: $(COVERAGE_STALE)" >&2; exit 1; }
	@bash scripts/$@.sh report

FORMAL_DIR := $(BUILD_DIR)/formal
PROOFS     := $(basename $(notdir $(wildcard formal/*.sby)))

$(FORMAL_DIR)/%.row: FORCE
	@$(call require_files,scripts/formal.sh)
	@bash scripts/formal.sh $*

formal: $(foreach proof,$(PROOFS),$(FORMAL_DIR)/$(proof).row)
	@$(call require_files,scripts/formal.sh)
	@bash scripts/formal.sh --report

# Each row of a block's table is a job. A job that waits for another one
# only starts once make has passed over the whole list of CI jobs, so no
# row depends on a shared step.
MUTANT_DIR       := $(BUILD_DIR)/mutants
MUTANT_OUT_acq   := $(MUTANT_DIR)
MUTANT_OUT_trk   := $(MUTANT_DIR)/trk
MUTANT_TABLE_acq := dv/mutants/mutants.tsv
MUTANT_TABLE_trk := dv/trk/mutants/mutants.tsv
MUTANT_OUT_mit   := $(MUTANT_DIR)/mit
MUTANT_TABLE_mit := dv/mit/mutants/mutants.tsv
MUTANT_ENV_trk   := TOP=$(TRK_TOP) RTL_LIST=$(TRK_LIST)
MUTANT_ENV_mit   := TOP=$(MIT_TOP) RTL_LIST=$(MIT_LIST) MACRO_LIST=$(MIT_MACRO_LIST)
MUTANT_RESULTS   :=

mutant_ids = $(shell awk -F'\t' 'NR > 1 { print $$1 }' $(MUTANT_TABLE_$(1)))

# $(call mutant_rules,BLOCK)
define mutant_rules
$(foreach id,$(call mutant_ids,$(1)),$(MUTANT_OUT_$(1))/$(id).result): FORCE
	@$$(call require_files,scripts/mutants.sh $(MUTANT_TABLE_$(1)))
	@$(MUTANT_ENV_$(1)) bash scripts/mutants.sh $(1) run $$(basename $$(@F))

MUTANT_RESULTS += $(foreach id,$(call mutant_ids,$(1)),$(MUTANT_OUT_$(1))/$(id).result)
endef

$(foreach block,acq trk mit,$(eval $(call mutant_rules,$(block))))

# Every block reports before the target fails.
mutants: $(MUTANT_RESULTS)
	@status=0; \
	bash scripts/$@.sh acq report || status=1; \
	$(MUTANT_ENV_trk) bash scripts/$@.sh trk report || status=1; \
	$(MUTANT_ENV_mit) bash scripts/$@.sh mit report || status=1; \
	exit $$status

# ---- Continuous integration ----
# Every check of CI in one make, so that one pool of job slots serves all of
# them and no stage waits for the last run of the one before. The longest
# jobs start first: the coverage model of the tracker's testbench, whose
# runs wait for it, the tracker's trials, the coverage models of the top
# testbench and the longest tests, the tests by their measured CPU times.
# The proofs and mutants follow, which take longer than most tests.
CI_LONG_TESTS := trk:acc_saturation:1:default trk:long_interval:1:default \
                 trk:mixed48:2:default trk:mixed48:1:default trk:memory_start:1:default \
                 top:tiered_e1:1:default trk:random_traffic:1:default \
                 trk:random_traffic:2:default top:tiered_e1:2:default trk:signal_e1:1:default \
                 trk:random_traffic:3:default
CI_FIRST      := $(COVERAGE_DIR)/trk.default.status $(TRK_TARGET_STATUS) \
                 $(COVERAGE_DIR)/top.default.status $(COVERAGE_DIR)/top.minimal.status \
                 $(foreach entry,$(filter $(TESTS),$(CI_LONG_TESTS)),$(TEST_DIR)/$(call test_name,$(entry))/status)

.PHONY: ci

ci: $(CI_FIRST) lint formal mutants coverage targets test elab

# ---- Housekeeping ----
# Programs that the CI targets need, for the CI set-up.
print-tools:
	@echo $(sort $(VERILATOR) verilator_coverage lcov $(SLANG) $(SIM_TOOLS) $(ELAB_TOOLS) sby yosys eqy python3)

# Each listed test, one a line, with the parameters its testbench takes.
print-tests:
	@$(foreach entry,$(TESTS),echo $(entry) $(call tb_params,$(call test_field,$(entry),1),$(call test_field,$(entry),4));)

# Each run that coverage measures, with its testbench's file list and
# parameters.
.PHONY: print-coverage-tests

print-coverage-tests:
	@$(foreach entry,$(COVERAGE_TESTS),echo $(entry) $(call tb_list,$(call test_field,$(entry),1)) $(call tb_params,$(call test_field,$(entry),1),$(call test_field,$(entry),4));)

clean:
	rm -rf $(BUILD_DIR)

FORCE:
