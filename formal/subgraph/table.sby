[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 20
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20
timeout 1800

[engines]
bmc: abc bmc3
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top gna_subgraph_table_formal gna_pkg.sv gna_subgraph_pkg.sv gna_sg_key_if.sv gna_sg_local_if.sv gna_sg_vlist_if.sv gna_ram_pkg.sv gna_ram_1rw.sv gna_ram_1r1w.sv gna_subgraph_stash.sv gna_subgraph_table.sv gna_subgraph_table_formal.sv
prep -top gna_subgraph_table_formal
memory_map

[files]
../../rtl/pkg/gna_pkg.sv
../../rtl/subgraph/gna_subgraph_pkg.sv
../../rtl/if/gna_sg_key_if.sv
../../rtl/if/gna_sg_local_if.sv
../../rtl/if/gna_sg_vlist_if.sv
../../rtl/lib/gna_ram_pkg.sv
../../rtl/lib/gna_ram_1rw.sv
../../rtl/lib/gna_ram_1r1w.sv
../../rtl/subgraph/gna_subgraph_stash.sv
../../rtl/subgraph/gna_subgraph_table.sv
gna_subgraph_table_formal.sv
