rtl/pkg/gna_pkg.sv
rtl/lib/gna_mulhi.sv
rtl/lib/gna_sampler.sv
rtl/lib/gna_sampler_checker.sv
dv/unit/sampler/gna_sampler_tb.sv
