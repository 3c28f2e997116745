[tasks]
banks
reach

[options]
banks: mode prove
banks: depth 1
reach: mode cover
reach: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl -G BANK_DEPTH=2 --top ing_banks_props rtl/thr_pkg.sv rtl/ingress/thr_ingress_fifo.sv ing_banks_props.sv
prep -top ing_banks_props
memory_map
opt -fast

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
rtl/ingress/thr_ingress_fifo.sv ../../rtl/ingress/thr_ingress_fifo.sv
ing_banks_props.sv
