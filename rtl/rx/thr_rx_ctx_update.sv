`include "thr_assert.svh"

module thr_rx_ctx_update
  import thr_pkg::*;
  import thr_rx_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared settings carry every unit's fields
    input  thr_cfg_t                       cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [NAK_TIME_W-1:0] now_i,
    input  logic                           valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // the packet lengths and reach are not part of the context
    input  thr_rx_op_t                     op_i,
    // verilator lint_on UNUSEDSIGNAL
    input  thr_rx_ctx_t                    ctx_i,
    input  thr_rx_dec_e                    dec_i,
    input  logic          [    DIST_W-1:0] dist_i,
    input  logic                           sack_due_i,
    input  logic                           nak_due_i,
    input  logic                           count_reset_i,
    output thr_rx_ctx_t                    ok_o,
    output thr_rx_ctx_t                    refused_o,
    output logic                           sack_o,
    output logic                           nak_o,
    output logic                           item_nak_o,
    output logic                           nak_stale_o,
    output thr_ctrl_item_t                 item_o
);

  function automatic logic [DIST_W:0] trailing_ones(input logic [WINDOW-1:0] value);
    logic [DIST_W:0] count;
    count = (DIST_W + 1)'(WINDOW);
    for (int index = WINDOW - 1; index >= 0; index--) begin
      if (!value[index]) count = (DIST_W + 1)'(index);
    end
    return count;
  endfunction

  // missing sequences below the highest one received
  function automatic logic [RECEIVED_W-1:0] missing_below_top(
      input logic [RECEIVED_W-1:0] received);
    logic [RECEIVED_W-1:0] missing;
    logic                  seen;
    seen = 1'b0;
    for (int index = RECEIVED_W - 1; index >= 0; index--) begin
      missing[index] = seen && !received[index];
      seen = seen || received[index];
    end
    return missing;
  endfunction

  logic [    WINDOW-1:0] window;
  logic [      DIST_W:0] advance;
  logic [ ACK_COUNT_W:0] count;
  logic                  recent_nak;

  assign window = {ctx_i.received, 1'b1};
  assign advance = trailing_ones(window);
  // a data header that carried E since the last SACK restarts the count
  assign count = (count_reset_i ? '0 : {1'b0, ctx_i.sack_count}) + 1'b1;
  // a NAK made due for a gap that E has since left, with nothing received beyond the new E
  assign nak_stale_o = nak_due_i && ctx_i.received == '0;
  assign recent_nak = ctx_i.nak_valid && ctx_i.nak_seq == ctx_i.expected &&
      (now_i - ctx_i.nak_time) < cfg_i.nak_holdoff;

  always_comb begin
    ok_o = ctx_i;
    refused_o = ctx_i;
    sack_o = 1'b0;
    nak_o = 1'b0;
    item_nak_o = nak_due_i && ctx_i.received != '0;
    item_o = '0;
    item_o.ptype = item_nak_o ? PKT_NAK : PKT_SACK;
    item_o.peer = op_i.ctx[RX_CTX_W-1:CORE_W];
    item_o.core = op_i.ctx[CORE_W-1:0];
    item_o.seq = ctx_i.expected;
    item_o.bitmap = item_nak_o ?
        {1'b0, missing_below_top(ctx_i.received)} : {1'b0, ctx_i.received};
    unique case (op_i.kind)
      OP_DATA: begin
        if (dec_i == DEC_DUP) begin
          sack_o = 1'b1;
        end else if (dec_i == DEC_CAND) begin
          // accepted
          if (dist_i == '0) begin
            ok_o.expected = ctx_i.expected + SEQ_W'(advance);
            ok_o.received = RECEIVED_W'({1'b0, window} >> (advance + 1'b1));
            ok_o.refused_valid = 1'b0;
          end else begin
            ok_o.received = ctx_i.received | RECEIVED_W'(WINDOW'(1) << (dist_i - 1'b1));
            if (!recent_nak) begin
              nak_o = 1'b1;
              ok_o.nak_valid = 1'b1;
              ok_o.nak_seq = ctx_i.expected;
              ok_o.nak_time = now_i;
            end
          end
          ok_o.sack_count = count[ACK_COUNT_W] ? '1 : count[ACK_COUNT_W-1:0];
          sack_o = count >= {1'b0, cfg_i.ack_count};
          // refused
          if (dist_i == '0) begin
            refused_o.refused_valid = 1'b1;
            refused_o.refused_tick  = op_i.emit_tick;
          end
        end
      end
      OP_REQ: begin
        ok_o.required = op_i.seq;
        if (ctx_i.lost) ok_o.lost_wait = 1'b1;
      end
      OP_SKIP: begin
        item_o.ptype  = PKT_SKIP_ACK;
        item_o.seq    = op_i.seq;
        item_o.bitmap = '0;
        if (dec_i == DEC_SKIP) begin
          ok_o.expected = op_i.seq;
          ok_o.received = '0;
          ok_o.refused_valid = 1'b0;
          ok_o.sack_count = '0;
          ok_o.nak_valid = 1'b0;
          ok_o.lost = 1'b0;
          ok_o.lost_wait = 1'b0;
        end
      end
      OP_RESTART: ok_o = '0;
      OP_BUILD: begin
        // The due bit may be older than E. The holdoff is kept for the E that is sent.
        if (item_nak_o) begin
          ok_o.nak_valid = 1'b1;
          ok_o.nak_seq   = ctx_i.expected;
          ok_o.nak_time  = now_i;
        end else if (sack_due_i) begin
          ok_o.sack_count = '0;
        end
      end
      default: ;
    endcase
  end

  // A dropped packet leaves its context as it was.
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(
      dropped_context_unchanged,
      valid_i && op_i.kind inside {OP_DATA, OP_SKIP} && dec_i inside {DEC_EPOCH, DEC_WINDOW, DEC_DUP, DEC_PASS} |-> ok_o == ctx_i)
  `THR_ASSERT(refusal_only_at_head, valid_i && refused_o != ctx_i |-> dist_i == '0)
  // verilator lint_on SYNCASYNCNET

endmodule
