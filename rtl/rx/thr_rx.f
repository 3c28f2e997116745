rx/thr_rx_pkg.sv
rx/thr_rx_inbuf.sv
rx/thr_rx_parser.sv
rx/thr_rx_data.sv
rx/thr_rx_scan.sv
rx/thr_rx_ctx.sv
rx/thr_tick_tracker.sv
rx/thr_rx.sv
