`include "thr_assert.svh"

module thr_pin_reg #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] pin_i,
    output logic [WIDTH-1:0] pin_o
);

  logic [WIDTH-1:0] pin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_q <= '0;
    end else begin
      pin_q <= pin_i;
    end
  end

  assign pin_o = pin_q;

  `THR_ASSERT_KNOWN(pin_known, pin_i)

endmodule
