[tasks]
prove
bound
core_bound
cover
core_cover

[options]
prove: mode prove
bound: mode prove
core_bound: mode prove
cover: mode cover
cover: depth 60
core_cover: mode cover
core_cover: depth 60

[engines]
prove: abc pdr
bound: abc pdr
core_bound: abc pdr
cover: smtbmc yices
core_cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS gnl_pkg.sv gnl_time_jobq.sv gnl_jobq_end_check.sv --top gnl_jobq_end_check
bound: read_slang -DSYNTHESIS -DBOUNDED_PROGRESS -DSAMPLE_TICK gnl_pkg.sv gnl_time_jobq.sv gnl_jobq_end_check.sv --top gnl_jobq_end_check
core_bound: read_slang -DSYNTHESIS -DBOUNDED_PROGRESS -DCORE_MS_BOUND gnl_pkg.sv gnl_time_jobq.sv gnl_jobq_end_check.sv --top gnl_jobq_end_check
cover: read_slang -DSYNTHESIS -DBOUNDED_PROGRESS -DSAMPLE_TICK gnl_pkg.sv gnl_time_jobq.sv gnl_jobq_end_check.sv --top gnl_jobq_end_check
core_cover: read_slang -DSYNTHESIS -DBOUNDED_PROGRESS -DCORE_MS_BOUND gnl_pkg.sv gnl_time_jobq.sv gnl_jobq_end_check.sv --top gnl_jobq_end_check
prep -top gnl_jobq_end_check

[files]
../../rtl/pkg/gnl_pkg.sv
../../rtl/time/gnl_time_jobq.sv
gnl_jobq_end_check.sv
