rtl/pkg/gna_pkg.sv
rtl/subgraph/gna_subgraph_pkg.sv
rtl/subgraph/gna_subgraph_regs_pkg.sv
rtl/if/gna_sg_key_if.sv
rtl/if/gna_sg_local_if.sv
rtl/if/gna_sg_vlist_if.sv
rtl/if/gna_sg_front_if.sv
rtl/if/gna_sg_ctrl_if.sv
rtl/if/gna_rd_if.sv
rtl/if/gna_wr_if.sv
rtl/if/gna_mem_ctrl_if.sv
rtl/lib/gna_ram_pkg.sv
rtl/lib/gna_ram_1rw.sv
rtl/lib/gna_ram_1r1w.sv
rtl/lib/gna_fifo_ram.sv
rtl/lib/gna_fifo.sv
rtl/lib/gna_clock_gate.sv
rtl/lib/gna_reset_sync.sv
-f rtl/mem/mem.f
rtl/subgraph/gna_subgraph_stash.sv
rtl/subgraph/gna_subgraph_table.sv
rtl/subgraph/gna_subgraph_write_pack.sv
rtl/subgraph/gna_subgraph_write.sv
rtl/subgraph/gna_subgraph_walk.sv
rtl/lib/gna_mulhi.sv
rtl/lib/gna_sampler.sv
rtl/subgraph/gna_subgraph_fetch_plan.sv
rtl/subgraph/gna_subgraph_fetch_issue.sv
rtl/subgraph/gna_subgraph_fetch_extract.sv
rtl/subgraph/gna_subgraph_fetch_retire.sv
rtl/subgraph/gna_subgraph_fetch.sv
rtl/cmd/gna_cmd_apb.sv
rtl/cmd/gna_cmd_ring.sv
rtl/cmd/gna_cmd_irq.sv
rtl/cmd/gna_cmd_status_write.sv
rtl/cmd/gna_cmd_error.sv
rtl/subgraph/gna_subgraph_cmd_decode.sv
rtl/subgraph/gna_subgraph_cmd_hops.sv
rtl/subgraph/gna_subgraph_cmd_counters.sv
rtl/subgraph/gna_subgraph_cmd_errors.sv
rtl/subgraph/gna_subgraph_cmd.sv
rtl/subgraph/gna_subgraph_top.sv
