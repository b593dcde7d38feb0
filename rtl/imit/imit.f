gnl_imit_notch.sv
gnl_imit.sv
