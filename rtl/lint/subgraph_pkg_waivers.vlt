`verilator_config

// The shared packages define every width and code of both engines, and each
// unit uses few of them
lint_off -rule UNUSEDPARAM -file "*rtl/subgraph/gna_subgraph_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gna_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/subgraph/gna_subgraph_regs_pkg.sv"

// Each hash function of the shared package returns one part of its product
lint_off -rule UNUSEDSIGNAL -file "*rtl/subgraph/gna_subgraph_pkg.sv" -match "*'product'*"

// The key interface's field and the table's key port are both named key
lint_off -rule VARHIDDEN -file "*rtl/if/gna_sg_key_if.sv" -match "*'key'*"

// The table checker's key map is a dynamic array, which takes no nonblocking
// assignment
lint_off -rule BLKSEQ -file "*rtl/subgraph/gna_subgraph_table_checker.sv"
