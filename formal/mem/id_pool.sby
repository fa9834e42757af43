[tasks]
prove

[options]
prove: mode prove
prove: depth 16

[engines]
prove: abc pdr

[script]
read_slang --top gna_mem_id_pool_formal -DFORMAL gna_pkg.sv gna_ram_pkg.sv gna_fifo.sv gna_mem_id_pool.sv gna_mem_id_pool_formal.sv
prep -top gna_mem_id_pool_formal
memory_map

[files]
../../rtl/pkg/gna_pkg.sv
../../rtl/lib/gna_ram_pkg.sv
../../rtl/lib/gna_fifo.sv
../../rtl/mem/gna_mem_id_pool.sv
gna_mem_id_pool_formal.sv
