rtl/sched/gna_sched_pkg.sv
rtl/sched/gna_sched_split.sv
rtl/sched/gna_sched_intake.sv
rtl/sched/gna_sched_tile.sv
rtl/sched/gna_sched_dispatch.sv
rtl/sched/gna_sched_issue.sv
rtl/sched/gna_sched.sv
