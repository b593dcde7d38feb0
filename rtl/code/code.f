gnl_code_pkg.sv
gnl_code_load.sv
gnl_code.sv
