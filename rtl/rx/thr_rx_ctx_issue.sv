`include "thr_assert.svh"

module thr_rx_ctx_issue
  import thr_pkg::*;
  import thr_rx_pkg::*;
#(
    parameter  int unsigned STREAM_DEPTH = 8,
    parameter  int unsigned DROP_DEPTH   = 8,
    parameter  int unsigned CTRL_DEPTH   = 4,
    localparam int unsigned StreamCountW = $clog2(STREAM_DEPTH + 1),
    localparam int unsigned DropCountW   = $clog2(DROP_DEPTH + 1),
    localparam int unsigned CtrlCountW   = $clog2(CTRL_DEPTH + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    enable_i,

    // users
    input  logic                    data_valid_i,
    input  thr_rx_op_t              data_op_i,
    input  logic [StreamCountW-1:0] stream_count_i,
    input  logic [  DropCountW-1:0] drop_count_i,
    input  logic                    req_valid_i,
    input  logic [    RX_CTX_W-1:0] req_ctx_i,
    input  logic [       SEQ_W-1:0] req_seq_i,
    input  logic                    due_valid_i,
    input  logic [    RX_CTX_W-1:0] due_ctx_i,
    input  logic                    due_likely_i,
    input  logic                    recheck_valid_i,
    input  logic [    RX_CTX_W-1:0] recheck_ctx_i,
    input  logic                    recheck_likely_i,
    input  logic                    skip_valid_i,
    input  thr_rx_skip_t            skip_i,
    input  logic                    skip_log_i,
    input  logic                    restart_issue_i,
    input  logic [    RX_CTX_W-1:0] restart_ctx_i,
    input  logic [  CtrlCountW-1:0] ctrl_count_i,
    input  logic                    rnr_valid_i,

    // grants
    output logic                    grant_data_o,
    output logic                    grant_req_o,
    output logic                    grant_build_o,
    output logic                    grant_recheck_o,
    output logic                    grant_skip_o,
    output logic                    grant_restart_o,
    output logic                    issue_valid_o,
    output thr_rx_op_t              issue_op_o,

    // operations leaving the last stage
    input  logic                    data_out_i,
    input  logic                    build_out_i,
    input  logic                    skip_out_i,
    output logic                    build_busy_o
);

  localparam int unsigned InflightW = 3;

  logic [ InflightW-1:0] data_inflight_q;
  logic [CtrlCountW-1:0] build_inflight_q;
  logic                  skip_busy_q;
  logic [           1:0] turn_q;
  logic                  other_turn_q;
  logic                  data_ok;
  logic                  ctrl_room;
  logic                  build_ok;
  logic                  recheck_ok;
  logic                  skip_ok;
  logic                  other_ok;

  assign data_ok = data_valid_i &&
      {1'b0, data_inflight_q} + (InflightW + 1)'(stream_count_i) < (InflightW + 1)'(STREAM_DEPTH) &&
      {1'b0, data_inflight_q} + (InflightW + 1)'(drop_count_i) < (InflightW + 1)'(DROP_DEPTH);

  // Every build and stream-skip in flight keeps an entry of the control queue, so the queue
  // never refuses the item and the pipeline never waits on the transmit side.
  assign ctrl_room = {1'b0, ctrl_count_i} + {1'b0, build_inflight_q} <
      (CtrlCountW + 1)'(CTRL_DEPTH);
  assign build_ok = due_valid_i && ctrl_room && !rnr_valid_i;
  assign recheck_ok = recheck_valid_i;

  // One stream-skip at a time, because its log record has a single register.
  assign skip_ok = skip_valid_i && !skip_busy_q && ctrl_room && !rnr_valid_i && !skip_log_i;

  // Data goes first, but a waiting user of another kind gets every other slot, because a burst
  // of one stream leaves only every other cycle free and would starve the control builder.
  // The scanners' early valids stand in for their candidates here, because the candidate
  // select is too slow for the data grant. A slot is then left empty when a chosen group has
  // emptied in the meantime.
  assign other_ok = req_valid_i || restart_issue_i || skip_ok ||
      due_likely_i && ctrl_room && !rnr_valid_i || recheck_likely_i;

  // A restart takes every slot until its last context is issued. A stream-skip takes the place
  // of a build, since both push one control item.
  always_comb begin
    grant_data_o = 1'b0;
    grant_req_o = 1'b0;
    grant_build_o = 1'b0;
    grant_recheck_o = 1'b0;
    grant_skip_o = 1'b0;
    grant_restart_o = 1'b0;
    if (enable_i) begin
      if (restart_issue_i) begin
        grant_restart_o = 1'b1;
      end else if (data_ok && !(other_turn_q && other_ok)) begin
        grant_data_o = 1'b1;
      end else if (skip_ok) begin
        grant_skip_o = 1'b1;
      end else begin
        unique case (turn_q)
          2'd0: begin
            if (req_valid_i) grant_req_o = 1'b1;
            else if (build_ok) grant_build_o = 1'b1;
            else if (recheck_ok) grant_recheck_o = 1'b1;
          end
          2'd1: begin
            if (build_ok) grant_build_o = 1'b1;
            else if (recheck_ok) grant_recheck_o = 1'b1;
            else if (req_valid_i) grant_req_o = 1'b1;
          end
          default: begin
            if (recheck_ok) grant_recheck_o = 1'b1;
            else if (req_valid_i) grant_req_o = 1'b1;
            else if (build_ok) grant_build_o = 1'b1;
          end
        endcase
      end
    end
  end

  assign issue_valid_o = grant_data_o || grant_req_o || grant_build_o || grant_recheck_o ||
      grant_skip_o || grant_restart_o;

  always_comb begin
    issue_op_o = '0;
    if (grant_data_o) begin
      issue_op_o = data_op_i;
    end else if (grant_req_o) begin
      issue_op_o.kind = OP_REQ;
      issue_op_o.ctx  = req_ctx_i;
      issue_op_o.seq  = req_seq_i;
    end else if (grant_build_o) begin
      issue_op_o.kind = OP_BUILD;
      issue_op_o.ctx  = due_ctx_i;
    end else if (grant_skip_o) begin
      issue_op_o.kind = OP_SKIP;
      issue_op_o.ctx  = {skip_i.peer, skip_i.core};
      issue_op_o.seq  = skip_i.seq;
    end else if (grant_restart_o) begin
      issue_op_o.kind = OP_RESTART;
      issue_op_o.ctx  = restart_ctx_i;
    end else begin
      issue_op_o.kind = OP_EVAL;
      issue_op_o.ctx  = recheck_ctx_i;
    end
  end

  // occupancy of the pipeline per user
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_inflight_q <= '0;
      build_inflight_q <= '0;
      skip_busy_q <= 1'b0;
      turn_q <= '0;
      other_turn_q <= 1'b0;
    end else begin
      data_inflight_q <= data_inflight_q + InflightW'(grant_data_o) - InflightW'(data_out_i);
      build_inflight_q <= build_inflight_q + CtrlCountW'(grant_build_o || grant_skip_o) -
          CtrlCountW'(build_out_i);
      if (grant_skip_o) skip_busy_q <= 1'b1;
      else if (skip_out_i) skip_busy_q <= 1'b0;
      if (grant_data_o) other_turn_q <= other_ok;
      else if (grant_req_o || grant_build_o || grant_recheck_o || grant_skip_o ||
               grant_restart_o) begin
        other_turn_q <= 1'b0;
      end
      if (grant_req_o) turn_q <= 2'd1;
      else if (grant_build_o) turn_q <= 2'd2;
      else if (grant_recheck_o) turn_q <= 2'd0;
    end
  end

  assign build_busy_o = build_inflight_q != '0;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(data_inflight_bound, data_inflight_q <= InflightW'(5))
  `THR_ASSERT(one_grant, $onehot0(
              {grant_data_o, grant_req_o, grant_build_o, grant_recheck_o, grant_skip_o,
               grant_restart_o}))
  `THR_ASSERT(data_out_counted, data_out_i |-> data_inflight_q != '0)
  `THR_ASSERT(build_out_owned, build_out_i |-> build_inflight_q != '0)
  `THR_ASSERT(skip_out_owned, skip_out_i |-> skip_busy_q && build_out_i)
  `THR_ASSERT(ctrl_entries_bound,
              {1'b0, ctrl_count_i} + {1'b0, build_inflight_q} <= (CtrlCountW + 1)'(CTRL_DEPTH))
  // verilator lint_on SYNCASYNCNET

endmodule
