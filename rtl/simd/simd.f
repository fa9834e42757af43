rtl/simd/gna_simd_lanes.sv
rtl/simd/gna_simd_recip.sv
rtl/simd/gna_simd_arbiter.sv
rtl/simd/gna_simd_bias.sv
rtl/simd/gna_simd_requant.sv
rtl/simd/gna_simd_core.sv
rtl/simd/gna_simd_merge.sv
rtl/simd/gna_simd_final.sv
rtl/simd/gna_simd.sv
