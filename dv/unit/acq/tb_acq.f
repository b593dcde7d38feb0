-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/lib/lib.f
-F ../../../rtl/acq/acq.f
tb_acq.sv
