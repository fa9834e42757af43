rtl/pkg/gna_pkg.sv
rtl/lib/gna_ram_pkg.sv
rtl/lib/gna_ram_1rw.sv
rtl/lib/gna_ram_1r1w.sv
rtl/lib/gna_ram_1r1w_checker.sv
rtl/simd/gna_simd_lanes.sv
rtl/simd/gna_simd_core.sv
rtl/simd/gna_simd_core_checker.sv
dv/unit/simd/gna_simd_core_tb_pkg.sv
dv/unit/simd/gna_simd_core_tb.sv
