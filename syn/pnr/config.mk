# Layout of one unit in the stock flow on ASAP7
#
# PNR_UNIT names the unit and its folders, PNR_MODULE the netlist's module if
# it differs, and PNR_NETLIST the synthesized netlist. All come from the make
# call of make pnr.

export PLATFORM = asap7
export DESIGN_NAME = $(or $(PNR_MODULE),$(PNR_UNIT))
export DESIGN_NICKNAME = $(PNR_UNIT)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)
PNR_SCRIPTS = $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))

# Both corners, with the macros in each
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros that the netlist places
PNR_MACROS := $(sort $(shell grep -ohE '\<fake(ram7|regfile)_[0-9]+x[0-9]+\>' $(PNR_NETLIST)))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# Keep cells 5 um off the macros. With 2 um the detailed router leaves
# hundreds of spacing violations at the regfile macros' pins on M4.
export MACRO_PLACE_HALO = $(or $(halo_$(PNR_UNIT)),5 5)
export GDS_ALLOW_EMPTY = fake.*

# Core utilization in percent and placement density of each unit
utilization_gna_cmd = 50
utilization_gna_abc = 60
utilization_gna_mem = 30
utilization_gna_sched = 45
utilization_gna_edge = 45
utilization_gna_gather = 70
utilization_gna_simd_core = 45
utilization_gna_simd_merge = 45
utilization_gna_simd_bias = 45
utilization_gna_simd_requant = 40
# At 45 the layout of the halved row step missed hold at BC by 0.9 ps
utilization_gna_comb_out = 40
utilization_gna_comb_wbuf = 50
utilization_gna_comb_param = 45
utilization_gna_comb_lane = 40
utilization_gna_comb_loader = 30
utilization_gna_comb_sched = 30
utilization_gna_comb_bypass = 30
utilization_gna_comb_deskew = 40
utilization_gna_comb_fetch = 20
utilization_gna_comb_pe = 20
# The table's 136 macros fill most of the core. At 40 they were packed edge to
# edge and the router left 17,303 violations at their M4 pins.
utilization_gna_subgraph_table = 20
utilization_gna_subgraph_walk = 45
utilization_gna_subgraph_fetch = 35
utilization_gna_subgraph_cmd = 50
utilization_gna_subgraph_mem = 30

# Clock-tree insertion delay of the combination engine's modules in ps, the
# least at the register clock pins over WC and BC (at BC in every module), as
# described below. Each comment names the run that gave the figure, either the
# clock-tree stage of make pnr PNR_TARGET=cts at 0 or a full layout at the
# figure named. The routed tree of a full layout came out up to 41 ps shorter
# than the clock-tree stage showed, so the tree's root is delayed where it
# falls short (CLOCK_ROOT_MARGIN below).

# Layout at 221, 209.9 ps
clock_latency_gna_comb_array = 209
# Layout at 137, 136.1 ps
clock_latency_gna_comb_skew = 136
# Layout at 38, 36.2 ps
clock_latency_gna_comb_hold = 36
# Clock-tree stage at 0, 75.8 ps
clock_latency_gna_comb_deskew = 75
# Layout at 89, 83.5 ps
clock_latency_gna_comb_param = 83
# Clock-tree stage at 0, 32.6 ps
clock_latency_gna_comb_pe = 32
# Layout at 49, 46.2 ps
clock_latency_gna_comb_lane = 46
# Layout at 41, 40.9 ps
clock_latency_gna_comb_loader = 40
# Layout at 45, 44.6 ps
clock_latency_gna_comb_sched = 44
# Clock-tree stage at 0, 31.7 ps
clock_latency_gna_comb_fetch = 31
# Layout at 45, 44.6 ps
clock_latency_gna_comb_bypass = 44
# Layout at 119, 100.4 ps
clock_latency_gna_comb_out = 100
# 0.85 of the clock-tree stage at 0, 144.2 ps
clock_latency_gna_comb_wbuf = 122

density_gna_cmd = 0.60
density_gna_abc = 0.60
density_gna_mem = 0.60
density_gna_sched = 0.60
density_gna_edge = 0.60
density_gna_gather = 0.60
density_gna_subgraph_mem = 0.60

# Units whose macros are moved after macro placement so that their M4 pins
# lie between the M5 tracks
align_macros = gna_gather gna_comb_out gna_comb_wbuf gna_edge gna_sched \
  gna_subgraph_table gna_subgraph_write gna_subgraph_fetch

# Units whose regfile macros get an M5 blockage over the strip between their
# M4 pins and obstruction before global routing
block_pin_strips = gna_gather gna_comb_wbuf gna_comb_out gna_edge gna_subgraph_table \
  gna_subgraph_write gna_subgraph_fetch

# Hold repair aims 20 ps past zero in gna_gather, where detailed routing
# moved the hold of a register's path into a fakeram7 data pin by over 12 ps
hold_margin_gna_gather = 20

# A wider halo where the channels between regfile macros ran out of tracks at
# their pins
halo_gna_comb_wbuf = 10 10
halo_gna_subgraph_table = 10 10

# A wider hold margin where detailed routing took up to 17 ps of hold slack
# from the write data pins of the regfile macros
hold_margin_gna_edge = 25

# Detailed routing took over 15 ps of hold slack from the write address pins
# of the count copy's regfile macros in gna_sched
hold_margin_gna_sched = 25

