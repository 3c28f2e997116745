`include "thr_assert.svh"

// Simulation model of a one-read, one-write fakeregfile macro. The array stands for the macro
// and is never synthesized, which is why it may exceed the flop limit.
module thr_fakeregfile_model #(
    parameter  int unsigned WORDS  = 64,
    parameter  int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = unsigned'($clog2(WORDS))
) (
    input  logic              rclk_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [  BITS-1:0] rdata_o,
    input  logic              wclk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [  BITS-1:0] wdata_i,
    input  logic [  BITS-1:0] wmask_i
);

  logic [BITS-1:0] mem_q[WORDS];

  // write mask bits are taken as active high
  always_ff @(posedge wclk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= (wdata_i & wmask_i) | (mem_q[waddr_i] & ~wmask_i);
    end
  end

  // With one clock on both ports, a read of the address written at the same edge returns the
  // old word.
  always_ff @(posedge rclk_i) begin
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  `THR_ASSERT_KNOWN(re_known, re_i, rclk_i, 1'b1)
  `THR_ASSERT_KNOWN(we_known, we_i, wclk_i, 1'b1)
  `THR_ASSERT(read_known, re_i |-> !$isunknown(raddr_i), rclk_i, 1'b1)
  `THR_ASSERT(write_known, we_i |-> !$isunknown(waddr_i), wclk_i, 1'b1)

endmodule
