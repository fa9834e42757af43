dv/tb/gna_tb_pkg.sv
dv/tb/gna_tb_axi_mem.sv
dv/tb/gna_tb_axi_checker.sv
dv/tb/gna_tb_apb_host.sv
dv/tb/gna_tb_apb_checker.sv
dv/tb/gna_tb_irq_monitor.sv
dv/tb/gna_tb_error_watch.sv
dv/tb/gna_tb.sv
