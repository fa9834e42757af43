rtl/comb/gna_comb_pe.sv
rtl/comb/gna_comb_array.sv
rtl/comb/gna_comb_lane.sv
rtl/comb/gna_comb_deskew.sv
rtl/comb/gna_comb_skew.sv
rtl/comb/gna_comb_hold.sv
rtl/comb/gna_comb_fetch.sv
rtl/comb/gna_comb_sched.sv
rtl/comb/gna_comb_loader.sv
rtl/comb/gna_comb_wbuf.sv
rtl/comb/gna_comb_param.sv
rtl/comb/gna_comb_out.sv
rtl/comb/gna_comb_bypass.sv
rtl/comb/gna_comb.sv
