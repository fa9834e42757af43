[tasks]
prove
prove_small
cover_groups
cover_early
cover_hold

[options]
prove: mode prove
prove: depth 8
prove_small: mode prove
prove_small: depth 8
cover_groups: mode cover
cover_groups: depth 60
cover_early: mode cover
cover_early: depth 100
cover_hold: mode cover
cover_hold: depth 100
timeout 900

[engines]
prove: smtbmc bitwuzla
prove_small: smtbmc bitwuzla
cover_groups: btor btormc
cover_early: btor btormc
cover_hold: btor btormc

[script]
prove: read_slang --top gna_comb_feed_formal gna_pkg.sv gna_ram_pkg.sv gna_fifo.sv gna_ram_1r1w.sv gna_comb_fetch.sv gna_comb_sched.sv gna_comb_hold.sv gna_comb_skew.sv gna_comb_feed_formal.sv
prove_small: read_slang --top gna_comb_feed_formal -G Dim=8 gna_pkg.sv gna_ram_pkg.sv gna_fifo.sv gna_ram_1r1w.sv gna_comb_fetch.sv gna_comb_sched.sv gna_comb_hold.sv gna_comb_skew.sv gna_comb_feed_formal.sv
cover_groups: read_slang --top gna_comb_feed_formal -DCOVER_FEATURES=16 -DCOVER_GROUPS gna_pkg.sv gna_ram_pkg.sv gna_fifo.sv gna_ram_1r1w.sv gna_comb_fetch.sv gna_comb_sched.sv gna_comb_hold.sv gna_comb_skew.sv gna_comb_feed_formal.sv
cover_early: read_slang --top gna_comb_feed_formal -DCOVER_FEATURES=80 gna_pkg.sv gna_ram_pkg.sv gna_fifo.sv gna_ram_1r1w.sv gna_comb_fetch.sv gna_comb_sched.sv gna_comb_hold.sv gna_comb_skew.sv gna_comb_feed_formal.sv
cover_hold: read_slang --top gna_comb_feed_formal -DCOVER_FEATURES=80 -DCOVER_HOLD gna_pkg.sv gna_ram_pkg.sv gna_fifo.sv gna_ram_1r1w.sv gna_comb_fetch.sv gna_comb_sched.sv gna_comb_hold.sv gna_comb_skew.sv gna_comb_feed_formal.sv
prep -top gna_comb_feed_formal
memory_map

[files]
../../rtl/pkg/gna_pkg.sv
../../rtl/lib/gna_ram_pkg.sv
../../rtl/lib/gna_fifo.sv
../../rtl/lib/gna_ram_1r1w.sv
../../rtl/comb/gna_comb_fetch.sv
../../rtl/comb/gna_comb_sched.sv
../../rtl/comb/gna_comb_hold.sv
../../rtl/comb/gna_comb_skew.sv
gna_comb_feed_formal.sv
