../../../rtl/pkg/gnl_pkg.sv
../../../rtl/trk/gnl_trk_pkg.sv
../../../rtl/trk/gnl_trk_sched.sv
tb_sva_trk_sched.sv
