`include "thr_assert.svh"

module thr_rx_ctx_filter
  import thr_pkg::*;
  import thr_rx_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the filter reads the kind, the sequence and the window fields only
    input  thr_rx_op_t               op_i,
    input  logic                     stale_i,
    input  thr_rx_ctx_t              held_i,
    input  logic                     forward_i,
    input  logic                     refused_i,
    input  thr_rx_ctx_t              ok_word_i,
    input  thr_rx_ctx_t              refused_word_i,
    // verilator lint_on UNUSEDSIGNAL
    input  thr_rx_ctx_t              write_word_i,
    output thr_rx_ctx_t              ctx_o,
    output thr_rx_dec_e              dec_o,
    output logic        [DIST_W-1:0] dist_o
);

  // The word is classified as held, as written if admitted and as written if refused, and the
  // admission answer picks one at the end, because it arrives late in the cycle.
  thr_rx_dec_e              held_dec;
  thr_rx_dec_e              ok_dec;
  thr_rx_dec_e              refused_dec;
  logic        [DIST_W-1:0] held_dist;
  logic        [DIST_W-1:0] ok_dist;
  logic        [DIST_W-1:0] refused_dist;

  assign ctx_o = forward_i ? write_word_i : held_i;

  assign held_dec = classify(
      op_i.kind, op_i.seq, stale_i, held_i.expected, held_i.received, held_i.lost
  );
  assign ok_dec = classify(
      op_i.kind, op_i.seq, stale_i, ok_word_i.expected, ok_word_i.received, ok_word_i.lost
  );
  assign refused_dec = classify(
      op_i.kind,
      op_i.seq,
      stale_i,
      refused_word_i.expected,
      refused_word_i.received,
      refused_word_i.lost
  );
  assign held_dist = DIST_W'(op_i.seq - held_i.expected);
  assign ok_dist = DIST_W'(op_i.seq - ok_word_i.expected);
  assign refused_dist = DIST_W'(op_i.seq - refused_word_i.expected);

  always_comb begin
    if (!forward_i) begin
      dec_o  = held_dec;
      dist_o = held_dist;
    end else if (refused_i) begin
      dec_o  = refused_dec;
      dist_o = refused_dist;
    end else begin
      dec_o  = ok_dec;
      dist_o = ok_dist;
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(late_select_classifies, valid_i |-> dec_o == classify(
                                      op_i.kind, op_i.seq, stale_i, ctx_o.expected,
                                      ctx_o.received, ctx_o.lost))
  `THR_ASSERT(late_select_distance, valid_i |-> dist_o == DIST_W'(op_i.seq - ctx_o.expected))
  // verilator lint_on SYNCASYNCNET

endmodule
