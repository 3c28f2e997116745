thr_send_pkg.sv
thr_send_dir_free.sv
thr_send_dir_window.sv
thr_send_dir_backlog.sv
thr_send_dir.sv
thr_send_admit.sv
thr_send_ctx_issue.sv
thr_send_ctx_update.sv
thr_send_ctx.sv
thr_send_peer.sv
thr_send_silence.sv
thr_timer_wheel.sv
thr_retx_buf.sv
thr_send.sv
