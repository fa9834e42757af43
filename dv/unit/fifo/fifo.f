rtl/lib/gna_ram_pkg.sv
rtl/lib/gna_ram_1r1w.sv
rtl/lib/gna_ram_1r1w_checker.sv
rtl/lib/gna_fifo_ram.sv
rtl/lib/gna_fifo_ram_checker.sv
rtl/lib/gna_fifo.sv
rtl/lib/gna_fifo_checker.sv
dv/unit/fifo/gna_fifo_tb_lane.sv
dv/unit/fifo/gna_fifo_tb.sv
