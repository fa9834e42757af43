`verilator_config

// The shared packages define every width and code of the block; not every unit uses each one
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gna_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cmd/gna_cmd_regs_pkg.sv"

// gna_comb reads only the draining bank, so the bank number of a handover is informative only
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_abcr_if.sv" -match "*tile_bank*"

// The descriptor's reserved bytes and ignored flag bits are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmd/gna_cmd_decode.sv" -match "*desc_i*"
