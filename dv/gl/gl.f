rtl/pkg/gna_pkg.sv
-f dv/tb/tb.f
dv/gl/gna_gl_sram.sv
dv/gl/gna_gl_regfile.sv
dv/gl/fakeram7_64x28.sv
dv/gl/fakeram7_256x256.sv
dv/gl/fakeregfile_32x46.sv
dv/gl/fakeregfile_64x64.sv
dv/gl/fakeregfile_128x64.sv
dv/gl/gna_gl_known_check.sv
dv/gl/gna_gl_bind.sv
