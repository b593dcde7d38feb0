gnl_loop_pkg.sv
gnl_loop_ucode_pkg.sv
gnl_loop_ucode.sv
gnl_loop_alu.sv
gnl_loop_log2.sv
gnl_loop_mul.sv
gnl_loop_cordic.sv
gnl_loop_div.sv
gnl_loop_core.sv
gnl_loop.sv
