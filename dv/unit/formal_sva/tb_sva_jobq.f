../../../rtl/pkg/gnl_pkg.sv
../../../rtl/time/gnl_time_jobq.sv
tb_sva_jobq.sv
