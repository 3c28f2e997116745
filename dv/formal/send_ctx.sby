[tasks]
window
wheel
reach

[options]
window: mode prove
window: depth 2
wheel: mode prove
wheel: depth 2
reach: mode cover
reach: depth 2

[engines]
smtbmc bitwuzla

[script]
window: read_slang -DSYNTHESIS -DCHECK_WINDOW -I rtl --top send_ctx_props rtl/thr_pkg.sv rtl/send/thr_send_pkg.sv rtl/send/thr_send_ctx_update.sv send_ctx_props.sv
wheel: read_slang -DSYNTHESIS -DCHECK_WHEEL -I rtl --top send_ctx_props rtl/thr_pkg.sv rtl/send/thr_send_pkg.sv rtl/send/thr_send_ctx_update.sv send_ctx_props.sv
reach: read_slang -DSYNTHESIS -DCHECK_REACH -I rtl --top send_ctx_props rtl/thr_pkg.sv rtl/send/thr_send_pkg.sv rtl/send/thr_send_ctx_update.sv send_ctx_props.sv
prep -top send_ctx_props

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
rtl/send/thr_send_pkg.sv ../../rtl/send/thr_send_pkg.sv
rtl/send/thr_send_ctx_update.sv ../../rtl/send/thr_send_ctx_update.sv
send_ctx_props.sv
