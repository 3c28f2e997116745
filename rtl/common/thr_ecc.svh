`ifndef THR_ECC_SVH
`define THR_ECC_SVH

// check bits of one hsiao secded word
// 57 data bits would fit in 7 check bits. They take 8 so that every slice from 57 to 64 bits
// has the same code width.
`define THR_SECDED_CHECK_W(width) \
  ((width) <= 1 ? 3 : (width) <= 4 ? 4 : (width) <= 11 ? 5 : (width) <= 26 ? 6 : \
   (width) <= 56 ? 7 : 8)

`define THR_SECDED_CODE_W(width) ((width) + `THR_SECDED_CHECK_W(width))

// code word of thr_ecc_ram, one secded word per 64-bit slice
`define THR_ECC_CODE_W(width) \
  (((width) / 64) * 72 + \
   (((width) % 64) == 0 ? 0 : `THR_SECDED_CODE_W((width) % 64)))

`endif
