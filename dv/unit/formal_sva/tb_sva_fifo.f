-F ../../../rtl/lib/lib.f
tb_sva_fifo.sv
