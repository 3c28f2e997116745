[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 1
reach: mode cover
reach: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I rtl --top asm_window_props rtl/thr_pkg.sv rtl/assembler/thr_asm_pkg.sv rtl/assembler/thr_asm_window.sv asm_window_props.sv
prep -top asm_window_props
memory_map
opt -fast

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
rtl/assembler/thr_asm_pkg.sv ../../rtl/assembler/thr_asm_pkg.sv
rtl/assembler/thr_asm_window.sv ../../rtl/assembler/thr_asm_window.sv
asm_window_props.sv
