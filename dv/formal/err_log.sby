[tasks]
count4
count3
count2
records

[options]
count4: mode prove
count4: depth 2
count3: mode prove
count3: depth 2
count2: mode prove
count2: depth 2
records: mode prove
records: depth 2

[engines]
smtbmc bitwuzla

[script]
count4: read_slang -DSYNTHESIS -I rtl -G OVF_W=4 --top err_log_props rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/regs/thr_err_log.sv err_log_props.sv
count3: read_slang -DSYNTHESIS -I rtl -G OVF_W=3 --top err_log_props rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/regs/thr_err_log.sv err_log_props.sv
count2: read_slang -DSYNTHESIS -I rtl -G OVF_W=2 --top err_log_props rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/regs/thr_err_log.sv err_log_props.sv
records: read_slang -DSYNTHESIS -DCHECK_RECORDS -I rtl -G OVF_W=8 --top err_log_props rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/regs/thr_err_log.sv err_log_props.sv
prep -top err_log_props

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
rtl/common/thr_fifo.sv ../../rtl/common/thr_fifo.sv
rtl/regs/thr_err_log.sv ../../rtl/regs/thr_err_log.sv
err_log_props.sv
