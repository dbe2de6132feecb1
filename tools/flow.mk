# ============================================================================
# flow.mk : commands of the simulator, synthesis, router and checker
# ============================================================================

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# ---- Programs ----
SIMULATOR   ?= poppy
SYNTHESIS   ?= gatesyn
ROUTER      ?= laypnr
EQUIVALENCE ?= eqcheck

SIM_TOOLS   := $(SIMULATOR)
ELAB_TOOLS  := $(SYNTHESIS)
SYNTH_TOOLS := $(SYNTHESIS)
PNR_TOOLS   := $(SYNTHESIS) $(ROUTER) $(EQUIVALENCE)

# ---- Simulation ----
# $(call sim_command,FILE_LIST,TOP,TEST,SEED,PARAMETERS,DUT)
# A DUT module name starts that module's registers and memories from random
# values drawn from the seed. STOP_AT_FIRST_ERROR ends a run at its first
# $error or failed assertion, which the mutant runs use. Every run takes one
# thread, because make runs many at once and the simulator's default of
# several threads took about a third more CPU time for the same run on eight
# cores (trk smoke, 35 to 37 s against 26 to 27 s).
STOP_AT_FIRST_ERROR ?=

sim_command = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(4) +TEST=$(3) +SEED=$(4) --threads 1 \
              $(addprefix -G,$(5)) \
              $(if $(6),--two-state=random:$(4) --two-state-module $(6)) \
              $(if $(STOP_AT_FIRST_ERROR),--stop-after-errors 1)

# $(call gl_sim_command,FILE_LIST,NETLIST,CELL_MODELS,TOP,TEST,SEED,PARAMETERS)
# A synthesized netlist runs in four states from unknown values, with the
# cell models' timing paths and checks left out. The cell models carry a
# time unit and the testbench none, so one is given for the testbench.
gl_sim_command = $(SIMULATOR) sim -nospecify --timescale 1ps/1ps \
                 -f $(1) $(2) $(3) --top $(4) --seed $(6) +TEST=$(5) +SEED=$(6) \
                 $(addprefix -G,$(7))

# ---- Elaboration checks ----
# $(call elab_command,TOP,FILE_LISTS,MACRO_SOURCES,MACROS,PARAMETERS)
# Macro models are read as trusted text and kept as black boxes, so only the
# project's own logic is judged.
elab_command = $(SYNTHESIS) lint --top $(1) --rules chip --no-latches \
               $(addprefix --ours ,$(3)) $(addprefix --blackbox ,$(4)) \
               $(addprefix -G,$(5)) $(addprefix -f ,$(2))

# ---- Synthesis ----
# $(call synth_command,TOP,FILE_LISTS,PARAMETERS,OUTPUT_DIR)
synth_command = SYNTH_TOP='$(1)' \
                SYNTH_FILE_LISTS='$(2)' \
                SYNTH_PARAMETERS='$(3)' \
                SYNTH_OUT='$(4)' \
                SYNTH_CELL_LIBS='$(CELL_LIBS_WC)' \
                SYNTH_MACRO_LIBS='$(MACRO_LIBS)' \
                SYNTH_MACROS='$(MACROS)' \
                SYNTH_DONT_USE='$(DONT_USE_CELLS)' \
                SYNTH_TIE_CELLS='$(TIE_CELLS)' \
                SYNTH_RESET='$(RESET_PORT)' \
                SYNTH_SDC='$(SDC_FILE)' \
                SYNTH_THREADS='$(THREADS)' \
                $(SYNTHESIS) $(TOOLS_DIR)/synth.tcl

# $(call synth_netlist,OUTPUT_DIR,TOP)
synth_netlist = $(1)/$(2).v

# ---- Reference for equivalence ----
# $(call reference_command,TOP,FILE_LISTS,PARAMETERS,OUTPUT)
reference_command = $(SYNTHESIS) ref --top $(1) \
                    $(addprefix --lib ,$(CELL_LIBS_WC) $(MACRO_LIBS)) \
                    $(addprefix -G,$(3)) $(addprefix -f ,$(2)) \
                    --findings $(4).found -o $(4)

# ---- Place and route ----
# $(call pnr_command,WORK_DIR,NETLIST,TOP)
# The stock flow runs serially (-j1) whatever the outer make's job count,
# because some of its steps write a second file that a later rule needs.
pnr_command = $(MAKE) -j1 -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
              LAYOUT_TOP=$(3) \
              WORK_HOME=$(abspath $(1)) \
              OPENROAD_EXE=$(shell command -v $(ROUTER)) \
              SYNTH_NETLIST_FILES=$(abspath $(2)) \
              NUM_CORES=$(THREADS)

# $(call pnr_netlist,WORK_DIR,TOP)
pnr_netlist = $(1)/results/asap7/$(2)/base/6_final.v

# $(call signoff_command,WORK_DIR,TOP)
# The routed layout is timed again at both corners and its router checks are
# read back, and the script exits 1 on any failed check.
signoff_command = LAYOUT_DIR=$(abspath $(1)) LAYOUT_TOP=$(2) \
                  LAYOUT_SDC=$(abspath $(SDC_FILE)) \
                  WC_LIBS='$(CELL_LIBS_WC) $(MACRO_LIBS)' \
                  BC_LIBS='$(CELL_LIBS_BC) $(MACRO_LIBS)' \
                  $(ROUTER) -exit -no_init $(abspath $(SIGNOFF_SCRIPT))

# ---- Equivalence ----
# $(call equivalence_command,CHECK_DIR,REFERENCE,NETLIST,STAGES,TOP)
# The checker refuses inputs in its own folder and paths through links, so
# its inputs are copied one folder below the folder it runs in.
equivalence_command = rm -rf $(1)/in && mkdir -p $(1)/in && \
                      cp $(2) $(1)/in/reference.v && \
                      cp $(2).boxes $(1)/in/reference.v.boxes && \
                      cp $(3) $(1)/in/netlist.v && \
                      cp -r $(4) $(1)/in/stages && \
                      $(TOOLS_DIR)/eqcheck_job.sh $(5) $(CLOCK_PORT) \
                      $(CELL_LIBS_WC) $(MACRO_LIBS) > $(1)/job.yaml && \
                      cd $(1) && $(EQUIVALENCE) --config job.yaml
