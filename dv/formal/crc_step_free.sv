// Stand-in for thr_crc32_step in the assembler proof. The result is left free, because the
// packet properties do not depend on the CRC and the XOR trees only slow the solver.
module thr_crc32_step #(
    parameter int unsigned BYTES = 16
) (
    input  logic [         31:0] crc_i,
    input  logic [8*BYTES-1 : 0] data_i,
    output logic [         31:0] crc_o
);

  (* anyseq *) logic [31:0] free;

  assign crc_o = free;

  logic unused;
  assign unused = ^{crc_i, data_i};

endmodule
