gnl_pkg.sv
gnl_reg_pkg.sv
