-F ../../rtl/gnl.f
tb_track.sv
