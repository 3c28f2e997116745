`include "common/thr_ecc.svh"

module thr_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = `THR_SECDED_CHECK_W(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              err_cor_o,
    output logic              err_unc_o
);

  localparam logic [DATA_W*CHECK_W-1:0] Columns =
      (DATA_W * CHECK_W)'(thr_ecc_pkg::secded_columns(DATA_W, CHECK_W));

  logic [CHECK_W-1:0] syndrome;
  logic [DATA_W-1:0] flip;
  logic check_bit_error;

  always_comb begin
    syndrome = code_i[CODE_W-1:DATA_W];
    for (int unsigned i = 0; i < DATA_W; i++) begin
      syndrome ^= {CHECK_W{code_i[i]}} & Columns[i*CHECK_W+:CHECK_W];
    end
  end

  // correction
  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      flip[i] = syndrome == Columns[i*CHECK_W+:CHECK_W];
    end
  end

  assign data_o = code_i[DATA_W-1:0] ^ flip;
  assign check_bit_error = $onehot(syndrome);
  assign err_cor_o = (|flip) || check_bit_error;
  assign err_unc_o = (|syndrome) && !err_cor_o;

endmodule
