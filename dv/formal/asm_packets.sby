[tasks]
prove
bounded
reach

[options]
prove: mode prove
prove: depth 4
bounded: mode bmc
bounded: depth 12
reach: mode cover
reach: depth 12

[engines]
prove: smtbmc bitwuzla
bounded: smtbmc bitwuzla
reach: smtbmc yices

[script]
!sed -e 's/NUM_CORES = 32;/NUM_CORES = 2;/' -e 's/NUM_ENDPOINTS = 64;/NUM_ENDPOINTS = 2;/' -e 's/OPEN_ASM = 64;/OPEN_ASM = 2;/' -e 's/ASM_AGE_LIMIT = 64;/ASM_AGE_LIMIT = 4;/' -e 's/NUM_SLOTS = 256;/NUM_SLOTS = 4;/' -e 's/MAX_EVENTS = 14;/MAX_EVENTS = 6;/' rtl/thr_pkg.sv > thr_pkg_small.sv
!for size in 'NUM_CORES = 2;' 'NUM_ENDPOINTS = 2;' 'OPEN_ASM = 2;' 'ASM_AGE_LIMIT = 4;' 'NUM_SLOTS = 4;' 'MAX_EVENTS = 6;'; do grep -q "$size" thr_pkg_small.sv || exit 1; done
prove: read_slang -DSYNTHESIS -I rtl --top asm_packets_props thr_pkg_small.sv crc_step_free.sv rtl/common/thr_fifo.sv rtl/mcast/thr_lane_fifo.sv rtl/assembler/thr_asm_pkg.sv asm_window_free.sv rtl/assembler/thr_asm_pick.sv rtl/assembler/thr_asm_decide.sv rtl/assembler/thr_asm_store.sv rtl/assembler/thr_asm_close.sv rtl/assembler/thr_assembler.sv asm_packets_props.sv
bounded: read_slang -DSYNTHESIS -DCHECK_WRITES -I rtl --top asm_packets_props thr_pkg_small.sv crc_step_free.sv rtl/common/thr_fifo.sv rtl/mcast/thr_lane_fifo.sv rtl/assembler/thr_asm_pkg.sv asm_window_free.sv rtl/assembler/thr_asm_pick.sv rtl/assembler/thr_asm_decide.sv rtl/assembler/thr_asm_store.sv rtl/assembler/thr_asm_close.sv rtl/assembler/thr_assembler.sv asm_packets_props.sv
reach: read_slang -DSYNTHESIS -I rtl --top asm_packets_props thr_pkg_small.sv crc_step_free.sv rtl/common/thr_fifo.sv rtl/mcast/thr_lane_fifo.sv rtl/assembler/thr_asm_pkg.sv asm_window_free.sv rtl/assembler/thr_asm_pick.sv rtl/assembler/thr_asm_decide.sv rtl/assembler/thr_asm_store.sv rtl/assembler/thr_asm_close.sv rtl/assembler/thr_assembler.sv asm_packets_props.sv
prep -top asm_packets_props
memory_map
opt -fast

[files]
rtl/thr_assert.svh ../../rtl/thr_assert.svh
rtl/thr_pkg.sv ../../rtl/thr_pkg.sv
crc_step_free.sv
asm_window_free.sv
rtl/common/thr_fifo.sv ../../rtl/common/thr_fifo.sv
rtl/mcast/thr_lane_fifo.sv ../../rtl/mcast/thr_lane_fifo.sv
rtl/assembler/thr_asm_pkg.sv ../../rtl/assembler/thr_asm_pkg.sv
rtl/assembler/thr_asm_pick.sv ../../rtl/assembler/thr_asm_pick.sv
rtl/assembler/thr_asm_decide.sv ../../rtl/assembler/thr_asm_decide.sv
rtl/assembler/thr_asm_store.sv ../../rtl/assembler/thr_asm_store.sv
rtl/assembler/thr_asm_close.sv ../../rtl/assembler/thr_asm_close.sv
rtl/assembler/thr_assembler.sv ../../rtl/assembler/thr_assembler.sv
asm_packets_props.sv
