gnl_trk_pkg.sv
gnl_trk_recip.sv
gnl_trk_sched.sv
gnl_trk_fifo.sv
gnl_trk_replica.sv
gnl_trk_dp.sv
gnl_trk.sv
