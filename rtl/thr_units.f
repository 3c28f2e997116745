ingress/thr_policer.sv
ingress/thr_knockout.sv
ingress/thr_ingress_fifo.sv
ingress/thr_ingress.sv
ingress/thr_ingress_port.sv
mcast/thr_lane_fifo.sv
mcast/thr_mcast.sv
assembler/thr_asm_pkg.sv
assembler/thr_asm_window.sv
assembler/thr_asm_pick.sv
assembler/thr_asm_decide.sv
assembler/thr_asm_store.sv
assembler/thr_asm_close.sv
assembler/thr_assembler.sv
send/thr_send_pkg.sv
send/thr_send_dir_free.sv
send/thr_send_dir_window.sv
send/thr_send_dir_backlog.sv
send/thr_send_dir.sv
send/thr_send_admit.sv
send/thr_send_ctx_issue.sv
send/thr_send_ctx_update.sv
send/thr_send_ctx.sv
send/thr_send_peer.sv
send/thr_send_silence.sv
send/thr_timer_wheel.sv
send/thr_retx_buf.sv
send/thr_send.sv
tx/thr_tx_sched.sv
tx/thr_framer.sv
tx/thr_ctrl_gen.sv
tx/thr_tclose_build.sv
tx/thr_tx.sv
resync/thr_resync.sv
rx/thr_rx_pkg.sv
rx/thr_rx_inbuf.sv
rx/thr_rx_parser.sv
rx/thr_rx_data.sv
rx/thr_rx_scan.sv
rx/thr_rx_ctx_issue.sv
rx/thr_rx_ctx_restart.sv
rx/thr_rx_ctx_filter.sv
rx/thr_rx_ctx_update.sv
rx/thr_rx_ctx_bits.sv
rx/thr_rx_ctrl_queue.sv
rx/thr_rx_pb_offer.sv
rx/thr_rx_ctx_read.sv
rx/thr_rx_ctx.sv
rx/thr_tick_close.sv
rx/thr_tick_tracker.sv
rx/thr_rx.sv
reorder/thr_reorder_pushq.sv
reorder/thr_reorder_admit.sv
reorder/thr_reorder_stage.sv
reorder/thr_reorder_free.sv
reorder/thr_reorder_store.sv
reorder/thr_reorder_deliver.sv
reorder/thr_reorder.sv
regs/thr_err_log.sv
regs/thr_stats.sv
regs/thr_regs_pkg.sv
regs/thr_regs_decode.sv
regs/thr_regs.sv
port/thr_apb_port.sv
port/thr_pin_reg.sv
