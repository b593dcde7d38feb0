-F ../../../rtl/lib/lib.f
tb_async_fifo.sv
