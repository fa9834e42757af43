# Andalusite-GNN build and test targets

BUILD ?= build
SEED ?= 1
TAGS ?= ci
JOBS ?= $(shell nproc)
PYTHON ?= python3

include tools/tools.mk

RTL_F := rtl/gna.f
CHECK_F := rtl/gna_checkers.f
TB_F := dv/tb/tb.f
SYSTEM_TB_F := dv/tb_system/system_tb.f
SUBGRAPH_F := rtl/subgraph/subgraph.f
SUBGRAPH_CHECK_F := rtl/subgraph/subgraph_checkers.f
SUBGRAPH_TB_F := dv/tb_subgraph/tb.f
SUBGRAPH_UNITS := gna_subgraph_cmd gna_subgraph_walk gna_subgraph_fetch gna_subgraph_table \
  gna_subgraph_write
SUBGRAPH_TOPS := $(SUBGRAPH_UNITS) gna_subgraph_top

# Lint waivers of each subgraph top. The package waivers hold wherever the
# subgraph list is read. A unit linted alone has interface ports with no other
# end, and its own file waives only those, so none of them reaches the top.
lint_waivers_subgraph := rtl/lint/subgraph_pkg_waivers.vlt
lint_waivers_gna_subgraph_table := $(lint_waivers_subgraph) rtl/lint/subgraph_table_waivers.vlt
lint_waivers_gna_subgraph_write := $(lint_waivers_subgraph) rtl/lint/subgraph_write_waivers.vlt
lint_waivers_gna_subgraph_walk := $(lint_waivers_subgraph) rtl/lint/subgraph_walk_waivers.vlt
lint_waivers_gna_subgraph_fetch := $(lint_waivers_subgraph) rtl/lint/subgraph_write_waivers.vlt \
  rtl/lint/subgraph_fetch_waivers.vlt
lint_waivers_gna_subgraph_cmd := $(lint_waivers_subgraph) rtl/lint/subgraph_cmd_waivers.vlt
lint_waivers_gna_subgraph_top := $(lint_waivers_subgraph) rtl/lint/subgraph_top_waivers.vlt

.PHONY: ci lint elab elab-gates test test-all unit formal synth pnr gl clean

ci: lint elab-gates formal coverage coverage-subgraph mutants test

# Testbench builds that slang reads besides the shipped design: the top-level
# testbench and the unit testbenches as the simulator builds them
SLANG_BENCHES := gna_tb gna_mem_tb gna_fifo_tb gna_simd_core_tb gna_sampler_tb gna_subgraph_table_tb \
  gna_subgraph_write_tb gna_subgraph_walk_tb gna_subgraph_fetch_tb gna_subgraph_cmd_tb gna_subgraph_tb \
  gna_system_tb gna_gl
slang_gna_tb := --top gna_tb -f $(RTL_F) -f $(CHECK_F) -f $(TB_F)
slang_gna_mem_tb := --top gna_mem_tb -f dv/unit/mem/mem.f
slang_gna_fifo_tb := --top gna_fifo_tb -f dv/unit/fifo/fifo.f
slang_gna_simd_core_tb := --top gna_simd_core_tb -f dv/unit/simd/simd.f
slang_gna_sampler_tb := --top gna_sampler_tb -f dv/unit/sampler/sampler.f
slang_gna_subgraph_table_tb := --top gna_subgraph_table_tb -f dv/unit/subgraph_table/subgraph_table.f
slang_gna_subgraph_write_tb := --top gna_subgraph_write_tb -f dv/unit/subgraph_write/subgraph_write.f
slang_gna_subgraph_walk_tb := --top gna_subgraph_walk_tb -f dv/unit/subgraph_walk/subgraph_walk.f
slang_gna_subgraph_fetch_tb := --top gna_subgraph_fetch_tb -f dv/unit/subgraph_fetch/subgraph_fetch.f
slang_gna_subgraph_tb := --top gna_subgraph_tb -f $(SUBGRAPH_F) -f $(SUBGRAPH_CHECK_F) -f $(SUBGRAPH_TB_F)
slang_gna_subgraph_cmd_tb := --top gna_subgraph_cmd_tb -f dv/unit/subgraph_cmd/subgraph_cmd.f
slang_gna_system_tb := --top gna_system_tb -f $(RTL_F) -f $(CHECK_F) -f $(SUBGRAPH_F) \
  -f $(SUBGRAPH_CHECK_F) -f $(SYSTEM_TB_F)

