gnl_dec_rq.sv
gnl_dec_snap.sv
gnl_dec.sv
