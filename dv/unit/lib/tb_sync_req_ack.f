-F ../../../rtl/lib/lib.f
tb_sync_req_ack.sv
