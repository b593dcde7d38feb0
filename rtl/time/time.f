gnl_time_unit_regs.sv
gnl_time_regs.sv
gnl_time_base.sv
gnl_time_shadow.sv
gnl_time_sig.sv
gnl_time_flags.sv
gnl_time_chan.sv
gnl_time_jobq.sv
gnl_time_rec.sv
gnl_time.sv
