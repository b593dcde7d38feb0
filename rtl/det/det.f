gnl_det_mul.sv
gnl_det_eval.sv
gnl_det_drift.sv
gnl_det_ver.sv
gnl_det_pass.sv
gnl_det.sv
