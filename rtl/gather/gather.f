rtl/gather/gna_gather_pkg.sv
rtl/gather/gna_gather_addr.sv
rtl/gather/gna_gather_tags.sv
rtl/gather/gna_gather_ctx.sv
rtl/gather/gna_gather_fill.sv
rtl/gather/gna_gather_banks.sv
rtl/gather/gna_gather_stage.sv
rtl/gather/gna_gather_miss.sv
rtl/gather/gna_gather.sv
