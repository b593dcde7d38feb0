[tasks]
prove
bmc
bound

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16
bound: mode bmc
bound: depth 125

[engines]
prove: abc pdr
bmc: smtbmc yices
bound: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS gnl_pkg.sv gnl_trk_pkg.sv gnl_trk_sched.sv gnl_trk_sched_check.sv --top gnl_trk_sched_check
bmc: read_slang -DSYNTHESIS gnl_pkg.sv gnl_trk_pkg.sv gnl_trk_sched.sv gnl_trk_sched_check.sv --top gnl_trk_sched_check
bound: read_slang -DSYNTHESIS -DBOUNDED_PROGRESS gnl_pkg.sv gnl_trk_pkg.sv gnl_trk_sched.sv gnl_trk_sched_check.sv --top gnl_trk_sched_check
prep -top gnl_trk_sched_check

[files]
../../rtl/pkg/gnl_pkg.sv
../../rtl/trk/gnl_trk_pkg.sv
../../rtl/trk/gnl_trk_sched.sv
gnl_trk_sched_check.sv
