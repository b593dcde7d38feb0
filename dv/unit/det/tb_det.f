-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/lib/lib.f
-F ../../../rtl/dfft/dfft.f
-F ../../../rtl/det/det.f
tb_gnl_det.sv
../../tb/gnl_tb_core_tick.sv
