rtl/edge/gna_edge_slots.sv
rtl/edge/gna_edge_rowptr.sv
rtl/edge/gna_edge_stream.sv
rtl/edge/gna_edge_fetch.sv
rtl/edge/gna_edge_bitmap.sv
rtl/edge/gna_edge_record.sv
rtl/edge/gna_edge.sv
