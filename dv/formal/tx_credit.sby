[tasks]
typical
minimum
reach

[options]
typical: mode prove
typical: depth 8
minimum: mode prove
minimum: depth 8
reach: mode cover
reach: depth 24

[engines]
smtbmc yices

[script]
typical: read_slang -DSYNTHESIS -I rtl -G ADVERTISE_DATA=32 -G ADVERTISE_CTRL=16 --top tx_credit_props rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/common/thr_crc32_step.sv rtl/tx/thr_tx_sched.sv rtl/tx/thr_framer.sv tx_credit_props.sv
minimum: read_slang -DSYNTHESIS -I rtl -G ADVERTISE_DATA=8 -G ADVERTISE_CTRL=5 --top tx_credit_props rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/common/thr_crc32_step.sv rtl/tx/thr_tx_sched.sv rtl/tx/thr_framer.sv tx_credit_props.sv
reach: read_slang -DSYNTHESIS -I rtl -G ADVERTISE_DATA=8 -G ADVERTISE_CTRL=5 --top tx_credit_props rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/common/thr_crc32_step.sv rtl/tx/thr_tx_sched.sv rtl/tx/thr_framer.sv tx_credit_props.sv
prep -top tx_credit_props

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
rtl/common/thr_fifo.sv ../../rtl/common/thr_fifo.sv
rtl/common/thr_crc32_step.sv ../../rtl/common/thr_crc32_step.sv
rtl/tx/thr_tx_sched.sv ../../rtl/tx/thr_tx_sched.sv
rtl/tx/thr_framer.sv ../../rtl/tx/thr_framer.sv
tx_credit_props.sv
