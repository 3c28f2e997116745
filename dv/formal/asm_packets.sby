[tasks]
bounded
reach

[options]
bounded: mode bmc
bounded: depth 10
reach: mode cover
reach: depth 30

[engines]
bounded: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
!sed -e 's/NUM_CORES = 32;/NUM_CORES = 2;/' -e 's/NUM_ENDPOINTS = 64;/NUM_ENDPOINTS = 4;/' -e 's/OPEN_ASM = 64;/OPEN_ASM = 4;/' -e 's/ASM_AGE_LIMIT = 64;/ASM_AGE_LIMIT = 8;/' -e 's/NUM_SLOTS = 256;/NUM_SLOTS = 8;/' rtl/thr_pkg.sv > thr_pkg_small.sv
!grep -q 'NUM_CORES = 2;' thr_pkg_small.sv && grep -q 'NUM_ENDPOINTS = 4;' thr_pkg_small.sv && grep -q 'OPEN_ASM = 4;' thr_pkg_small.sv && grep -q 'ASM_AGE_LIMIT = 8;' thr_pkg_small.sv && grep -q 'NUM_SLOTS = 8;' thr_pkg_small.sv
read_slang -DSYNTHESIS -I rtl --top asm_packets_props thr_pkg_small.sv crc_step_free.sv rtl/common/thr_fifo.sv rtl/mcast/thr_lane_fifo.sv rtl/assembler/thr_asm_pkg.sv rtl/assembler/thr_asm_window.sv rtl/assembler/thr_asm_pick.sv rtl/assembler/thr_asm_decide.sv rtl/assembler/thr_asm_store.sv rtl/assembler/thr_asm_close.sv rtl/assembler/thr_assembler.sv asm_packets_props.sv
prep -top asm_packets_props
memory_map
opt -fast

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
crc_step_free.sv
rtl/common/thr_fifo.sv ../../rtl/common/thr_fifo.sv
rtl/mcast/thr_lane_fifo.sv ../../rtl/mcast/thr_lane_fifo.sv
rtl/assembler/thr_asm_pkg.sv ../../rtl/assembler/thr_asm_pkg.sv
rtl/assembler/thr_asm_window.sv ../../rtl/assembler/thr_asm_window.sv
rtl/assembler/thr_asm_pick.sv ../../rtl/assembler/thr_asm_pick.sv
rtl/assembler/thr_asm_decide.sv ../../rtl/assembler/thr_asm_decide.sv
rtl/assembler/thr_asm_store.sv ../../rtl/assembler/thr_asm_store.sv
rtl/assembler/thr_asm_close.sv ../../rtl/assembler/thr_asm_close.sv
rtl/assembler/thr_assembler.sv ../../rtl/assembler/thr_assembler.sv
asm_packets_props.sv
