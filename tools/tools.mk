# Commands of the simulator, synthesis, layout and equivalence tools
#
# Everything that names these tools stays in this folder, so a change of
# tools touches only tools/.

SIM_TOOL ?= poppy
SYNTH_TOOL ?= gatesyn
PNR_TOOL ?= laypnr
EQ_TOOL ?= eqcheck

# Compile and run one simulation: $(call sim_run,FILELIST,TOP,SEED)
sim_run = $(SIM_TOOL) sim -f $(1) --top $(2) --seed $(3) --cache $(BUILD)/sim-cache

# Prefix that the test runner completes with plusargs
SIM_CMD_PREFIX = $(SIM_TOOL) sim -f $(abspath $(BUILD)/tb.f) --top gna_tb --cache $(abspath $(BUILD)/sim-cache) $(SIM_RANDOM_STATE)

# Prefix of the system testbench, both blocks from a random start state
SYSTEM_SIM_CMD = $(SIM_TOOL) sim -f $(abspath $(BUILD)/system_tb.f) --top gna_system_tb \
  --cache $(abspath $(BUILD)/sim-cache-system) --two-state=random:$(SEED) \
  --two-state-module gna_top --two-state-module gna_subgraph_top

# Random start state for the design under test
SIM_RANDOM_STATE = --two-state=random:$(SEED) --two-state-module gna_top

# The same for the subgraph engine's testbench, from a random state of its top
SUBGRAPH_SIM_CMD_PREFIX = $(SIM_TOOL) sim -f $(abspath $(BUILD)/tb_subgraph.f) --top gna_subgraph_tb \
  --cache $(abspath $(BUILD)/sim-cache) $(call sim_random_state,$(SEED),gna_subgraph_top)

# Random start state of one module of a unit bench: $(call sim_random_state,SEED,MODULE)
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# Synthesis lint: no latches, loops, undriven or multiply driven nets
ELAB_CMD = $(SYNTH_TOOL) lint --top gna_top --rules chip --no-latches --blackbox gna_clock_gate -f rtl/gna.f

# The same synthesis lint of one subgraph unit or of the subgraph top, from
# the subgraph design list: $(call elab_subgraph_cmd,TOP)
elab_subgraph_cmd = $(SYNTH_TOOL) lint --top $(1) --rules chip --no-latches \
  --blackbox gna_clock_gate -f rtl/subgraph/subgraph.f

# Trace every SV-258 register of the lint to the clock-gate enables that it
# reaches, with the full list from the findings of gatesyn ref and the cones
# from Yosys. Fails on a register that reaches no gate enable.
ELAB_GATES_CMD = $(PYTHON) tools/lint_gates.py --lint-log $(BUILD)/elab.log \
  --build $(BUILD)/lint-gates --synth-tool $(SYNTH_TOOL)

# The same trace for the subgraph engine's top
ELAB_GATES_SUBGRAPH_CMD = $(PYTHON) tools/lint_gates.py --lint-log $(BUILD)/elab-gna_subgraph_top.log \
  --build $(BUILD)/lint-gates-subgraph --filelist rtl/subgraph/subgraph.f --top gna_subgraph_top \
  --synth-tool $(SYNTH_TOOL)

