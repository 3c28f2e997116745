`include "thr_assert.svh"

// Simulation model of a single-port fakeram macro. The array stands for the macro and is
// never synthesized, which is why it may exceed the flop limit.
module thr_fakeram_model #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned BITS   = 32,
    localparam int unsigned ADDR_W = unsigned'($clog2(WORDS))
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [  BITS-1:0] wdata_i,
    output logic [  BITS-1:0] rdata_o
);

  logic [BITS-1:0] mem_q[WORDS];

  // The Liberty file gives only the clk to rd_out arc, not the output during a write. The model
  // passes the write data through, so a wrapper that relies on the output holding a read fails.
  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
        rdata_o <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

  `THR_ASSERT_KNOWN(ce_known, ce_i, clk_i, 1'b1)
  `THR_ASSERT(access_known, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
