[tasks]
prove
e1
e1_cover

[options]
prove: mode prove
prove: depth 13
e1: mode prove
e1: depth 13
e1_cover: mode cover
e1_cover: depth 13

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS gnl_pkg.sv gnl_trk_pkg.sv gnl_ram_pkg.sv gnl_ram_1r1w.sv gnl_trk_replica.sv gnl_trk_dp.sv gnl_nco_epoch_check.sv --top gnl_nco_epoch_check
e1: read_slang -DSYNTHESIS gnl_pkg.sv gnl_trk_pkg.sv gnl_ram_pkg.sv gnl_ram_1r1w.sv gnl_trk_replica.sv gnl_trk_dp.sv gnl_nco_epoch_check.sv --top gnl_nco_epoch_check -G EN_MPMON=1
e1_cover: read_slang -DSYNTHESIS -DCOVER gnl_pkg.sv gnl_trk_pkg.sv gnl_ram_pkg.sv gnl_ram_1r1w.sv gnl_trk_replica.sv gnl_trk_dp.sv gnl_nco_epoch_check.sv --top gnl_nco_epoch_check -G EN_MPMON=1
prep -top gnl_nco_epoch_check
# Registers of the control pipe become plain flops, so a counterexample maps back to a trace
memory_map
# The channel state read is left free, so every service starts from any state
cutpoint gnl_nco_epoch_check/w:u_dp.st_rd_bits
# The tap sums never reach a checked value, so they are cut to drop their logic
cutpoint gnl_nco_epoch_check/w:u_dp.acc_i gnl_nco_epoch_check/w:u_dp.acc_q
cutpoint gnl_nco_epoch_check/w:u_dp.dump_i gnl_nco_epoch_check/w:u_dp.dump_q
opt_clean

[files]
../../rtl/pkg/gnl_pkg.sv
../../rtl/trk/gnl_trk_pkg.sv
../../rtl/lib/gnl_ram_pkg.sv
../../rtl/lib/gnl_ram_1r1w.sv
../../rtl/trk/gnl_trk_replica.sv
../../rtl/trk/gnl_trk_dp.sv
gnl_nco_epoch_check.sv
