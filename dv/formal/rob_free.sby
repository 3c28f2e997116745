[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 24

[engines]
prove: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
!sed -e 's/ROB_BLOCKS = 512;/ROB_BLOCKS = 8;/' rtl/thr_pkg.sv > thr_pkg_small.sv
!grep -q 'ROB_BLOCKS = 8;' thr_pkg_small.sv
read_slang -DSYNTHESIS -I rtl --top rob_free_props thr_pkg_small.sv rtl/reorder/thr_reorder_free.sv rob_free_props.sv
prep -top rob_free_props
memory_map
opt -fast

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
rtl/reorder/thr_reorder_free.sv ../../rtl/reorder/thr_reorder_free.sv
rob_free_props.sv
