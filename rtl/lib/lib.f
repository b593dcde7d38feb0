gnl_rst_sync.sv
gnl_sync_bit.sv
gnl_sync_req_ack.sv
gnl_delay.sv
gnl_clk_gate.sv
gnl_ram_pkg.sv
gnl_ram_1p.sv
gnl_ram_1r1w.sv
gnl_async_fifo.sv
