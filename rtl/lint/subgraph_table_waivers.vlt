`verilator_config

// The table is linted as the top, so its interface ports have no other end: the
// key and read-request signals are driven and the result signals read outside it
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_key_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gna_sg_vlist_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_sg_local_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_sg_vlist_if.sv"
