[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 40

[engines]
prove: smtbmc bitwuzla
reach: smtbmc yices

[script]
!sed -e 's/NUM_BINS = 64;/NUM_BINS = 2;/' -e 's/ROB_BLOCKS = 512;/ROB_BLOCKS = 4;/' rtl/thr_pkg.sv > thr_pkg_small.sv
!grep -q 'NUM_BINS = 2;' thr_pkg_small.sv
!grep -q 'ROB_BLOCKS = 4;' thr_pkg_small.sv
read_slang -DSYNTHESIS -I rtl --top rob_blocks_props thr_pkg_small.sv ecc_ram_model.sv rtl/reorder/thr_reorder_free.sv rtl/reorder/thr_reorder_store.sv rob_blocks_props.sv
prep -top rob_blocks_props
memory_map
opt -fast

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
rtl/reorder/thr_reorder_free.sv ../../rtl/reorder/thr_reorder_free.sv
rtl/reorder/thr_reorder_store.sv ../../rtl/reorder/thr_reorder_store.sv
ecc_ram_model.sv
rob_blocks_props.sv
