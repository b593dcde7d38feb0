-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/lib/lib.f
-F ../../../rtl/code/code.f
tb_code.sv
