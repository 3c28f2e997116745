`include "thr_assert.svh"

module thr_rx_ctx_restart
  import thr_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic [    EP_W-1:0] peer_i,
    output logic                issue_o,
    output logic [RX_CTX_W-1:0] ctx_o,
    input  logic                grant_i,
    input  logic                write_i,
    input  logic [RX_CTX_W-1:0] write_ctx_i,
    output logic                done_o
);

  // restart of one peer, one context per issue slot
  logic              busy_q;
  logic              issue_q;
  logic [  EP_W-1:0] peer_q;
  logic [CORE_W-1:0] core_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      issue_q <= 1'b0;
      peer_q  <= '0;
      core_q  <= '0;
    end else begin
      if (start_i) begin
        busy_q  <= 1'b1;
        issue_q <= 1'b1;
        peer_q  <= peer_i;
        core_q  <= '0;
      end else if (grant_i) begin
        core_q <= core_q + 1'b1;
        if (core_q == CORE_W'(NUM_CORES - 1)) issue_q <= 1'b0;
      end
      if (done_o) busy_q <= 1'b0;
    end
  end

  assign issue_o = issue_q;
  assign ctx_o   = {peer_q, core_q};
  assign done_o  = write_i && write_ctx_i[CORE_W-1:0] == CORE_W'(NUM_CORES - 1);

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(restart_one_at_a_time, start_i |-> !busy_q)
  `THR_ASSERT(grant_while_issuing, grant_i |-> issue_q)
  `THR_ASSERT(write_while_busy, write_i |-> busy_q && write_ctx_i[RX_CTX_W-1:CORE_W] == peer_q)
  // verilator lint_on SYNCASYNCNET

endmodule
