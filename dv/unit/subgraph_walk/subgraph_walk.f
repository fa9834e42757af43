-f rtl/subgraph/subgraph.f
-f rtl/subgraph/subgraph_checkers.f
dv/unit/subgraph_walk/gna_subgraph_walk_tb.sv
