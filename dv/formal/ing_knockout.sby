[tasks]
ports8
reach

[options]
ports8: mode prove
ports8: depth 2
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
ports8: read_slang -DSYNTHESIS -I rtl -G PORTS=8 --top ing_knockout_props rtl/ingress/thr_knockout.sv ing_knockout_props.sv
reach: read_slang -DSYNTHESIS -I rtl -G PORTS=8 --top ing_knockout_props rtl/ingress/thr_knockout.sv ing_knockout_props.sv
prep -top ing_knockout_props

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/ingress/thr_knockout.sv ../../rtl/ingress/thr_knockout.sv
ing_knockout_props.sv
