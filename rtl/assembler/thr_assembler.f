assembler/thr_assembler.sv
