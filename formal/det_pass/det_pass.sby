[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc --keep-going bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DHELPERS gnl_pkg.sv gnl_det_pass.sv gnl_det_pass_check.sv --top gnl_det_pass_check
bmc: read_slang -DSYNTHESIS gnl_pkg.sv gnl_det_pass.sv gnl_det_pass_check.sv --top gnl_det_pass_check
cover: read_slang -DSYNTHESIS gnl_pkg.sv gnl_det_pass.sv gnl_det_pass_check.sv --top gnl_det_pass_check
prep -top gnl_det_pass_check

[files]
../../rtl/pkg/gnl_pkg.sv
../../rtl/det/gnl_det_pass.sv
gnl_det_pass_check.sv
