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
    input  logic                        seq_rd_busy_i,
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

  typedef struct packed {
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

  assign seq_push.tick   = seq_rd_tick_i;
  assign seq_push.stream = seq_rd_stream_i;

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

  // marker hold
  // A context keeps the closes of its last two emit ticks, so a read is exact only while at most
  // one marker has passed it. A marker therefore waits while a read for a tick before the last
  // marker issued is queued or still to be offered by the tick-close builder. Reads of one build
  // are offered in tick order and go at least every other cycle, so the wait is short.
  // The queued reads are judged a cycle early to keep the tick compare off the issue path. Reads
  // are queued in tick order, so the head and the read pushed in that cycle stand for the queue,
  // and a marker never issues in the cycle after another, so the mark they were judged against
  // is still the last one.
  // The builder registers a marker from the third stage, so a build it starts up to three
  // cycles after the marker's issue still carries the tick before. Markers are issued at least
  // MarkGap cycles apart, so that such a build reads for the tick of the marker before and
  // shows as busy before the next marker can pass it.
  localparam int unsigned MarkGap = 4;
  localparam int unsigned MarkGapW = $clog2(MarkGap);

  logic [  TICK_W-1:0] last_mark_q;
  logic                seq_push_fire;
  logic                queued_old_q;
  logic [MarkGapW-1:0] mark_gap_q;
  logic                old_read;
  logic                marker_held;

  assign seq_push_fire = seq_rd_valid_i && enable_i && seq_push_ready;
  assign old_read = queued_old_q || (seq_rd_busy_i && tick_before(seq_rd_tick_i, last_mark_q));
  assign marker_held = close_head.marker && (old_read || (mark_gap_q != '0));

  // issue
  // Every op is issued only when the queues behind the pipeline have room for the ops already in
  // flight, so the pipeline itself never stalls.
  logic running_q;
  logic ack_go;
  logic due_go;
  logic peer_go;
  logic seq_go;
  logic close_go;
  logic ack_room;
  logic close_room;
  logic skip_room;
  logic due_ok;
  logic peer_ok;
  logic close_ok;
  logic other_waits;
  logic read_went_q;
  logic read_waited_q;

  assign ack_room = ins_space_i && (admit_count_i <= AckAdmitLimit);
  assign close_room = ins_space_i && (admit_count_i <= CloseAdmitLimit);
  assign skip_room = skip_count_i <= SkipLimit;
  assign due_ok = due_valid_i && ins_space_i && skip_room;
  // the rebuild sweep is long and lets closes go first
  assign peer_ok = peer_op_valid_i && ins_space_i && skip_room
                   && (admit_count_i <= CloseAdmitLimit)
                   && !((peer_op_i.op == OP_REARM) && close_q_valid);
  assign close_ok = close_q_valid && close_room && !marker_held;
  // a held marker still counts as waiting, which keeps the hold off the read's turn
  assign other_waits = due_ok || peer_ok || (close_q_valid && close_room);

  // The yield looks at the ops that waited in the cycle before, which the read passed over, to
  // keep the room and count compares off the issue path.
  logic others_waited_q;

  // Acknowledgments go first, then sequence reads. A read yields to a waiting timer check, peer
  // operation or close after it went in the cycle before, and a read held in the cycle before
  // goes ahead of an acknowledgment, so reads and acknowledgments each keep at least every other
  // issue slot.
  // The select drives the read address of every macro of the context RAM, so the order is
  // written out flat and the run flag is applied after it.
  logic ack_pick;
  logic seq_pick;
  logic high_pick;
  logic due_pick;
  logic peer_pick;
  logic close_pick;

  assign ack_pick = ack_q_valid && ack_room && !(seq_q_valid && read_waited_q);
  assign seq_pick = seq_q_valid && (read_waited_q
                                    || (!(ack_q_valid && ack_room)
                                        && !(read_went_q && others_waited_q)));
  assign high_pick = (ack_q_valid && ack_room)
                     || (seq_q_valid && (read_waited_q || !(read_went_q && others_waited_q)));
  assign due_pick = due_ok && !high_pick;
  assign peer_pick = peer_ok && !high_pick && !due_ok;
  assign close_pick = close_ok && !high_pick && !due_ok && !peer_ok;

  assign ack_go = running_q && ack_pick;
  assign seq_go = running_q && seq_pick;
  assign due_go = running_q && due_pick;
  assign peer_go = running_q && peer_pick;
  assign close_go = running_q && close_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_went_q <= 1'b0;
      read_waited_q <= 1'b0;
      last_mark_q <= '0;
      queued_old_q <= 1'b0;
      mark_gap_q <= '0;
      others_waited_q <= 1'b0;
    end else begin
      read_went_q <= seq_go;
      read_waited_q <= running_q && seq_q_valid && !seq_go;
      queued_old_q <= (seq_q_valid && tick_before(
          seq_head.tick, last_mark_q
      )) || (seq_push_fire && tick_before(
          seq_rd_tick_i, last_mark_q
      ));
      if (close_go && close_head.marker) begin
        mark_gap_q <= MarkGapW'(MarkGap - 1);
      end else if (mark_gap_q != '0) begin
        mark_gap_q <= mark_gap_q - 1'b1;
      end
      others_waited_q <= other_waits;
      if (close_go && close_head.marker) begin
        last_mark_q <= close_head.tick;
      end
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

  logic [         3:0] pick_op;
  logic [STREAM_W-1:0] pick_stream;

  always_comb begin
    pick_op = ({4{seq_pick}} & OP_SEQ_RD)
              | ({4{ack_pick}} & OP_ACK)
              | ({4{due_pick}} & OP_CHECK)
              | ({4{peer_pick}} & peer_op_i.op)
              | ({4{close_pick}} & (close_head.marker ? OP_MARKER : OP_CLOSE));
    pick_stream = ({STREAM_W{seq_pick}} & seq_head.stream)
                  | ({STREAM_W{ack_pick}} & ack_head.stream)
                  | ({STREAM_W{due_pick}} & due_stream_i)
                  | ({STREAM_W{peer_pick}} & peer_op_i.stream)
                  | ({STREAM_W{close_pick}} & close_head.stream);

    issue_o = '0;
    issue_o.close = close_head;
    issue_o.ack = ack_head;
    issue_o.close.tick = seq_go ? seq_head.tick : close_head.tick;
    issue_o.op = running_q ? thr_ctx_op_e'(pick_op) : OP_NONE;
    issue_o.stream = {STREAM_W{running_q}} & pick_stream;
    issue_o.last = peer_go && peer_op_i.last;
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_KNOWN(issue_known, issue_o.op)
  `THR_ASSERT(one_issue, $onehot0({ack_go, due_go, peer_go, close_go, seq_go}))
  `THR_ASSERT_PAST(read_waits_one_cycle, 1,
                   $past(seq_q_valid && running_q && !seq_go) |-> seq_go || !running_q)
  `THR_ASSERT_PAST(ack_waits_one_cycle, 1, $past(ack_q_valid && ack_room && running_q && !ack_go)
                   |-> ack_go || !(ack_room && running_q))
  `THR_ASSERT(reads_in_tick_order, seq_q_valid && seq_rd_busy_i |-> !tick_before(seq_rd_tick_i,
                                                                                 seq_head.tick))
  `THR_COVER(marker_waits_for_read, marker_held && close_q_valid && close_room)
  // verilator lint_on SYNCASYNCNET

endmodule