# Read the gate-level bench with the RTL top in place of the netlist, which
# only synthesis makes and which needs the platform's cell models that slang
# refuses. The RTL places no macros without GNA_ASAP7, so each macro model is
# elaborated as a top of its own.
slang_gna_gl := --top gna_tb \
  $(addprefix --top ,$(basename $(notdir $(wildcard dv/gl/fakeram7_*.sv dv/gl/fakeregfile_*.sv)))) \
  -f $(RTL_F) -f dv/gl/gl.f

# Verilator and slang on the shipped design, on each subgraph unit and on the
# subgraph top, checkers included, then slang on every testbench build. The
# subgraph units are linted as tops of their own, with interface ports that
# slang accepts only when told.
lint:
	@echo "lint: verilator -Wall"
	verilator --lint-only -Wall -Wno-fatal --top-module gna_top rtl/lint/waivers.vlt -f $(RTL_F) -f $(CHECK_F) 2>&1 | tee $(BUILD)/lint-verilator.log; \
	  ! grep -q '^%\(Warning\|Error\)' $(BUILD)/lint-verilator.log
	@echo "lint: slang"
	slang --top gna_top -f $(RTL_F) -f $(CHECK_F)
	@$(foreach top,$(SUBGRAPH_TOPS),echo "lint: verilator -Wall on $(top)"; \
	  verilator --lint-only -Wall -Wno-fatal --top-module $(top) $(lint_waivers_$(top)) \
	    -f $(SUBGRAPH_F) -f $(SUBGRAPH_CHECK_F) > $(BUILD)/lint-verilator-$(top).log 2>&1; \
	  cat $(BUILD)/lint-verilator-$(top).log; \
	  ! grep -q '^%\(Warning\|Error\)' $(BUILD)/lint-verilator-$(top).log || exit 1; \
	  echo "lint: slang on $(top)"; \
	  slang --allow-toplevel-iface-ports --top $(top) -f $(SUBGRAPH_F) -f $(SUBGRAPH_CHECK_F) || exit 1; )
	@status=0; \
	$(foreach bench,$(SLANG_BENCHES),echo "lint: slang on $(bench)"; \
	  slang $(slang_$(bench)) || { echo "lint: slang failed on $(bench)"; status=1; }; ) \
	exit $$status

$(BUILD):
	mkdir -p $(BUILD)

lint elab test unit formal: | $(BUILD)

# Synthesis read of the whole design, then of each subgraph unit alone and of
# the subgraph top
elab:
	@echo "elab: synthesis lint of gna_top"
	$(ELAB_CMD) > $(BUILD)/elab.log 2>&1; status=$$?; cat $(BUILD)/elab.log; exit $$status
	@$(foreach top,$(SUBGRAPH_TOPS),echo "elab: synthesis lint of $(top)"; \
	  $(call elab_subgraph_cmd,$(top)) > $(BUILD)/elab-$(top).log 2>&1; status=$$?; \
	  cat $(BUILD)/elab-$(top).log; [ $$status = 0 ] || exit $$status; )

# Trace each register that the synthesis lint finds clocking a block to the
# clock-gate enables that it reaches
elab-gates: elab
	@echo "elab-gates: clock-gate enables behind the synthesis lint warnings"
	$(ELAB_GATES_CMD)
	@echo "elab-gates: the same for gna_subgraph_top"
	$(ELAB_GATES_SUBGRAPH_CMD)

$(BUILD)/tb.f: FORCE | $(BUILD)
	$(PYTHON) dv/flatten_filelist.py $(RTL_F) $(CHECK_F) $(TB_F) > $@

$(BUILD)/tb_subgraph.f: FORCE | $(BUILD)
	$(PYTHON) dv/flatten_filelist.py $(SUBGRAPH_F) $(SUBGRAPH_CHECK_F) $(SUBGRAPH_TB_F) > $@

# Both blocks with their checkers, each source once
$(BUILD)/system_tb.f: FORCE | $(BUILD)
	$(PYTHON) dv/flatten_filelist.py $(RTL_F) $(CHECK_F) $(SUBGRAPH_F) $(SUBGRAPH_CHECK_F) \
	  $(SYSTEM_TB_F) | awk '!seen[$$0]++' > $@

FORCE:

