`verilator_config

// The walk is linted as the top, so its interface ports have no other end: the
// control, the table's data, the memory's ready and returns and the fetch's ready
// are driven outside it, and its requests and items are read outside it. The
// table answers its vertex-list reads
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_ctrl_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_sg_ctrl_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_rd_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_rd_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_front_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_sg_front_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_vlist_if.sv"

// Only the RAM's bound checker reads SameWordRead
lint_off -rule UNUSEDPARAM -file "*rtl/lib/gna_ram_1r1w.sv" -match "*'SameWordRead'*"
