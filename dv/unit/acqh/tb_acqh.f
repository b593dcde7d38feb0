-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/lib/lib.f
-F ../../../rtl/code/code.f
-F ../../../rtl/acq/acq.f
-F ../../../rtl/dfft/dfft.f
-F ../../../rtl/det/det.f
tb_acqh.sv
../../tb/gnl_tb_core_tick.sv