# Self-checking tests of the fast set, the subgraph engine's and the system's included
test: $(BUILD)/tb.f $(BUILD)/tb_subgraph.f $(BUILD)/system_tb.f unit
	SIM_CMD="$(SIM_CMD_PREFIX)" SUBGRAPH_SIM_CMD="$(SUBGRAPH_SIM_CMD_PREFIX)" SYSTEM_SIM_CMD="$(SYSTEM_SIM_CMD)" $(PYTHON) dv/run_tests.py --tag $(TAGS) -j $(JOBS) --build $(BUILD)/tests

# Every defined case
test-all: $(BUILD)/tb.f $(BUILD)/tb_subgraph.f $(BUILD)/system_tb.f
	SIM_CMD="$(SIM_CMD_PREFIX)" SUBGRAPH_SIM_CMD="$(SUBGRAPH_SIM_CMD_PREFIX)" SYSTEM_SIM_CMD="$(SYSTEM_SIM_CMD)" $(PYTHON) dv/run_tests.py --all --exclude-tag dataset_full -j $(JOBS) --build $(BUILD)/tests

# Cases that measure the performance targets
perf: $(BUILD)/tb.f $(BUILD)/tb_subgraph.f
	SIM_CMD="$(SIM_CMD_PREFIX)" SUBGRAPH_SIM_CMD="$(SUBGRAPH_SIM_CMD_PREFIX)" $(PYTHON) dv/run_tests.py --tag perf -j $(JOBS) --build $(BUILD)/tests

# Whole dataset-shaped graphs in both job orders, too long for the fast set
datasets: $(BUILD)/tb.f
	SIM_CMD="$(SIM_CMD_PREFIX)" $(PYTHON) dv/run_tests.py --tag dataset_full -j $(JOBS) --build $(BUILD)/tests

# Deliberate test bugs, each against its catching test
mutants: | $(BUILD)
	SIM_CMD_FILELIST="$(SIM_CMD_FILELIST)" SIM_UNIT_CMD="$(SIM_UNIT_CMD)" \
	  $(PYTHON) dv/mutants/run.py --build $(BUILD)/mutants

# Unit testbenches of the memory interface, the FIFO, the SIMD core, the
# sampler and the subgraph units, all but the first two both from reset alone
# and from a random start state
UNIT_SEEDS ?= 1 2 3

# Benches run from reset and from a random start state: top, file list and the
# module that starts at random
UNIT_RANDOM_BENCHES := gna_simd_core_tb:dv/unit/simd/simd.f:gna_simd_core \
  gna_sampler_tb:dv/unit/sampler/sampler.f:gna_sampler \
  gna_subgraph_table_tb:dv/unit/subgraph_table/subgraph_table.f:gna_subgraph_table \
  gna_subgraph_write_tb:dv/unit/subgraph_write/subgraph_write.f:gna_subgraph_write \
  gna_subgraph_walk_tb:dv/unit/subgraph_walk/subgraph_walk.f:gna_subgraph_walk \
  gna_subgraph_fetch_tb:dv/unit/subgraph_fetch/subgraph_fetch.f:gna_subgraph_fetch \
  gna_subgraph_cmd_tb:dv/unit/subgraph_cmd/subgraph_cmd.f:gna_subgraph_cmd

