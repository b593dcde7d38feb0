gnl_fe_band.sv
gnl_fe.sv
