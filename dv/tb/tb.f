--timescale 1ps/1ps
-F ../../rtl/gnl.f
+incdir+.
gnl_tb_axil_if.sv
gnl_tb_axi_if.sv
gnl_tb_pkg.sv
gnl_tb_axi_mem.sv
gnl_tb_adc.sv
gnl_tb_cover.sv
gnl_tb_top.sv
