-F ../../rtl/pkg/pkg.f
-F ../../rtl/lib/lib.f
-F ../../rtl/fe/fe.f
-F ../../rtl/imit/imit.f
-F ../../rtl/dec/dec.f
tb_stats_fe_path.sv
tb_stats_fe.sv
