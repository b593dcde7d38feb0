-F ../../../rtl/lib/lib.f
tb_fifo_reset_race.sv
