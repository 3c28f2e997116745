[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 30

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
!sed -e 's/WHEEL_SLOTS = 1024;/WHEEL_SLOTS = 8;/' -e 's/WHEEL_STEP = 8;/WHEEL_STEP = 2;/' rtl/thr_pkg.sv > thr_pkg_small.sv
!grep -q 'WHEEL_SLOTS = 8;' thr_pkg_small.sv && grep -q 'WHEEL_STEP = 2;' thr_pkg_small.sv
read_slang -DSYNTHESIS -I rtl --top wheel_lists_props thr_pkg_small.sv rtl/send/thr_send_pkg.sv ecc_ram_model.sv rtl/common/thr_fifo.sv rtl/send/thr_timer_wheel.sv wheel_lists_props.sv
prep -top wheel_lists_props
memory_map
opt -fast

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
rtl/send/thr_send_pkg.sv ../../rtl/send/thr_send_pkg.sv
rtl/common/thr_fifo.sv ../../rtl/common/thr_fifo.sv
rtl/send/thr_timer_wheel.sv ../../rtl/send/thr_timer_wheel.sv
ecc_ram_model.sv
wheel_lists_props.sv