# In the layout of gna_subgraph_write at 0.5 port budgets, detailed routing took
# 13 ps of hold slack from a write enable pin of a beat buffer's regfile macro
hold_margin_gna_subgraph_write = 25

# In the layout of gna_subgraph_table at 0.5 port budgets, detailed routing took
# 11.5 ps of hold slack from a data pin of a bucket RAM's regfile macro
hold_margin_gna_subgraph_table = 25

# In the layout of gna_subgraph_fetch at a margin of 25 ps, detailed routing
# took about 29 ps of hold slack from a write address pin of a regfile macro
hold_margin_gna_subgraph_fetch = 40

# Clock-tree insertion delay of each unit in ps, which the constraints give
# the port clock. Each figure is the least insertion delay at the register
# clock pins over WC and BC (at BC in every unit) of the run named above it,
# rounded down, or a share of it. The tree moves with the figure by up to
# 25 ps, so a figure from the clock-tree stage of make pnr PNR_TARGET=cts at 0,
# or from an earlier layout, can exceed the least delay of the next layout.
# The layout then delays the tree's root (CLOCK_ROOT_MARGIN below), and
# check_reports.py fails a figure still above the delay.

# 0.85 of the clock-tree stage at 0, 74.9 ps
clock_latency_gna_cmd = 63
# Layout at 117, 96.2 ps
clock_latency_gna_mem = 96
# 0.85 of the clock-tree stage at 0, 84.1 ps
clock_latency_gna_sched = 71
# Clock-tree stage at 0, 196.0 ps
clock_latency_gna_abc = 196
# 0.9 of the layout at 140, 134.2 ps
clock_latency_gna_edge = 120
# 0.85 of the clock-tree stage at 0, 266.3 ps
clock_latency_gna_gather = 226
# Layout at 160, 141.9 ps
clock_latency_gna_simd_core = 141
# Layout at 127, 120.3 ps
clock_latency_gna_simd_merge = 120
# Layout at 45, 43.9 ps
clock_latency_gna_simd_requant = 43
# Clock-tree stage at 0, 89.1 ps
clock_latency_gna_simd_bias = 89
# Layout at 224, 181.8 ps
clock_latency_gna_simd_final = 181

# 0.85 of the clock-tree stage at 0 at a utilization of 40, 217.4 ps
clock_latency_gna_subgraph_table = 184
# 0.85 of the clock-tree stage at 0, 96.8 ps
clock_latency_gna_subgraph_write = 82
# 0.85 of the clock-tree stage at 0, 84.4 ps
clock_latency_gna_subgraph_walk = 71
# 0.85 of the clock-tree stage at 0, 145.3 ps
clock_latency_gna_subgraph_fetch = 123
# 0.85 of the clock-tree stage at 0, 73.2 ps
clock_latency_gna_subgraph_cmd = 62
# 0.85 of the clock-tree stage at 0, 112.1 ps
clock_latency_gna_subgraph_mem = 95

# Stop a unit without a figure rather than lay it out at 0
ifeq ($(strip $(clock_latency_$(PNR_UNIT))),)
$(error no clock_latency_$(PNR_UNIT) in $(DESIGN_CONFIG))
endif
export GNA_CLOCK_LATENCY = $(clock_latency_$(PNR_UNIT))
export GNA_SDC_UNIT = $(PNR_UNIT)

export CORE_UTILIZATION = $(or $(utilization_$(PNR_UNIT)),40)
export PLACE_DENSITY = $(or $(density_$(PNR_UNIT)),0.60)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Pins on every track, since the units have thousands of ports
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold repair after the clock tree and after global routing, and the figures
# of both corners at the end. Repairs aim 10 ps past zero hold slack, or the
# unit's hold_margin_ figure, since detailed routing moves hold by a few ps and
# no repair follows it.
export HOLD_SLACK_MARGIN = $(or $(hold_margin_$(PNR_UNIT)),10)

# The tree of a unit is lengthened at its root, after the clock tree and after
# global routing, until its least insertion delay exceeds the clock latency
# figure by 10 ps and a tenth of the figure, because the release check fails a
# figure above the delay. From global routing to the final report the least
# delay fell by 0.5 to 46.9 ps, about a fifth of the figure in the largest
# trees, so the margin does not cover the fall in gna_comb_array, gna_gather,
# gna_abc, gna_subgraph_table and gna_simd_final. A lengthened tree captures
# inputs and launches outputs that much and up to one buffer later than the
# figure, as does any tree above it.
export CLOCK_ROOT_MARGIN = 10
export CLOCK_ROOT_MARGIN_SHARE = 0.1
export CLOCK_ROOT_BUF_CELL = BUFx4_ASAP7_75t_R
export CLOCK_ROOT_MAX_BUFFERS = 12
export POST_CTS_TCL = $(PNR_SCRIPTS)/hold_repair.tcl
export POST_GLOBAL_ROUTE_TCL = $(PNR_SCRIPTS)/hold_repair.tcl
export POST_FINAL_REPORT_TCL = $(PNR_SCRIPTS)/signoff_report.tcl
export POST_MACRO_PLACE_TCL = $(if $(filter $(PNR_UNIT),$(align_macros)),$(PNR_SCRIPTS)/macro_align.tcl)
export PRE_GLOBAL_ROUTE_TCL = $(if $(filter $(PNR_UNIT),$(block_pin_strips)),$(PNR_SCRIPTS)/pin_strip_blockage.tcl)
