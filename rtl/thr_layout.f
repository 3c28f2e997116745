+define+THR_LAYOUT_SIZE
-f thr_full.f
