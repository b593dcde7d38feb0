-F pkg/pkg.f
-F lib/lib.f
-F fe/fe.f
-F imit/imit.f
-F dec/dec.f
-F code/code.f
-F acq/acq.f
-F dfft/dfft.f
-F det/det.f
-F trk/trk.f
-F loop/loop.f
-F time/time.f
top/gnl_top.sv
