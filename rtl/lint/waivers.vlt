`verilator_config

// The shared package defines every width of the block; not every unit uses each one
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/gna_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/cmd/gna_cmd_regs_pkg.sv"
