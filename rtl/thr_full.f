+incdir+.
+incdir+common
thr_pkg.sv
-f thr_common.f
-f thr_units.f
thr_top.sv
