assembler/thr_asm_pkg.sv
assembler/thr_asm_window.sv
assembler/thr_asm_pick.sv
assembler/thr_asm_decide.sv
assembler/thr_asm_store.sv
assembler/thr_asm_close.sv
assembler/thr_assembler.sv
