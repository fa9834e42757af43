rtl/pkg/gna_pkg.sv
rtl/cmd/gna_cmd_regs_pkg.sv
rtl/if/gna_ctrl_if.sv
rtl/if/gna_mem_ctrl_if.sv
rtl/if/gna_rd_if.sv
rtl/if/gna_wr_if.sv
rtl/if/gna_rec_if.sv
rtl/if/gna_greq_if.sv
rtl/if/gna_beat_if.sv
rtl/if/gna_work_if.sv
rtl/if/gna_tile_if.sv
rtl/if/gna_abcw_if.sv
rtl/if/gna_abcr_if.sv
rtl/if/gna_bias_if.sv
rtl/lib/gna_ram_pkg.sv
rtl/lib/gna_ram_1rw.sv
rtl/lib/gna_ram_1r1w.sv
rtl/lib/gna_fifo_ram.sv
rtl/lib/gna_fifo.sv
rtl/lib/gna_clock_gate.sv
rtl/lib/gna_reset_sync.sv
rtl/lib/gna_ctrl_pipe.sv
rtl/lib/gna_mulhi.sv
rtl/lib/gna_sampler.sv
rtl/cmd/gna_cmd_apb.sv
rtl/cmd/gna_cmd_ring.sv
rtl/cmd/gna_cmd_irq.sv
rtl/cmd/gna_cmd_status_write.sv
rtl/cmd/gna_cmd_error.sv
rtl/cmd/gna_cmd_decode.sv
rtl/cmd/gna_cmd_counters.sv
rtl/cmd/gna_cmd.sv
-f rtl/mem/mem.f
-f rtl/edge/edge.f
-f rtl/sched/sched.f
-f rtl/gather/gather.f
-f rtl/simd/simd.f
rtl/abc/gna_abc.sv
-f rtl/comb/comb.f
rtl/top/gna_top.sv
