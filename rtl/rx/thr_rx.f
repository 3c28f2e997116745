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
