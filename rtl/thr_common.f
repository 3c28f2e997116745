+incdir+.
common/thr_fifo.sv
common/thr_crc32_step.sv
common/thr_secded_enc.sv
common/thr_secded_dec.sv