unit:
	@status=0; \
	echo "unit: gna_mem_tb seed $(SEED)"; \
	$(call sim_run,dv/unit/mem/mem.f,gna_mem_tb,$(SEED)) || { echo "unit: gna_mem_tb failed"; status=1; }; \
	echo "unit: gna_fifo_tb seed $(SEED)"; \
	$(call sim_run,dv/unit/fifo/fifo.f,gna_fifo_tb,$(SEED)) || { echo "unit: gna_fifo_tb failed"; status=1; }; \
	for bench in $(UNIT_RANDOM_BENCHES); do \
	  top=$${bench%%:*}; rest=$${bench#*:}; list=$${rest%%:*}; module=$${rest#*:}; \
	  for seed in $(UNIT_SEEDS); do \
	    for start in reset random; do \
	      log=$(BUILD)/unit-$$module-$$start-$$seed.log; \
	      state=; if [ $$start = random ]; then state="$(call sim_random_state,$$seed,$$module)"; fi; \
	      echo "unit: $$top seed $$seed from $$start, log in $$log"; \
	      $(call sim_run,$$list,$$top,$$seed) $$state > $$log 2>&1; result=$$?; \
	      grep -E '^(PASS|FAIL|ERROR)' $$log; \
	      if [ $$result -ne 0 ] || ! grep -q "^PASS $$top" $$log; then \
	        echo "unit: $$top seed $$seed from $$start failed"; status=1; fi; \
	    done; \
	  done; \
	done; \
	exit $$status

# Proofs at small sizes
formal:
	cd formal/abc && sby -f abc.sby -d $(CURDIR)/$(BUILD)/formal/abc
	cd formal/sched && for task in prove prove_full cover; do \
	  sby -f sched_split.sby -d $(CURDIR)/$(BUILD)/formal/sched_$$task $$task || exit 1; done
	cd formal/mem && sby -f id_pool.sby -d $(CURDIR)/$(BUILD)/formal/id_pool prove
	cd formal/comb && for task in prove prove_small cover_groups cover_early cover_hold; do \
	  sby -f feed.sby -d $(CURDIR)/$(BUILD)/formal/feed_$$task $$task || exit 1; done
	cd formal/subgraph && for task in prove cover; do \
	  sby -f table.sby -d $(CURDIR)/$(BUILD)/formal/table_$$task $$task || exit 1; done

# Units that gna_top and gna_subgraph_top keep apart in synthesis. A top that
# is itself one of its block's units is built whole.
SYNTH_UNITS ?= gna_cmd gna_mem gna_edge gna_sched gna_gather gna_simd gna_abc gna_comb
SYNTH_SUBGRAPH_UNITS ?= $(SUBGRAPH_UNITS)

# Layout units built from a module of another name at parameters of their
# own. gna_subgraph_mem is gna_mem in the subgraph engine's shape, with the
# reader count that the package gives gna_subgraph_top.
module_gna_subgraph_mem := gna_mem
parameters_gna_subgraph_mem := NumReaders=gna_subgraph_regs_pkg::SgReaders

# Tops and layout units of the subgraph engine, which read its own list. Every
# other top reads the GNN engine's list.
SUBGRAPH_BUILDS := $(SUBGRAPH_TOPS) gna_subgraph_mem

# Design list, kept units, module and parameters of one top or layout unit,
# as $(call synth_files,TOP) and so on. A unit of another module is built whole.
synth_files = $(if $(filter $(1),$(SUBGRAPH_BUILDS)),$(SUBGRAPH_F),$(RTL_F))
synth_units = $(if $(module_$(1)),,$(if $(filter $(1),$(SUBGRAPH_BUILDS)),$(SYNTH_SUBGRAPH_UNITS),$(SYNTH_UNITS)))
synth_module = $(or $(module_$(1)),$(1))
synth_parameters = $(parameters_$(1))

# Both blocks, each unit alone and each top whole
SYNTH_TOPS ?= $(SYNTH_UNITS) $(SUBGRAPH_UNITS) gna_subgraph_mem gna_subgraph_top gna_top

# Full-size synthesis and timing, see tools/README.rst
synth: | $(BUILD)
	@$(SYNTH_CMD)

# Synthesis, placement and routing of each unit of both blocks, and the
# release check of every layout, see tools/README.rst. Each unit is synthesized
# whole, so the units of a layout may also be modules within a unit. gna_simd
# and gna_comb are too large for one layout and are laid out by their modules
# at their shipped parameters.
PNR_UNITS ?= gna_cmd gna_abc gna_mem gna_sched gna_edge gna_gather \
  gna_simd_core gna_simd_merge gna_simd_requant gna_simd_bias gna_simd_final \
  gna_comb_pe gna_comb_lane gna_comb_loader gna_comb_sched gna_comb_fetch \
  gna_comb_bypass gna_comb_deskew gna_comb_out gna_comb_wbuf gna_comb_param \
  gna_comb_array gna_comb_skew gna_comb_hold \
  $(SUBGRAPH_UNITS) gna_subgraph_mem

pnr: SYNTH_UNITS = $(PNR_UNITS)
pnr: SYNTH_SUBGRAPH_UNITS = $(PNR_UNITS)
pnr: | $(BUILD)
	@mkdir -p $(PNR_DIR)
	@$(PNR_CMD)

# One top-level case on the synthesized netlist of gna_top, from X, with the
# check that the control outputs are known after reset, see dv/gl/README.rst
GL_DIR := $(BUILD)/gl
GL_NETLIST ?= $(SYNTH_DIR)/gna_top/gna_top.v
GL_CASE ?= dims_16
GL_TIMEOUT ?= 3600

gl: | $(BUILD)
	@for file in $(GL_NETLIST) $(GL_CELL_MODELS); do \
	  test -f $$file || { echo "gl: missing $$file (the netlist comes from make synth)"; exit 1; }; \
	done
	mkdir -p $(GL_DIR)
	$(PYTHON) dv/flatten_filelist.py dv/gl/gl.f > $(GL_DIR)/tb.f
	printf '%s\n' $(abspath $(GL_NETLIST)) $(GL_CELL_MODELS) >> $(GL_DIR)/tb.f
	SIM_CMD="$(GL_SIM_CMD)" $(PYTHON) dv/run_tests.py $(GL_CASE) --no-model-check \
	  --timeout $(GL_TIMEOUT) --build $(GL_DIR)/tests
	@start=$$(grep '^GL start' $(GL_DIR)/tests/$(GL_CASE)/sim.log); \
	echo "gl: $${start:-no start line of the known-output check}"; \
	echo "$$start" | grep -Eq ': [1-9][0-9]* of ' || \
	  { echo "gl: the run did not start from X"; exit 1; }; \
	line=$$(grep '^GL known outputs' $(GL_DIR)/tests/$(GL_CASE)/sim.log); \
	echo "gl: $${line:-no result line of the known-output check}"; \
	echo "$$line" | grep -Eq ': [1-9][0-9]* cycles checked after reset, 0 with ' || \
	  { echo "gl: known-output check failed"; exit 1; }

# Equivalence of each unit's synthesized and routed netlists with the RTL,
# guided by the stages of a synthesis of the unit, see tools/README.rst. Each
# unit is synthesized whole, as for the layout.
EQ_DIR := $(BUILD)/eq
EQ_UNITS ?= $(or $(PNR_UNITS),gna_cmd gna_mem gna_abc gna_sched gna_edge gna_gather)
EQ_LAYOUT_DIR ?= $(BUILD)/layout/results/asap7
EQ_NETLISTS ?= synthesized=$(SYNTH_DIR)/{unit}/{unit}.v \
  routed=$(EQ_LAYOUT_DIR)/{unit}/base/6_final.v
EQ_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv) tools/synth.tcl $(SYNTH_SDC)

