# the unmutated file is kept under build/gold/ of the mutant copy
[gold]
plugin -i slang
read_slang -D SYNTHESIS -I rtl --unroll-limit 100000 --top thr_assembler rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/common/thr_crc32_step.sv rtl/mcast/thr_lane_fifo.sv build/gold/rtl/assembler/thr_assembler.sv
prep -top thr_assembler
async2sync

[gate]
plugin -i slang
read_slang -D SYNTHESIS -I rtl --unroll-limit 100000 --top thr_assembler rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/common/thr_crc32_step.sv rtl/mcast/thr_lane_fifo.sv rtl/assembler/thr_assembler.sv
prep -top thr_assembler
async2sync

[strategy sby]
use sby
depth 10
engine smtbmc yices
