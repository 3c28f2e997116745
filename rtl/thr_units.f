ingress/thr_ingress.sv
mcast/thr_mcast.sv
assembler/thr_assembler.sv
send/thr_send.sv
tx/thr_tx.sv
rx/thr_rx.sv
reorder/thr_reorder.sv
regs/thr_regs.sv