.PHONY: eqcheck

$(EQ_DIR)/synth/%/stages/hints.lec: $(EQ_SOURCES)
	rm -rf $(EQ_DIR)/synth/$*/stages
	$(MAKE) --no-print-directory synth SYNTH_TOPS=$* SYNTH_UNITS=$* SYNTH_SUBGRAPH_UNITS=$* \
	  SYNTH_DIR=$(EQ_DIR)/synth SYNTH_STAGES=yes

eqcheck: $(foreach unit,$(EQ_UNITS),$(EQ_DIR)/synth/$(unit)/stages/hints.lec)
	$(call eq_run,$(EQ_DIR),$(EQ_UNITS),$(EQ_NETLISTS),$(EQ_DIR)/synth/{unit}/stages)

# Equivalence of the glue of gna_simd, gna_comb and gna_top: the clock gates,
# the copies of the pass control and the wiring between modules. Each top is
# synthesized with the modules of EQ_BOXES_<top> as black boxes, and the
# synthesized netlist is proved equal to the RTL with the boxes compared at
# their pins, see tools/README.rst. The glue has no layout of its own.
EQ_GLUE_DIR := $(BUILD)/eq-glue
EQ_GLUE_TOPS ?= gna_simd gna_comb gna_top
EQ_GLUE_WALL ?= 1800
EQ_BOXES_gna_simd := gna_simd_core gna_simd_merge gna_simd_final gna_simd_bias
EQ_BOXES_gna_comb := gna_comb_loader gna_comb_wbuf gna_comb_param gna_comb_fetch gna_comb_sched \
  gna_comb_skew gna_comb_array gna_comb_lane gna_comb_deskew gna_comb_bypass gna_comb_out
EQ_BOXES_gna_top := gna_cmd gna_mem gna_edge gna_sched gna_gather gna_simd gna_abc gna_comb
EQ_GLUE_BOXES = $(foreach top,$(EQ_GLUE_TOPS),$(addprefix $(top)=,$(EQ_BOXES_$(top))))

.PHONY: eqcheck-glue

