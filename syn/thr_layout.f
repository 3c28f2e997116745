+define+THR_LAYOUT_SIZE
-F thr_full.f
