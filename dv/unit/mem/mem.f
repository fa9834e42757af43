rtl/pkg/gna_pkg.sv
rtl/if/gna_mem_ctrl_if.sv
rtl/if/gna_rd_if.sv
rtl/if/gna_wr_if.sv
rtl/lib/gna_fifo_ram.sv
rtl/lib/gna_fifo_ram_checker.sv
rtl/lib/gna_fifo.sv
rtl/lib/gna_fifo_checker.sv
rtl/lib/gna_ram_pkg.sv
rtl/lib/gna_ram_1r1w.sv
rtl/lib/gna_ram_1r1w_checker.sv
-f rtl/mem/mem.f
rtl/mem/gna_mem_checker.sv
dv/unit/mem/gna_mem_tb_pkg.sv
dv/unit/mem/gna_mem_tb_axi.sv
dv/unit/mem/gna_mem_tb_bench.sv
dv/unit/mem/gna_mem_tb.sv
