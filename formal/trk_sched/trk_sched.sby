[tasks]
prove
bound
cover

[options]
prove: mode prove
prove: depth 3
bound: mode prove
bound: depth 3
cover: mode cover
cover: depth 40

[engines]
# Bitwuzla took a quarter of the CPU time that Yices took on every task here
prove: smtbmc bitwuzla
bound: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS gnl_pkg.sv gnl_trk_pkg.sv gnl_trk_sched.sv gnl_trk_sched_check.sv --top gnl_trk_sched_check
bound: read_slang -DSYNTHESIS -DBOUNDED_PROGRESS gnl_pkg.sv gnl_trk_pkg.sv gnl_trk_sched.sv gnl_trk_sched_check.sv --top gnl_trk_sched_check
cover: read_slang -DSYNTHESIS gnl_pkg.sv gnl_trk_pkg.sv gnl_trk_sched.sv gnl_trk_sched_check.sv --top gnl_trk_sched_check
prep -top gnl_trk_sched_check

[files]
../../rtl/pkg/gnl_pkg.sv
../../rtl/trk/gnl_trk_pkg.sv
../../rtl/trk/gnl_trk_sched.sv
gnl_trk_sched_check.sv
