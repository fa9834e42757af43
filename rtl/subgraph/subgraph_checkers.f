rtl/lib/gna_ram_1r1w_checker.sv
rtl/subgraph/gna_subgraph_table_checker.sv
rtl/subgraph/gna_subgraph_write_checker.sv
rtl/subgraph/gna_subgraph_walk_checker.sv
rtl/lib/gna_sampler_checker.sv
rtl/subgraph/gna_subgraph_fetch_checker.sv
