`include "common/thr_ecc.svh"

module thr_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = `THR_SECDED_CHECK_W(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  // hsiao columns, weight 3 first, then 5 and 7
  function automatic logic [DATA_W*CHECK_W-1:0] build_columns();
    logic [DATA_W*CHECK_W-1:0] columns;
    int unsigned found;
    columns = '0;
    found   = 0;
    for (int unsigned weight = 3; weight <= CHECK_W; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CHECK_W); value++) begin
        if (unsigned'($countones(value)) == weight && found < DATA_W) begin
          columns[found*CHECK_W+:CHECK_W] = CHECK_W'(value);
          found++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [DATA_W*CHECK_W-1:0] Columns = build_columns();

  logic [CHECK_W-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      check ^= {CHECK_W{data_i[i]}} & Columns[i*CHECK_W+:CHECK_W];
    end
  end

  assign code_o = {check, data_i};

endmodule
