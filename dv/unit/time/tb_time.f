-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/lib/lib.f
-F ../../../rtl/time/time.f
+incdir+.
tb_time.sv
