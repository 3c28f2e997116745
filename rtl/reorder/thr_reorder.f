reorder/thr_reorder_pushq.sv
reorder/thr_reorder_admit.sv
reorder/thr_reorder_stage.sv
reorder/thr_reorder_free.sv
reorder/thr_reorder_store.sv
reorder/thr_reorder_deliver.sv
reorder/thr_reorder.sv
