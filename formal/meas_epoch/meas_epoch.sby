[tasks]
latch
latch_cover
trk
trk_cover

[options]
latch: mode prove
latch_cover: mode cover
latch_cover: depth 30
trk: mode prove
trk: depth 4
trk_cover: mode cover
trk_cover: depth 30

[engines]
latch: abc pdr
latch_cover: smtbmc yices
trk: smtbmc yices
# Yices without unrolled functions reached the same covers in 80% of the CPU time
trk_cover: smtbmc --nounroll yices

[script]
latch: read_slang -DSYNTHESIS gnl_pkg.sv gnl_reg_pkg.sv gnl_ram_pkg.sv gnl_ram_1r1w.sv gnl_time_base.sv gnl_meas_latch_check.sv --top gnl_meas_latch_check
latch_cover: read_slang -DSYNTHESIS gnl_pkg.sv gnl_reg_pkg.sv gnl_ram_pkg.sv gnl_ram_1r1w.sv gnl_time_base.sv gnl_meas_latch_check.sv --top gnl_meas_latch_check
trk: read_slang -DSYNTHESIS gnl_pkg.sv gnl_trk_pkg.sv gnl_ram_pkg.sv gnl_ram_1r1w.sv gnl_trk_recip.sv gnl_trk_sched.sv gnl_trk_fifo.sv gnl_trk_replica.sv gnl_trk_dp.sv gnl_trk.sv gnl_meas_trk_check.sv --top gnl_meas_trk_check
trk_cover: read_slang -DSYNTHESIS gnl_pkg.sv gnl_trk_pkg.sv gnl_ram_pkg.sv gnl_ram_1r1w.sv gnl_trk_recip.sv gnl_trk_sched.sv gnl_trk_fifo.sv gnl_trk_replica.sv gnl_trk_dp.sv gnl_trk.sv gnl_meas_trk_check.sv --top gnl_meas_trk_check
latch: prep -top gnl_meas_latch_check
latch_cover: prep -top gnl_meas_latch_check
trk: prep -top gnl_meas_trk_check
trk_cover: prep -top gnl_meas_trk_check
memory_map
# The epoch arrives at any time and at any SC, so the comparisons with SC are cut
latch: cutpoint gnl_meas_latch_check/w:u_base.too_late gnl_meas_latch_check/w:u_base.next_sc_r
latch_cover: cutpoint gnl_meas_latch_check/w:u_base.too_late gnl_meas_latch_check/w:u_base.next_sc_r
# Channel state, pending words, reciprocals and the start time are left free,
# so every service may start, disable or run on from any state
trk: cutpoint gnl_meas_trk_check/w:u_trk.u_dp.st_rd_bits gnl_meas_trk_check/w:u_trk.u_dp.start_hit
trk: cutpoint gnl_meas_trk_check/w:u_trk.cmt_rdata_bits gnl_meas_trk_check/w:u_trk.upd_rdata_bits
trk: cutpoint gnl_meas_trk_check/w:u_trk.cmt_recip_done gnl_meas_trk_check/w:u_trk.upd_recip_done
trk: cutpoint gnl_meas_trk_check/w:u_trk.u_dp.acc_i gnl_meas_trk_check/w:u_trk.u_dp.acc_q
trk: cutpoint gnl_meas_trk_check/w:u_trk.u_dp.dump_i gnl_meas_trk_check/w:u_trk.u_dp.dump_q
opt_clean

[files]
../../rtl/pkg/gnl_pkg.sv
../../rtl/pkg/gnl_reg_pkg.sv
../../rtl/trk/gnl_trk_pkg.sv
../../rtl/lib/gnl_ram_pkg.sv
../../rtl/lib/gnl_ram_1r1w.sv
../../rtl/time/gnl_time_base.sv
../../rtl/trk/gnl_trk_recip.sv
../../rtl/trk/gnl_trk_sched.sv
../../rtl/trk/gnl_trk_fifo.sv
../../rtl/trk/gnl_trk_replica.sv
../../rtl/trk/gnl_trk_dp.sv
../../rtl/trk/gnl_trk.sv
gnl_meas_latch_check.sv
gnl_meas_trk_check.sv
