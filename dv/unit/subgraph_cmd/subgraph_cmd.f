-f rtl/subgraph/subgraph.f
-f rtl/subgraph/subgraph_checkers.f
dv/unit/subgraph_cmd/gna_subgraph_cmd_tb.sv
