rtl/lib/gna_ram_1r1w_checker.sv
rtl/lib/gna_fifo_checker.sv
rtl/lib/gna_fifo_ram_checker.sv
rtl/mem/gna_mem_checker.sv
rtl/subgraph/gna_subgraph_table_checker.sv
rtl/subgraph/gna_subgraph_write_checker.sv
rtl/subgraph/gna_subgraph_walk_checker.sv
rtl/lib/gna_sampler_checker.sv
rtl/subgraph/gna_subgraph_fetch_checker.sv
rtl/subgraph/gna_subgraph_cmd_checker.sv
rtl/subgraph/gna_subgraph_top_checker.sv
