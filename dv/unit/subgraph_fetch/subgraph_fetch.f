-f rtl/subgraph/subgraph.f
rtl/lib/gna_clock_gate.sv
-f rtl/subgraph/subgraph_checkers.f
dv/unit/subgraph_fetch/gna_subgraph_fetch_tb_pkg.sv
dv/unit/subgraph_fetch/gna_subgraph_fetch_tb.sv
