--timescale 1ps/1ps
-F ../../rtl/pkg/pkg.f
+incdir+../tb
../tb/gnl_tb_axil_if.sv
../tb/gnl_tb_axi_if.sv
../tb/gnl_tb_pkg.sv
../tb/gnl_tb_axi_mem.sv
../tb/gnl_tb_adc.sv
../tb/gnl_tb_cover.sv
../tb/gnl_tb_top.sv
gnl_gates_time_tie.sv
gnl_gates_time.sv
gnl_top_gates.sv
-F ../macros/macros.f
