-f rtl/subgraph/subgraph.f
dv/unit/subgraph_write/gna_subgraph_write_tb_pkg.sv
dv/unit/subgraph_write/gna_subgraph_write_tb.sv
