[tasks]
depth4
depth3

[options]
mode prove
depth4: depth 6
depth3: depth 5

[engines]
smtbmc yices

[script]
depth4: read_slang -DSYNTHESIS -I rtl -G DEPTH=4 --top fifo_props rtl/common/thr_fifo.sv fifo_props.sv
depth3: read_slang -DSYNTHESIS -I rtl -G DEPTH=3 --top fifo_props rtl/common/thr_fifo.sv fifo_props.sv
prep -top fifo_props

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/common/thr_fifo.sv ../../rtl/common/thr_fifo.sv
fifo_props.sv
