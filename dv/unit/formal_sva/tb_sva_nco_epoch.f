-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/lib/lib.f
-F ../../../rtl/trk/trk.f
+incdir+.
tb_sva_nco_epoch.sv
