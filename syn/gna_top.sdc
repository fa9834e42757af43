# Timing constraints of gna_top, in picoseconds
#
# The same file serves each unit synthesized alone. Its port delays then stand
# for the neighbouring units.

set clock_period 2222

# Clock-tree insertion delay of the unit, from its layout settings
set clock_latency 0
if {[info exists ::env(GNA_CLOCK_LATENCY)]} {
  set clock_latency $::env(GNA_CLOCK_LATENCY)
}

# Core clock, with the tree's delay as ideal latency until the tree is built
create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_latency $clock_latency [get_clocks core_clock]

# Port clock of the neighbouring units. Their registers hang on the same
# balanced tree, so their edge reaches the ports one insertion delay late. A
# source latency is used because the layout tool drops a virtual clock's
# network latency once the tree is propagated.
create_clock -name port_clock -period $clock_period
set_clock_latency -source $clock_latency [get_clocks port_clock]

set_clock_uncertainty 50 [get_clocks {core_clock port_clock}]

# Port delays beyond the insertion delay, minimum and maximum on every port
# but the clock. The sending unit's output budget and the receiving unit's
# input budget add up to one period, so a path between two units that meets
# both layouts meets the clock.
set port_budget 0.5
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock port_clock -max [expr {$port_budget * $clock_period}] $data_inputs

# The reset comes straight from the last register of the reset synchronizer,
# whose buffer tree gets the other 0.75 of the period. The reset must reach the
# ports' handshakes within the cycle, because no port accepts a transfer in the
# first cycle of a reset.
set reset_budget 0.25
set reset_inputs [get_ports -quiet rst_ni]
if {[llength $reset_inputs] > 0} {
  set_input_delay -clock port_clock -max [expr {$reset_budget * $clock_period}] $reset_inputs
}
set_input_delay -clock port_clock -min 40 $data_inputs
set_output_delay -clock port_clock -max [expr {(1.0 - $port_budget) * $clock_period}] [all_outputs]
set_output_delay -clock port_clock -min 0 [all_outputs]

# Boundaries whose period is split by the timing of the two sides. The
# sending unit's output logic gets share of the period and the receiving
# unit's input logic the rest, so the two budgets still add up to one period.
# GNA_SDC_UNIT names the unit that these constraints are read for.
set sdc_unit ""
if {[info exists ::env(GNA_SDC_UNIT)]} {
  set sdc_unit $::env(GNA_SDC_UNIT)
}

proc split_boundary {sender outputs receiver inputs share} {
  global sdc_unit clock_period
  if {$sdc_unit eq $sender} {
    set_output_delay -clock port_clock -max [expr {(1.0 - $share) * $clock_period}] \
      [get_ports $outputs]
  }
  if {$sdc_unit eq $receiver} {
    set_input_delay -clock port_clock -max [expr {$share * $clock_period}] [get_ports $inputs]
  }
}

# Split boundaries of the GNN engine's units

# Split boundaries of gna_simd's modules
# Drain valid and split come straight from core registers, and the merge arbiter acknowledges from the valid
split_boundary gna_simd_core {drain_valid_o drain_split_o} gna_simd_merge chunk_valid_i 0.25
# Drain valid and split come straight from core registers, and the final arbiter acknowledges from the valid
split_boundary gna_simd_core {drain_valid_o drain_split_o} gna_simd_final in_valid_i 0.25
# The merge output valid comes straight from a register, and the final arbiter acknowledges from the valid
split_boundary gna_simd_merge out_valid_o gna_simd_final in_valid_i 0.25

# Split boundaries of gna_comb's modules

# Skew operands leave registers straight into the array edge multipliers
split_boundary gna_comb_skew {row_feature_o* col_weight_o*} gna_comb_array \
  {row_feature_i* col_weight_i*} 0.35
# Skew busy flags leave registers and the fetch issues its read from them
split_boundary gna_comb_skew {busy_o*} gna_comb_fetch {busy_i*} 0.25
# Fetch fill controls leave registers and the skew decodes the row for 512 registers
split_boundary gna_comb_fetch {fill_o fill_row_o*} gna_comb_skew {fill_i fill_row_i*} 0.25
# Skew row 0 readiness leaves a register and the scheduler starts a group from it
split_boundary gna_comb_skew {row0_ready_o} gna_comb_sched {row0_ready_i} 0.25
# Loader parameter readiness is a state compare and the scheduler starts a group from it
split_boundary gna_comb_loader {params_ready_o} gna_comb_sched {params_ready_i} 0.25
# Scheduler tile room is a count compare and the fetch passes it on to the ABC's ready
split_boundary gna_comb_sched {tile_room_o} gna_comb_fetch {sched_room_i} 0.25
# Fetch push follows the ABC's tile valid and lands in a two-entry FIFO of the scheduler
split_boundary gna_comb_fetch {sched_push_o} gna_comb_sched {tile_push_i} 0.65
# Hold feed leaves registers and the skew reads its macros and steps 32 rows with it
split_boundary gna_comb_hold {feed_valid_o feed_first_o feed_last_o feed_byte_o* feed_count_o*} \
  gna_comb_skew {feed_valid_i feed_first_i feed_last_i feed_byte_i* feed_count_i*} 0.25
# Hold read controls leave registers and the weight buffer addresses its macros with them
split_boundary gna_comb_hold {weight_read_o weight_half_o weight_index_o} gna_comb_wbuf \
  {read_i read_half_i read_index_i} 0.25
# Loader adds the beat to the tag's ring index and the weight buffer writes it as data
split_boundary gna_comb_loader {land_push_o land_slot_o* land_index_o*} gna_comb_wbuf \
  {push_i push_slot_i* push_index_i*} 0.75
# Loader adds the beat to the tag's parameter index and the buffer registers it first
split_boundary gna_comb_loader {param_write_o param_bias_o param_index_o*} gna_comb_param \
  {write_i write_bias_i write_index_i*} 0.7
# Lane results leave registers and the deskew passes its last column straight on
split_boundary gna_comb_lane {data_o*} gna_comb_deskew {data_i*} 0.25

# Split boundaries of the subgraph engine's units
# The write unit's hold leaves a register and sets the table's key ready and lookup count
split_boundary gna_subgraph_write hold_o gna_subgraph_table hold_i 0.25
# The fetch's key valid and has-key leave queue registers and set the table's lookup count
split_boundary gna_subgraph_fetch {key.valid key.has_key} gna_subgraph_table {key.valid key.has_key} 0.3
# The walk's frontier items leave queue registers and the fetch subtracts their row pointers
split_boundary gna_subgraph_walk {front.valid front.hop* front.vertex* front.position* front.rp_lo* front.rp_hi*} \
  gna_subgraph_fetch {front.valid front.hop* front.vertex* front.position* front.rp_lo* front.rp_hi*} 0.35

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]