# Full-size synthesis and timing at the slow corner, in ps. Each top in
# SYNTH_TOPS is built alone, from the design list of $(call synth_files,TOP)
# with the units of $(call synth_units,TOP) kept apart, and its netlist is
# module $(call synth_module,TOP) at $(call synth_parameters,TOP), all given in
# the Makefile.
SYNTH_SDC ?= syn/gna_top.sdc
SYNTH_BLACKBOXES ?=
# Register arrays up to this size are built from flip-flops, and a larger one
# stops synthesis, so every larger array goes through the RAM wrappers
SYNTH_MEMORY_LIMIT ?= 4096
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_THREADS ?= $(shell nproc)
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_SLOW_LIBS = $(addprefix $(SYNTH_PLATFORM)/lib/NLDM/asap7sc7p5t_, \
  SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(sort $(wildcard $(SYNTH_PLATFORM)/lib/NLDM/fakeram7_*.lib \
  $(SYNTH_PLATFORM)/lib/NLDM/fakeregfile_*.lib))
SYNTH_LEFS = $(SYNTH_PLATFORM)/lef/asap7_tech_1x_201209.lef \
  $(SYNTH_PLATFORM)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(sort $(wildcard $(SYNTH_PLATFORM)/lef/fakeram7_*.lef $(SYNTH_PLATFORM)/lef/fakeregfile_*.lef))
SYNTH_DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF*
# With yes, each top also keeps the inner stages of synthesis in stages/,
# which guide the equivalence checker and leave the netlist as it is
SYNTH_STAGES ?= no
synth_run = GNA_SDC_UNIT=$(1) $(SYNTH_TOOL) tools/synth.tcl top=$(call synth_module,$(1)) \
  files=$(call synth_files,$(1)) "parameters=$(call synth_parameters,$(1))" sdc=$(SYNTH_SDC) \
  out=$(SYNTH_DIR)/$(1) netlist=$(SYNTH_DIR)/$(1)/$(1).v threads=$(SYNTH_THREADS) defines=GNA_ASAP7 \
  "units=$(call synth_units,$(1))" "blackboxes=$(SYNTH_BLACKBOXES)" memory_limit=$(SYNTH_MEMORY_LIMIT) \
  "libs=$$synth_libs" "lefs=$$synth_lefs" "dont_use=$(SYNTH_DONT_USE)" \
  $(if $(filter yes,$(SYNTH_STAGES)),stages=$(SYNTH_DIR)/$(1)/stages)
# Set the shell variables of the library and layout lists once, because the
# commands of every top together would pass the system's limit of 128 KiB on
# one argument
synth_lists = synth_libs="$(SYNTH_SLOW_LIBS) $(SYNTH_MACRO_LIBS)"; synth_lefs="$(SYNTH_LEFS)"
SYNTH_CMD = built=; failed=; $(synth_lists); \
  $(foreach top,$(SYNTH_TOPS), \
    mkdir -p $(SYNTH_DIR)/$(top) && echo "synth: $(top), log in $(SYNTH_DIR)/$(top)/synth.log"; \
    if $(call synth_run,$(top)) > $(SYNTH_DIR)/$(top)/synth.log 2>&1; then \
      grep -E '^synth:|FLOW-04[024]' $(SYNTH_DIR)/$(top)/synth.log; built="$$built $(top)"; \
    else \
      tail -n 20 $(SYNTH_DIR)/$(top)/synth.log; failed="$$failed $(top)"; \
    fi;) \
  if [ -n "$$built" ]; then tclsh tools/synth_summary.tcl $(SYNTH_DIR) $$built; fi; \
  if [ -n "$$failed" ]; then echo "synth: failed:$$failed"; exit 1; fi

# Equivalence of synthesized and routed netlists with the RTL, read with the
# RAM macros and clock gates of ASAP7, the macros as black boxes. Each proof
# runs with EQ_THREADS threads, within EQ_WALL seconds and EQ_MEMORY GB.
EQ_CLOCKS ?= clk_i
EQ_THREADS ?= 2
EQ_WALL ?= 3600
EQ_MEMORY ?= 8
# $(call eq_run,WORK,UNITS,KIND=NETLIST ..,STAGES[,UNIT=BLACKBOX ..]), with {unit} in the paths.
# Each unit is read from its own design list as its module and parameters.
eq_run = $(PYTHON) tools/eqcheck.py --out $(1) --units $(2) $(addprefix --netlist ,$(3)) --stages $(4) \
  $(addprefix --blackbox ,$(5)) \
  $(foreach unit,$(2),--files $(unit)=$(call synth_files,$(unit)) --module $(unit)=$(call synth_module,$(unit)) \
    $(addprefix --parameter $(unit)=,$(call synth_parameters,$(unit)))) \
  --define GNA_ASAP7 --libs $(SYNTH_SLOW_LIBS) --macro-libs $(SYNTH_MACRO_LIBS) \
  $(addprefix --clock ,$(EQ_CLOCKS)) --threads $(EQ_THREADS) --wall $(EQ_WALL) --memory $(EQ_MEMORY) \
  --checker $(EQ_TOOL) --synthesis $(SYNTH_TOOL)

# Simulation command that takes a file list as its last word
SIM_CMD_FILELIST = $(SIM_TOOL) sim --top gna_tb --cache $(abspath $(BUILD)/sim-cache) $(SIM_RANDOM_STATE) -f

# Simulation of a unit testbench, completed with -f LIST --top TOP --seed N +test=NAME
SIM_UNIT_CMD = $(SIM_TOOL) sim --cache $(abspath $(BUILD)/sim-cache)

# Gate-level simulation of the synthesized top: four-state from X, timing
# paths and checks off, with the platform's RVT cell models
GL_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
GL_CELL_MODELS = $(addprefix $(GL_PLATFORM)/verilog/stdcell/asap7sc7p5t_, \
  SEQ_RVT_TT_220101.v INVBUF_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v \
  AO_RVT_TT_201020.v OA_RVT_TT_201020.v)
GL_SIM_CMD = $(SIM_TOOL) sim -nospecify --timescale 1ns/1ps -f $(abspath $(BUILD)/gl/tb.f) \
  --top gna_tb --cache $(abspath $(BUILD)/gl/sim-cache)

# Layout of each unit of PNR_UNITS: synthesis as for make synth, then the
# stock flow of FLOW_HOME on the layout tool, from the synthesized netlist and
# the constraints as they are. PNR_SYNTH=0 lays out the netlists already in
# SYNTH_DIR. The check reads the flow's reports and prints the table. Each
# unit's commands are expanded by make for that unit, inside a loop of the one
# unit so that continue moves on to the next.
PNR_EXE ?= $(shell command -v $(PNR_TOOL))
PNR_DIR ?= $(BUILD)/layout
PNR_CONFIG ?= syn/pnr/config.mk
PNR_SDC ?= syn/gna_top.sdc
PNR_CORES ?= 4
PNR_SYNTH ?= 1
# Target of the flow, finish for a full layout or an earlier stage such as cts
PNR_TARGET ?= finish
# Keep the clock tree's skew within 30 ps. Unlimited, the layout tool skews the
# tree on purpose for setup, by 175 to 330 ps in the units with macros, and
# hold repair then pads nearly every short path and input by that much.
PNR_CTS_ARGS ?= -max_skew 30
pnr_results = $(abspath $(PNR_DIR))/results/asap7/$(1)/base
pnr_flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  WORK_HOME=$(abspath $(PNR_DIR)) PNR_UNIT=$(1) PNR_MODULE=$(call synth_module,$(1)) \
  PNR_NETLIST=$(abspath $(SYNTH_DIR))/$(1)/$(1).v \
  PNR_SDC=$(abspath $(PNR_SDC)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
  "CTS_ARGS=$(PNR_CTS_ARGS)" GNA_WIRING_TCL=$(abspath tools/pnr_wiring.tcl) \
  -o $(call pnr_results,$(1))/1_2_yosys.v -o $(call pnr_results,$(1))/1_2_yosys.sdc $(PNR_TARGET)
PNR_CMD = test -x "$(PNR_EXE)" || { echo "pnr: $(PNR_TOOL) not found"; exit 1; }; \
  test -f $(FLOW_HOME)/Makefile || { echo "pnr: no flow in FLOW_HOME=$(FLOW_HOME)"; exit 1; }; \
  $(synth_lists); stopped=; \
  $(foreach unit,$(PNR_UNITS),for unit in $(unit); do \
    results=$(call pnr_results,$$unit); \
    rm -rf $$results $(abspath $(PNR_DIR))/logs/asap7/$$unit/base $(abspath $(PNR_DIR))/reports/asap7/$$unit/base \
      $(abspath $(PNR_DIR))/objects/asap7/$$unit/base; \
    mkdir -p $(SYNTH_DIR)/$$unit $$results; \
    if [ "$(PNR_SYNTH)" = 1 ]; then \
      rm -f $(SYNTH_DIR)/$$unit/$$unit.v $(SYNTH_DIR)/$$unit/results.txt; \
      echo "pnr: synthesis of $$unit, log in $(SYNTH_DIR)/$$unit/synth.log"; \
      $(call synth_run,$(unit)) > $(SYNTH_DIR)/$$unit/synth.log 2>&1 || \
        { tail -n 20 $(SYNTH_DIR)/$$unit/synth.log; echo "pnr: synthesis of $$unit failed"; \
          stopped="$$stopped $$unit"; continue; }; \
      grep -E 'FLOW-04[024]' $(SYNTH_DIR)/$$unit/synth.log; \
    fi; \
    cp $(SYNTH_DIR)/$$unit/$$unit.v $$results/1_2_yosys.v && cp $(PNR_SDC) $$results/1_2_yosys.sdc || \
      { stopped="$$stopped $$unit"; continue; }; \
    echo "pnr: layout of $$unit, log in $(PNR_DIR)/$$unit.log"; \
    $(call pnr_flow,$(unit)) > $(PNR_DIR)/$$unit.log 2>&1 || \
      { tail -n 20 $(PNR_DIR)/$$unit.log; echo "pnr: layout of $$unit stopped"; stopped="$$stopped $$unit"; }; \
  done;) \
  $(PYTHON) syn/pnr/check_reports.py --work $(PNR_DIR) --synth $(SYNTH_DIR) $(PNR_UNITS); status=$$?; \
  if [ -n "$$stopped" ]; then echo "pnr: synthesis or layout stopped:$$stopped"; exit 1; fi; \
  exit $$status
