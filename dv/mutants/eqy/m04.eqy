# the unmutated file is kept under build/gold/ of the mutant copy
[gold]
plugin -i slang
read_slang -D SYNTHESIS -I rtl --top thr_framer rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/common/thr_crc32_step.sv build/gold/rtl/tx/thr_framer.sv
prep -top thr_framer
async2sync

[gate]
plugin -i slang
read_slang -D SYNTHESIS -I rtl --top thr_framer rtl/thr_pkg.sv rtl/common/thr_fifo.sv rtl/common/thr_crc32_step.sv rtl/tx/thr_framer.sv
prep -top thr_framer
async2sync

[strategy sby]
use sby
depth 10
engine smtbmc yices
