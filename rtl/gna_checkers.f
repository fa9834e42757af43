rtl/lib/gna_fifo_checker.sv
rtl/lib/gna_fifo_ram_checker.sv
rtl/lib/gna_ram_1r1w_checker.sv
rtl/lib/gna_sampler_checker.sv
rtl/mem/gna_mem_checker.sv
rtl/edge/gna_edge_slots_checker.sv
rtl/edge/gna_edge_bitmap_checker.sv
rtl/edge/gna_edge_checker.sv
rtl/sched/gna_sched_checker.sv
rtl/gather/gna_gather_checker.sv
rtl/simd/gna_simd_core_checker.sv
rtl/simd/gna_simd_checker.sv
rtl/abc/gna_abc_checker.sv
rtl/comb/gna_comb_checker.sv
rtl/comb/gna_comb_sched_checker.sv
rtl/comb/gna_comb_bypass_checker.sv
rtl/comb/gna_comb_stream_checker.sv
rtl/comb/gna_comb_skew_checker.sv
rtl/comb/gna_comb_pe_checker.sv
rtl/comb/gna_comb_hold_checker.sv
rtl/top/gna_top_checker.sv
rtl/top/gna_tile_count_checker.sv
