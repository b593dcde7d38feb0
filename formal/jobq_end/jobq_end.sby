[tasks]
prove
bound
cover

[options]
prove: mode prove
bound: mode bmc
bound: depth 110
cover: mode cover
cover: depth 60

[engines]
prove: abc pdr
bound: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS gnl_pkg.sv gnl_time_jobq.sv gnl_jobq_end_check.sv --top gnl_jobq_end_check
bound: read_slang -DSYNTHESIS -DBOUNDED_PROGRESS gnl_pkg.sv gnl_time_jobq.sv gnl_jobq_end_check.sv --top gnl_jobq_end_check
cover: read_slang -DSYNTHESIS -DBOUNDED_PROGRESS gnl_pkg.sv gnl_time_jobq.sv gnl_jobq_end_check.sv --top gnl_jobq_end_check
prep -top gnl_jobq_end_check

[files]
../../rtl/pkg/gnl_pkg.sv
../../rtl/time/gnl_time_jobq.sv
gnl_jobq_end_check.sv
