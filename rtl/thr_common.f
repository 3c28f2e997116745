+incdir+.
common/thr_ecc_pkg.sv
common/thr_fifo.sv
common/thr_crc32_step.sv
common/thr_secded_enc.sv
common/thr_secded_dec.sv
common/thr_ram_1p.sv
common/thr_ram_1r1w.sv
common/thr_ecc_ram.sv
macros/fakeram7_128x64.sv
macros/fakeram7_2048x39.sv
macros/fakeram7_256x256.sv
macros/fakeram7_256x32.sv
macros/fakeram7_256x34.sv
macros/fakeram7_64x21.sv
macros/fakeram7_64x25.sv
macros/fakeram7_64x256.sv
macros/fakeram7_64x28.sv
macros/fakeram_256x128.sv
macros/fakeram_256x64.sv
macros/fakeram_32x46.sv
macros/fakeram_512x8.sv
macros/fakeram_64x20.sv
macros/fakeram_64x22.sv
macros/fakeregfile_128x64.sv
macros/fakeregfile_32x46.sv
macros/fakeregfile_64x64.sv
macros/thr_fakeram_model.sv
macros/thr_fakeregfile_model.sv
