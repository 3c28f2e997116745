# unmutated rtl in build/gold/rtl of the mutant copy, assertions left out

# layout size
design -reset
plugin -i slang
read_slang -D SYNTHESIS -F build/gold/rtl/thr_layout.f --top thr_regs
prep -top thr_regs
flatten
memory_map
async2sync
rename thr_regs gold
design -stash gold

read_slang -D SYNTHESIS -F rtl/thr_layout.f --top thr_regs
prep -top thr_regs
flatten
memory_map
async2sync
rename thr_regs gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert

# full size
design -reset
plugin -i slang
read_slang -D SYNTHESIS -F build/gold/rtl/thr_full.f --top thr_regs
prep -top thr_regs
flatten
memory_map
async2sync
rename thr_regs gold
design -stash gold

read_slang -D SYNTHESIS -F rtl/thr_full.f --top thr_regs
prep -top thr_regs
flatten
memory_map
async2sync
rename thr_regs gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
