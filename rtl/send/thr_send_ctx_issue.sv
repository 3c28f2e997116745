`include "thr_assert.svh"

module thr_send_ctx_issue
  import thr_pkg::*;
  import thr_send_pkg::*;
#(
    parameter int unsigned SKIP_DEPTH = 8,
    parameter int unsigned SKIP_CNT_W = $clog2(SKIP_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic ram_ready_i,

    // requests
    input  logic                        close_valid_i,
    output logic                        close_ready_o,
    input  thr_close_t                  close_i,
    input  logic                        ack_valid_i,
    output logic                        ack_ready_o,
    input  thr_ack_in_t                 ack_i,
    input  logic                        seq_rd_valid_i,
    output logic                        seq_rd_ready_o,
    input  logic         [STREAM_W-1:0] seq_rd_stream_i,
    input  logic         [  TICK_W-1:0] seq_rd_tick_i,
    input  logic                        due_valid_i,
    output logic                        due_ready_o,
    input  logic         [STREAM_W-1:0] due_stream_i,
    input  logic                        peer_op_valid_i,
    output logic                        peer_op_ready_o,
    input  thr_peer_op_t                peer_op_i,

    // room behind the pipeline
    input logic [           3:0] admit_count_i,
    input logic                  ins_space_i,
    input logic [SKIP_CNT_W-1:0] skip_count_i,

    output thr_ctx_req_t issue_o
);

  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned STAMP_W = 2;

  // a read with the count of closes and markers queued when it arrived
  typedef struct packed {
    logic [STAMP_W-1:0]  stamp;
    logic [TICK_W-1:0]   tick;
    logic [STREAM_W-1:0] stream;
  } seq_entry_t;
  localparam logic [3:0] AckAdmitLimit = 4'd4;
  localparam logic [3:0] CloseAdmitLimit = 4'd3;
  localparam logic [SKIP_CNT_W-1:0] SkipLimit = SKIP_CNT_W'(SKIP_DEPTH - 4);

  // input queues
  logic        close_q_valid;
  logic        close_pop;
  thr_close_t  close_head;
  logic        ack_q_valid;
  logic        ack_pop;
  thr_ack_in_t ack_head;
  logic        seq_q_valid;
  logic        seq_pop;
  seq_entry_t  seq_push;
  seq_entry_t  seq_head;
  logic        close_push_ready;
  logic        ack_push_ready;
  logic        seq_push_ready;

  thr_fifo #(
      .WIDTH($bits(thr_close_t)),
      .DEPTH(IN_DEPTH)
  ) u_close_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(close_valid_i && enable_i),
      .push_ready_o(close_push_ready),
      .push_data_i (close_i),
      .pop_valid_o (close_q_valid),
      .pop_ready_i (close_pop),
      .pop_data_o  (close_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  thr_fifo #(
      .WIDTH($bits(thr_ack_in_t)),
      .DEPTH(IN_DEPTH)
  ) u_ack_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ack_valid_i && enable_i),
      .push_ready_o(ack_push_ready),
      .push_data_i (ack_i),
      .pop_valid_o (ack_q_valid),
      .pop_ready_i (ack_pop),
      .pop_data_o  (ack_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Every close and marker is counted in and out of its queue, modulo 4 as the queue holds two.
  // A read takes the count in, with a close of the same cycle, and may go once the count out has
  // reached it, so it follows every close and marker that came before it.
  logic [STAMP_W-1:0] close_in_q;
  logic [STAMP_W-1:0] close_out_q;
  logic               close_push;
  logic               seq_ahead;

  assign close_push = close_valid_i && close_ready_o;
  assign seq_push.stamp = close_in_q + STAMP_W'(close_push);
  assign seq_push.tick = seq_rd_tick_i;
  assign seq_push.stream = seq_rd_stream_i;
  assign seq_ahead = close_out_q != seq_head.stamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_in_q  <= '0;
      close_out_q <= '0;
    end else begin
      close_in_q  <= close_in_q + STAMP_W'(close_push);
      close_out_q <= close_out_q + STAMP_W'(close_pop);
    end
  end

  thr_fifo #(
      .WIDTH($bits(seq_entry_t)),
      .DEPTH(IN_DEPTH)
  ) u_seq_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(seq_rd_valid_i && enable_i),
      .push_ready_o(seq_push_ready),
      .push_data_i (seq_push),
      .pop_valid_o (seq_q_valid),
      .pop_ready_i (seq_pop),
      .pop_data_o  (seq_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign close_ready_o = close_push_ready && enable_i;
  assign ack_ready_o = ack_push_ready && enable_i;
  assign seq_rd_ready_o = seq_push_ready && enable_i;

  // issue, acknowledgments and timer checks first
  // Every op is issued only when the queues behind the pipeline have room for the ops already in
  // flight, so the pipeline itself never stalls.
  logic running_q;
  logic ack_go;
  logic due_go;
  logic peer_go;
  logic seq_go;
  logic close_go;
  logic skip_room;
  logic close_room;
  logic turn;
  logic seq_turn;
  logic close_turn;
  logic turn_taken_q;

  // A sequence read at the head of its queue has the turn unless a read went in the cycle before,
  // so the reads of a tick-close keep half of the issue slots under any other load. While a close
  // or marker that came before the read is still queued, that close goes first and the turn is
  // kept. A read answers for the tick it carries, so the closes behind it need not go first.
  assign turn = running_q && seq_q_valid && !turn_taken_q;
  assign close_room = ins_space_i && (admit_count_i <= CloseAdmitLimit);
  assign seq_turn = turn && !seq_ahead;
  assign close_turn = turn && seq_ahead && close_q_valid && close_room;
  assign skip_room = skip_count_i <= SkipLimit;
  assign ack_go = running_q && ack_q_valid && ins_space_i && (admit_count_i <= AckAdmitLimit)
                  && !seq_turn && !close_turn;
  assign due_go = running_q && due_valid_i && ins_space_i && skip_room && !ack_go && !seq_turn
                  && !close_turn;
  // the rebuild sweep is long and lets closes go first
  assign peer_go = running_q && peer_op_valid_i && ins_space_i && skip_room
                   && (admit_count_i <= CloseAdmitLimit) && !ack_go && !due_go && !seq_turn
                   && !close_turn && !((peer_op_i.op == OP_REARM) && close_q_valid);
  // A close never passes a read that may go, so the count out never passes a read's count in.
  assign close_go = close_turn || (running_q && close_q_valid && close_room && !ack_go && !due_go
                                   && !peer_go && !(seq_q_valid && !seq_ahead));
  assign seq_go = seq_turn || (running_q && seq_q_valid && !seq_ahead && !ack_go && !due_go
                               && !peer_go && !close_go);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_taken_q <= 1'b0;
    end else begin
      turn_taken_q <= seq_turn;
    end
  end

  // The enable reaches most of the block, so issue starts from a register of its own, a cycle
  // after the enable and the memory are ready. Both only rise after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= enable_i && ram_ready_i;
    end
  end

  assign ack_pop = ack_go;
  assign due_ready_o = due_go;
  assign peer_op_ready_o = peer_go;
  assign seq_pop = seq_go;
  assign close_pop = close_go;

  always_comb begin
    issue_o = '0;
    issue_o.close = close_head;
    issue_o.ack = ack_head;
    if (seq_turn) begin
      issue_o.op = OP_SEQ_RD;
      issue_o.stream = seq_head.stream;
      issue_o.close.tick = seq_head.tick;
    end else if (close_turn) begin
      issue_o.op = close_head.marker ? OP_MARKER : OP_CLOSE;
      issue_o.stream = close_head.stream;
    end else if (ack_go) begin
      issue_o.op = OP_ACK;
      issue_o.stream = ack_head.stream;
    end else if (due_go) begin
      issue_o.op = OP_CHECK;
      issue_o.stream = due_stream_i;
    end else if (peer_go) begin
      issue_o.op = peer_op_i.op;
      issue_o.stream = peer_op_i.stream;
      issue_o.last = peer_op_i.last;
    end else if (close_go) begin
      issue_o.op = close_head.marker ? OP_MARKER : OP_CLOSE;
      issue_o.stream = close_head.stream;
    end else if (seq_go) begin
      issue_o.op = OP_SEQ_RD;
      issue_o.stream = seq_head.stream;
      issue_o.close.tick = seq_head.tick;
    end else begin
      issue_o.op = OP_NONE;
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_KNOWN(issue_known, issue_o.op)
  `THR_ASSERT(one_issue, $onehot0({ack_go, due_go, peer_go, close_go, seq_go}))
  `THR_ASSERT(read_waits_one_cycle,
              seq_q_valid && !seq_ahead && running_q && !seq_go |=> seq_go || !running_q)
  `THR_ASSERT(read_waits_for_two_closes,
              seq_q_valid |-> STAMP_W'(seq_head.stamp - close_out_q) <= 2)
  `THR_ASSERT(closes_counted, STAMP_W'(close_in_q - close_out_q) <= 2)
  // verilator lint_on SYNCASYNCNET

endmodule
