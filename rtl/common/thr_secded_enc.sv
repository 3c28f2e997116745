`include "common/thr_ecc.svh"

module thr_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = `THR_SECDED_CHECK_W(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  localparam logic [DATA_W*CHECK_W-1:0] Columns =
      (DATA_W * CHECK_W)'(thr_ecc_pkg::secded_columns(DATA_W, CHECK_W));

  logic [CHECK_W-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      check ^= {CHECK_W{data_i[i]}} & Columns[i*CHECK_W+:CHECK_W];
    end
  end

  assign code_o = {check, data_i};

endmodule
