-F ../../../rtl/lib/lib.f
tb_sva_fifo_stale_ack.sv