$(EQ_GLUE_DIR)/synth/%/stages/hints.lec: $(EQ_SOURCES) Makefile
	rm -rf $(EQ_GLUE_DIR)/synth/$*
	$(MAKE) --no-print-directory synth SYNTH_TOPS=$* SYNTH_UNITS=$* SYNTH_DIR=$(EQ_GLUE_DIR)/synth \
	  SYNTH_STAGES=yes "SYNTH_BLACKBOXES=$(EQ_BOXES_$*)"

eqcheck-glue: EQ_WALL = $(EQ_GLUE_WALL)
eqcheck-glue: $(foreach top,$(EQ_GLUE_TOPS),$(EQ_GLUE_DIR)/synth/$(top)/stages/hints.lec)
	$(call eq_run,$(EQ_GLUE_DIR),$(EQ_GLUE_TOPS),synthesized=$(EQ_GLUE_DIR)/synth/{unit}/{unit}.v,$(EQ_GLUE_DIR)/synth/{unit}/stages,$(EQ_GLUE_BOXES))

# Line and branch coverage of every case in a Verilator build, see dv/coverage/.
# A failing case fails the target once the report is written.
COV_DIR := $(BUILD)/cov
COV_BIN := $(COV_DIR)/obj/gna_tb_cov
COV_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv $(TB_F) dv/tb/*.sv)

.PHONY: coverage

$(COV_BIN): $(COV_SOURCES)
	mkdir -p $(COV_DIR)
	$(PYTHON) dv/flatten_filelist.py $(RTL_F) $(CHECK_F) $(TB_F) > $(COV_DIR)/tb.f
	verilator --binary --timing --assert --coverage-line --coverage-user --x-initial unique \
	  -j $(JOBS) -f $(COV_DIR)/tb.f --top-module gna_tb -Mdir $(COV_DIR)/obj -o gna_tb_cov

coverage: $(COV_BIN)
	rm -rf $(COV_DIR)/tests
	status=0; \
	SIM_CMD="$(abspath $(COV_BIN)) +verilator+rand+reset+2 +verilator+seed+{seed}" \
	  $(PYTHON) dv/run_tests.py --all --exclude-tag dataset_full --exclude-tag subgraph \
	  --exclude-tag system -j $(JOBS) \
	  --build $(COV_DIR)/tests || status=1; \
	$(PYTHON) dv/coverage/cov_report.py --exclude dv/coverage/exclusions.txt \
	  --binary $(COV_BIN) --out $(COV_DIR)/report $(COV_DIR)/tests || status=1; \
	exit $$status

# The subgraph engine's cases in a Verilator build of its testbench, with the
# same coverage report and target, and failing on a failing case as well
COV_SUBGRAPH_BIN := $(COV_DIR)/obj_subgraph/gna_subgraph_tb_cov
COV_SUBGRAPH_SOURCES := $(wildcard rtl/subgraph/*.f rtl/subgraph/*.sv rtl/if/*.sv rtl/lib/*.sv \
  $(SUBGRAPH_TB_F) dv/tb_subgraph/*.sv dv/tb/*.sv)

.PHONY: coverage-subgraph

$(COV_SUBGRAPH_BIN): $(COV_SUBGRAPH_SOURCES)
	mkdir -p $(COV_DIR)
	$(PYTHON) dv/flatten_filelist.py $(SUBGRAPH_F) $(SUBGRAPH_CHECK_F) $(SUBGRAPH_TB_F) > $(COV_DIR)/tb_subgraph.f
	verilator --binary --timing --assert --coverage-line --coverage-user --x-initial unique \
	  -j $(JOBS) -f $(COV_DIR)/tb_subgraph.f --top-module gna_subgraph_tb -Mdir $(COV_DIR)/obj_subgraph \
	  -o gna_subgraph_tb_cov

coverage-subgraph: $(COV_SUBGRAPH_BIN)
	rm -rf $(COV_DIR)/subgraph-tests
	status=0; \
	SUBGRAPH_SIM_CMD="$(abspath $(COV_SUBGRAPH_BIN)) +verilator+rand+reset+2 +verilator+seed+{seed}" \
	  $(PYTHON) dv/run_tests.py --tag subgraph --exclude-tag perf -j $(JOBS) \
	  --build $(COV_DIR)/subgraph-tests || status=1; \
	$(PYTHON) dv/coverage/cov_report.py --binary $(COV_SUBGRAPH_BIN) --out $(COV_DIR)/subgraph-report \
	  $(COV_DIR)/subgraph-tests || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)
