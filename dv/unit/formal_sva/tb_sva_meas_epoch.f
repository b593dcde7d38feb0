-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/lib/lib.f
-F ../../../rtl/trk/trk.f
+incdir+.
../../../rtl/time/gnl_time_base.sv
tb_sva_meas_epoch.sv
