`verilator_config

// The shared packages define every width and code of the block; not every unit uses each one
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gna_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cmd/gna_cmd_regs_pkg.sv"

// gna_comb reads only the draining bank, so the bank number of a handover is informative only
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gna_abcr_if.sv" -match "*tile_bank*"

// The descriptor's reserved bytes and ignored flag bits are never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/cmd/gna_cmd_decode.sv" -match "*desc_i*"

// Each unit reads only its own fields of its copy of the pass configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/sched/gna_sched.sv" -match "*'pass_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/gather/gna_gather.sv" -match "*'pass_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/simd/gna_simd.sv" -match "*'pass_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/abc/gna_abc.sv" -match "*'pass_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/comb/gna_comb.sv" -match "*'out_cfg'*"

// The buffer coordinator clears its banks on stop alone and never reads the pass start
lint_off -rule UNUSEDSIGNAL -file "*rtl/abc/gna_abc.sv" -match "*'pass_start'*"
