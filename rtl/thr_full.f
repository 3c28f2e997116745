+incdir+.
+incdir+common
thr_pkg.sv
-F thr_common.f
-F thr_units.f
thr_top.sv
