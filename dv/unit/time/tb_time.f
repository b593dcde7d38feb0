-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/lib/lib.f
-F ../../../rtl/time/time.f
+incdir+.
../../tb/gnl_tb_cover.sv
tb_time.sv
