[tasks]
prove

[options]
prove: mode prove
prove: depth 12

[engines]
smtbmc yices

[script]
read_slang --top gna_abc_formal -DFORMAL gna_pkg.sv gna_ctrl_if.sv gna_tile_if.sv gna_abcw_if.sv gna_abcr_if.sv gna_ram_pkg.sv gna_ram_1rw.sv gna_ctrl_pipe.sv gna_abc.sv gna_abc_props.sv gna_abc_formal.sv
prep -top gna_abc_formal
memory_map

[files]
../../rtl/pkg/gna_pkg.sv
../../rtl/if/gna_ctrl_if.sv
../../rtl/if/gna_tile_if.sv
../../rtl/if/gna_abcw_if.sv
../../rtl/if/gna_abcr_if.sv
../../rtl/lib/gna_ram_pkg.sv
../../rtl/lib/gna_ram_1rw.sv
../../rtl/lib/gna_ctrl_pipe.sv
../../rtl/abc/gna_abc.sv
gna_abc_props.sv
gna_abc_formal.sv
