gnl_acq_replica.sv
gnl_acq_lanes.sv
gnl_acq_ct.sv
gnl_acq.sv
