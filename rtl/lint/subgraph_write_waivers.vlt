`verilator_config

// The write unit is linted as the top, so its interface ports have no other end:
// the results and the memory's ready and response are driven outside it, and the
// request and data signals are read outside it
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_local_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_wr_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_wr_if.sv"
// The results' edge positions are read only by the top's checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_sg_local_if.sv" -match "*'position'*"

// The batch configuration also carries the fields of the walk and the fetch
lint_off -rule UNUSEDSIGNAL -file "*rtl/subgraph/gna_subgraph_write.sv" -match "*'config_i'*"

// Only the RAM's bound checker reads SameWordRead
lint_off -rule UNUSEDPARAM -file "*rtl/lib/gna_ram_1r1w.sv" -match "*'SameWordRead'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/subgraph/gna_subgraph_write_checker.sv" -match "*'config_i'*"
