tx/thr_tx_sched.sv
tx/thr_framer.sv
tx/thr_ctrl_gen.sv
tx/thr_tclose_build.sv
tx/thr_tx.sv
