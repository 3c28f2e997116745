resync/thr_resync.sv
