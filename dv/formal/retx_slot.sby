[tasks]
slots
pairdown
reach
count

[options]
vcd_sim on
slots: mode prove
slots: depth 2
pairdown: mode bmc
pairdown: depth 12
reach: mode cover
reach: depth 12
count: mode prove
count: depth 2

[engines]
smtbmc bitwuzla

[script]
! grep -q 'NUM_SLOTS = 256;' rtl/thr_pkg.sv
! grep -q 'NUM_CORES = 32;' rtl/thr_pkg.sv
! sed 's/NUM_SLOTS = 256;/NUM_SLOTS = 64;/' rtl/thr_pkg.sv > thr_pkg_small.sv
! sed 's/NUM_CORES = 32;/NUM_CORES = 4;/' thr_pkg_small.sv > thr_pkg_count.sv
slots: read_slang -DSYNTHESIS -I rtl --top retx_slot_props thr_pkg_small.sv rtl/send/thr_send_pkg.sv rtl/common/thr_fifo.sv rtl/send/thr_send_dir_free.sv rtl/send/thr_send_dir_window.sv rtl/send/thr_send_dir_backlog.sv rtl/send/thr_send_dir.sv rtl/send/thr_send_admit.sv retx_slot_props.sv
count: read_slang -DSYNTHESIS -DCHECK_COUNT -I rtl --top retx_slot_props thr_pkg_count.sv rtl/send/thr_send_pkg.sv rtl/common/thr_fifo.sv rtl/send/thr_send_dir_free.sv rtl/send/thr_send_dir_window.sv rtl/send/thr_send_dir_backlog.sv rtl/send/thr_send_dir.sv rtl/send/thr_send_admit.sv retx_slot_props.sv
pairdown: read_slang -DSYNTHESIS -DPEER_TIMING -I rtl --top retx_slot_props thr_pkg_small.sv rtl/send/thr_send_pkg.sv rtl/common/thr_fifo.sv rtl/send/thr_send_dir_free.sv rtl/send/thr_send_dir_window.sv rtl/send/thr_send_dir_backlog.sv rtl/send/thr_send_dir.sv rtl/send/thr_send_admit.sv retx_slot_props.sv
reach: read_slang -DSYNTHESIS -DCHECK_REACH -I rtl --top retx_slot_props thr_pkg_small.sv rtl/send/thr_send_pkg.sv rtl/common/thr_fifo.sv rtl/send/thr_send_dir_free.sv rtl/send/thr_send_dir_window.sv rtl/send/thr_send_dir_backlog.sv rtl/send/thr_send_dir.sv rtl/send/thr_send_admit.sv retx_slot_props.sv
prep -top retx_slot_props
cutpoint w:u_dir.u_backlog.full_q
opt_clean

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
rtl/send/thr_send_pkg.sv ../../rtl/send/thr_send_pkg.sv
rtl/common/thr_fifo.sv ../../rtl/common/thr_fifo.sv
rtl/send/thr_send_dir_free.sv ../../rtl/send/thr_send_dir_free.sv
rtl/send/thr_send_dir_window.sv ../../rtl/send/thr_send_dir_window.sv
rtl/send/thr_send_dir_backlog.sv ../../rtl/send/thr_send_dir_backlog.sv
rtl/send/thr_send_dir.sv ../../rtl/send/thr_send_dir.sv
rtl/send/thr_send_admit.sv ../../rtl/send/thr_send_admit.sv
retx_slot_props.sv
