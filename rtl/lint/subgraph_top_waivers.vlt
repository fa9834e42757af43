`verilator_config

// The write unit's own edge check and error address repeat what the fetch and
// the memory interface report, and only the top's checker reads them
lint_off -rule UNUSEDSIGNAL -file "*rtl/subgraph/gna_subgraph_top.sv" -match "*'write_edge_error_hop'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/subgraph/gna_subgraph_top.sv" -match "*'write_error_addr'*"

// The command unit reads only the hop bits of a failing read's tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_mem_ctrl_if.sv" -match "*'err_tag'*"

// Hop sequencing and the write unit's checker read parts of the batch configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/subgraph/gna_subgraph_cmd_hops.sv" -match "*'cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/subgraph/gna_subgraph_write_checker.sv" -match "*'config_i'*"

// The write unit counts nothing by written beats, so it reads no reports of them
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_wr_if.sv" -match "*'sent_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_wr_if.sv" -match "*'sent_mark'*"
