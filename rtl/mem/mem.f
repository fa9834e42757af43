rtl/mem/gna_mem_split.sv
rtl/mem/gna_mem_rd_req.sv
rtl/mem/gna_mem_id_pool.sv
rtl/mem/gna_mem_rd_ctx.sv
rtl/mem/gna_mem_wr_buf.sv
rtl/mem/gna_mem_wr_chan.sv
rtl/mem/gna_mem_arb.sv
rtl/mem/gna_mem_addr_reg.sv
rtl/mem/gna_mem.sv
