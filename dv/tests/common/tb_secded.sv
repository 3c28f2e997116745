`include "common/thr_ecc.svh"

module tb_secded #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = `THR_SECDED_CODE_W(DATA_W)
) (
    input  logic [DATA_W-1:0] enc_data_i,
    output logic [CODE_W-1:0] enc_code_o,
    input  logic [CODE_W-1:0] dec_code_i,
    output logic [DATA_W-1:0] dec_data_o,
    output logic              dec_err_cor_o,
    output logic              dec_err_unc_o
);

  thr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(enc_data_i),
      .code_o(enc_code_o)
  );

  thr_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i(dec_code_i),
      .data_o(dec_data_o),
      .err_cor_o(dec_err_cor_o),
      .err_unc_o(dec_err_unc_o)
  );

endmodule
