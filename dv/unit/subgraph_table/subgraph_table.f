-f rtl/subgraph/subgraph.f
dv/unit/subgraph_table/gna_subgraph_table_tb_pkg.sv
dv/unit/subgraph_table/gna_subgraph_table_tb.sv
