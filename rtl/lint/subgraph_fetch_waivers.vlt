`verilator_config

// The fetch is linted as the top, so its interface ports have no other end: the
// control, frontier items and read responses are driven outside it, and the keys,
// read requests and idle report are read outside it. The table drives the keys'
// ready
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_ctrl_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_sg_ctrl_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_front_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_sg_front_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_rd_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_rd_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_sg_key_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_key_if.sv" -match "*'ready'*"
