`verilator_config

// The command unit is linted as the top, so its interface ports have no other
// end: the units' reports, the results and the memory's responses are driven
// outside it, and its requests and batch control are read outside it
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_ctrl_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_sg_ctrl_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_mem_ctrl_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_mem_ctrl_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_rd_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_rd_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_wr_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_wr_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_local_if.sv"

// The RAM package comes with the design list, which the command unit shares
// with the other units
lint_off -rule UNUSEDPARAM -file "*rtl/lib/gna_ram_pkg.sv"

// Hop sequencing reads the counts, capacities and addresses of the batch
// configuration, and the walk and the fetch read the rest
lint_off -rule UNUSEDSIGNAL -file "*rtl/subgraph/gna_subgraph_cmd_hops.sv" -match "*'cfg_i'*"
