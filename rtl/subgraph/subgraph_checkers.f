rtl/lib/gna_ram_1r1w_checker.sv
rtl/subgraph/gna_subgraph_table_checker.sv
rtl/subgraph/gna_subgraph_write_checker.sv
rtl/subgraph/gna_subgraph_walk_checker.sv
