[tasks]
prove
prove_full
cover

[options]
prove: mode prove
prove: depth 12
prove_full: mode prove
prove_full: depth 12
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
prove: read_slang --top gna_sched_split_formal gna_sched_split.sv gna_sched_split_formal.sv
prove_full: read_slang --top gna_sched_split_formal -G Slots=16 gna_sched_split.sv gna_sched_split_formal.sv
cover: read_slang --top gna_sched_split_formal gna_sched_split.sv gna_sched_split_formal.sv
prep -top gna_sched_split_formal

[files]
../../rtl/sched/gna_sched_split.sv
gna_sched_split_formal.sv
