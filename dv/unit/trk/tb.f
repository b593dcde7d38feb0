-F ../../../rtl/gnl.f
tb_trk.sv
