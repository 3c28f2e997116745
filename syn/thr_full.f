+incdir+../rtl
+incdir+../rtl/common
../rtl/thr_pkg.sv
../rtl/common/thr_ecc_pkg.sv
../rtl/common/thr_fifo.sv
../rtl/common/thr_crc32_step.sv
../rtl/common/thr_secded_enc.sv
../rtl/common/thr_secded_dec.sv
../rtl/common/thr_ram_1p.sv
../rtl/common/thr_ram_1r1w.sv
../rtl/common/thr_ecc_ram.sv
-F ../rtl/thr_units.f
../rtl/thr_top.sv
