`include "thr_assert.svh"

module thr_send_ctx
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    output logic                  init_done_o,
    // only the base timeout and the resend time are read here
    // verilator lint_off UNUSEDSIGNAL
    input  thr_cfg_t              cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [TIME_W-1:0] now_i,

    // requests
    input  logic                       close_valid_i,
    output logic                       close_ready_o,
    input  thr_close_t                 close_i,
    input  logic                       ack_valid_i,
    output logic                       ack_ready_o,
    input  thr_ack_in_t                ack_i,
    input  logic                       seq_rd_valid_i,
    output logic                       seq_rd_ready_o,
    input  logic        [STREAM_W-1:0] seq_rd_stream_i,
    input  logic                       due_valid_i,
    output logic                       due_ready_o,
    input  logic        [STREAM_W-1:0] due_stream_i,
    input  logic                       peer_op_valid_i,
    output logic                       peer_op_ready_o,
    input  thr_peer_op_t               peer_op_i,
    input  logic   [NUM_ENDPOINTS-1:0] blocked_i,
    input  logic   [NUM_ENDPOINTS-1:0] quiet_i,
    input  logic   [NUM_ENDPOINTS-1:0] pair_up_i,
    input  logic   [NUM_ENDPOINTS-1:0][TICK_W-1:0] release_tick_i,
    input  logic   [NUM_ENDPOINTS-1:0] exempt_ok_i,
    input  logic                       rebuild_i,
    input  logic   [NUM_ENDPOINTS-1:0] resume_pend_i,
    input  logic                       walk_resume_i,
    input  logic                [EP_W-1:0] walk_peer_i,
    input  logic           [NUM_CORES-1:0] walk_left_i,

    // directory
    output thr_close_wr_t  close_wr_o,
    output thr_match_req_t match_o,

    // new-data queue and timer wheel
    output logic                      admit_push_o,
    output thr_admit_t                admit_entry_o,
    input  logic       [         3:0] admit_count_i,
    output logic                      ins_valid_o,
    output logic       [STREAM_W-1:0] ins_stream_o,
    output logic       [  TIME_W-1:0] ins_time_o,
    input  logic                      ins_space_i,

    // tick-close support
    output logic                chg_valid_o,
    output logic [STREAM_W-1:0] chg_stream_o,
    output logic                mark_valid_o,
    output logic [  TICK_W-1:0] mark_tick_o,
    output logic                seq_rsp_valid_o,
    output logic [   SEQ_W-1:0] seq_rsp_seq_o,

    // stream skips, failures and restarts
    output logic                 skip_valid_o,
    input  logic                 skip_ready_i,
    output thr_skip_req_t        skip_o,
    output logic                 fail_o,
    output logic                 ecc_fail_o,
    output logic                 drop_valid_o,
    output logic    [SLOT_W-1:0] drop_slot_o,
    output logic                 restart_done_o,
    output logic                 op_err_valid_o,
    output thr_err_rec_t         op_err_rec_o,

    output logic                timeout_o,
    output logic                paused_expiry_o,
    output logic                ecc_cor_o,
    output logic                ecc_unc_o,
    output logic [STREAM_W-1:0] ecc_stream_o,
    input  thr_inject_t         inject_i,
    output logic                inject_done_o
);

  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned SKIP_DEPTH = 8;
  localparam int unsigned SKIP_CNT_W = $clog2(SKIP_DEPTH + 1);
  localparam logic [3:0] AckAdmitLimit = 4'd4;
  localparam logic [3:0] CloseAdmitLimit = 4'd3;
  localparam logic [SKIP_CNT_W-1:0] SkipLimit = SKIP_CNT_W'(SKIP_DEPTH - 4);
  localparam logic [SEQ_W-1:0] Window = SEQ_W'(WINDOW);
  localparam logic [RETRY_W-1:0] RetryLimit = RETRY_W'(RETRY_LIMIT);

  typedef struct packed {
    thr_ctx_op_e         op;
    logic [STREAM_W-1:0] stream;
    logic                last;
    thr_close_t          close;
    thr_ack_in_t         ack;
  } op_t;

  // input queues
  logic                       close_q_valid;
  logic                       close_pop;
  thr_close_t                 close_head;
  logic                       ack_q_valid;
  logic                       ack_pop;
  thr_ack_in_t                ack_head;
  logic                       seq_q_valid;
  logic                       seq_pop;
  logic        [STREAM_W-1:0] seq_head;
  logic                       close_push_ready;
  logic                       ack_push_ready;
  logic                       seq_push_ready;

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

  thr_fifo #(
      .WIDTH(STREAM_W),
      .DEPTH(IN_DEPTH)
  ) u_seq_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(seq_rd_valid_i && enable_i),
      .push_ready_o(seq_push_ready),
      .push_data_i (seq_rd_stream_i),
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
  logic                  ram_init_done;
  logic                  running;
  logic                  ack_go;
  logic                  due_go;
  logic                  peer_go;
  logic                  seq_go;
  logic                  close_go;
  logic                  skip_room;
  logic [SKIP_CNT_W-1:0] skip_count;
  op_t                   issue;

  assign running = enable_i && ram_init_done;
  assign skip_room = skip_count <= SkipLimit;
  assign ack_go = running && ack_q_valid && ins_space_i && (admit_count_i <= AckAdmitLimit);
  assign due_go = running && due_valid_i && ins_space_i && skip_room && !ack_go;
  // the rebuild sweep is long and lets closes go first
  assign peer_go = running && peer_op_valid_i && ins_space_i && skip_room
                   && (admit_count_i <= CloseAdmitLimit) && !ack_go && !due_go
                   && !((peer_op_i.op == OP_REARM) && close_q_valid);
  assign close_go = running && close_q_valid && ins_space_i && (admit_count_i <= CloseAdmitLimit)
                    && !ack_go && !due_go && !peer_go;
  // A sequence read waits for every close queued ahead of it, so it returns their sequences.
  assign seq_go = running && seq_q_valid && !close_q_valid && !ack_go && !due_go && !peer_go;

  assign ack_pop = ack_go;
  assign due_ready_o = due_go;
  assign peer_op_ready_o = peer_go;
  assign seq_pop = seq_go;
  assign close_pop = close_go;

  always_comb begin
    issue = '0;
    issue.close = close_head;
    issue.ack = ack_head;
    if (ack_go) begin
      issue.op = OP_ACK;
      issue.stream = ack_head.stream;
    end else if (due_go) begin
      issue.op = OP_CHECK;
      issue.stream = due_stream_i;
    end else if (peer_go) begin
      issue.op = peer_op_i.op;
      issue.stream = peer_op_i.stream;
      issue.last = peer_op_i.last;
    end else if (close_go) begin
      issue.op = close_head.marker ? OP_MARKER : OP_CLOSE;
      issue.stream = close_head.stream;
    end else if (seq_go) begin
      issue.op = OP_SEQ_RD;
      issue.stream = seq_head;
    end else begin
      issue.op = OP_NONE;
    end
  end

  function automatic logic writes(input thr_ctx_op_e op);
    return op inside {OP_CLOSE, OP_ACK, OP_CHECK, OP_CLEAR, OP_RESTART, OP_FAIL, OP_REARM};
  endfunction

  // pipeline registers
  op_t           s1_q;
  op_t           s2_q;
  thr_send_ctx_t s2_ctx_q;
  logic          s2_fwd_q;
  logic          s2_blocked_q;
  logic          s2_quiet_q;
  logic          s2_down_q;
  logic          s2_exempt_ok_q;
  logic [TICK_W-1:0] s2_tick_q;
  logic          s2_unc_q;
  logic          s2_wait_q;

  typedef struct packed {
    op_t               op;
    logic              write;
    thr_send_ctx_t     ctx;
    thr_close_wr_t     close_wr;
    thr_match_req_t    match;
    logic              admit;
    thr_admit_t        admit_entry;
    logic              ins;
    logic [TIME_W-1:0] ins_time;
    logic              expired;
    logic              paused_expiry;
    logic              fail;
    logic              fail_log;
    logic              ecc_fail;
    logic              drop;
    logic              skip;
    logic [SEQ_W-1:0]  skip_seq;
    logic              loss;
  } result_t;

  result_t                      s3_q;
  result_t                      s2_result;
  logic                         s4_write_q;
  logic          [STREAM_W-1:0] s4_stream_q;
  thr_send_ctx_t                s4_ctx_q;

  // context ram
  thr_send_ctx_t                ram_rd_data;
  logic                         ram_cor;
  logic                         ram_unc;

  thr_ecc_ram #(
      .WORDS   (NUM_STREAMS),
      .WIDTH   (CTX_W),
      .TWO_PORT(1'b1)
  ) u_ctx_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(ram_init_done),
      .rd_req_i   (issue.op != OP_NONE),
      .rd_addr_i  (issue.stream),
      .rd_data_o  (ram_rd_data),
      .wr_req_i   (s3_q.write),
      .wr_addr_i  (s3_q.op.stream),
      .wr_data_i  (s3_q.ctx),
      .err_cor_o  (ram_cor),
      .err_unc_o  (ram_unc),
      // verilator lint_off PINCONNECTEMPTY
      .err_addr_o (),
      // verilator lint_on PINCONNECTEMPTY
      .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_SEND_CTX),
      .inj_two_i  (inject_i.two_bits),
      .inj_done_o (inject_done_o)
  );

  assign init_done_o = ram_init_done;
  assign ecc_cor_o = ram_cor && (s1_q.op != OP_NONE);
  assign ecc_unc_o = ram_unc && (s1_q.op != OP_NONE);
  assign ecc_stream_o = s1_q.stream;

  // Forwarding is decided a cycle early. An op in the second stage reads what the three ops
  // ahead of it write (third stage) or wrote in the two cycles after its own read. The two older
  // words are merged with the RAM word on the way into the second stage, so only the newest one
  // is left on the update loop.
  logic [2:0] fwd;
  thr_send_ctx_t s1_ctx;

  assign fwd[0] = writes(s2_q.op) && (s2_q.stream == s1_q.stream);
  assign fwd[1] = s3_q.write && (s3_q.op.stream == s1_q.stream);
  assign fwd[2] = s4_write_q && (s4_stream_q == s1_q.stream);

  always_comb begin
    if (fwd[1]) begin
      s1_ctx = s3_q.ctx;
    end else if (fwd[2]) begin
      s1_ctx = s4_ctx_q;
    end else begin
      s1_ctx = ram_rd_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
      s2_q <= '0;
      s2_ctx_q <= '0;
      s2_fwd_q <= 1'b0;
      s2_blocked_q <= 1'b0;
      s2_quiet_q <= 1'b0;
      s2_down_q <= 1'b0;
      s2_exempt_ok_q <= 1'b0;
      s2_tick_q <= '0;
      s2_unc_q <= 1'b0;
      s2_wait_q <= 1'b0;
      s3_q <= '0;
      s4_write_q <= 1'b0;
      s4_stream_q <= '0;
      s4_ctx_q <= '0;
    end else begin
      s1_q <= issue;
      s2_q <= s1_q;
      s2_ctx_q <= s1_ctx;
      s2_fwd_q <= (s1_q.op != OP_NONE) && fwd[0];
      s2_blocked_q <= blocked_i[s1_q.stream[EP_W-1:0]];
      s2_quiet_q <= quiet_i[s1_q.stream[EP_W-1:0]];
      s2_down_q <= !pair_up_i[s1_q.stream[EP_W-1:0]];
      // sampled with the resend state below, so a close that sees a newer release tick also sees
      // the resend that the RNR noted
      s2_exempt_ok_q <= exempt_ok_i[s1_q.stream[EP_W-1:0]] && pair_up_i[s1_q.stream[EP_W-1:0]];
      s2_tick_q <= release_tick_i[s1_q.stream[EP_W-1:0]];
      // The end of a pause has not yet resent this stream, so its new packets wait behind the
      // held ones. The walk visits one core per operation.
      s2_wait_q <= resume_pend_i[s1_q.stream[EP_W-1:0]]
                   || (walk_resume_i && (walk_peer_i == s1_q.stream[EP_W-1:0])
                       && walk_left_i[s1_q.stream[STREAM_W-1:EP_W]]);
      // a forwarded word does not come from the RAM
      s2_unc_q <= ram_unc && (s1_q.op != OP_NONE) && (fwd == '0);
      s3_q <= s2_result;
      s4_write_q <= s3_q.write;
      s4_stream_q <= s3_q.op.stream;
      s4_ctx_q <= s3_q.ctx;
    end
  end

  // timeouts after a retry, base << min(retry + 1, 7) saturated, one per retry count
  logic [TIME_W-1:0] base_q;
  logic [TIME_W-1:0] tc_resend_q;
  logic [MAX_BACKOFF-1:0][TIME_W-1:0] backoff_q;
  logic [MAX_BACKOFF-1:0] backoff_short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      tc_resend_q <= '0;
      backoff_q <= '0;
      backoff_short_q <= '0;
    end else begin
      base_q <= TIME_W'(cfg_i.base_timeout);
      tc_resend_q <= TIME_W'(cfg_i.tc_resend);
      for (int unsigned k = 0; k < MAX_BACKOFF; k++) begin
        logic [TIME_W+MAX_BACKOFF-1:0] wide;
        logic [TIME_W-1:0] value;
        wide  = (TIME_W + MAX_BACKOFF)'(cfg_i.base_timeout) << (k + 1);
        value = (wide > (TIME_W + MAX_BACKOFF)'(TIMEOUT_MAX)) ? TIMEOUT_MAX : wide[TIME_W-1:0];
        backoff_q[k] <= value;
        backoff_short_q[k] <= value < TIME_W'(cfg_i.base_timeout);
      end
    end
  end

  // timer values that do not depend on the context
  logic [TIME_W-1:0] restart;
  logic [TIME_W-1:0] resend;
  logic [MAX_BACKOFF-1:0][TIME_W-1:0] retry_deadline;
  logic [MAX_BACKOFF-1:0][TIME_W-1:0] retry_ins_time;

  assign restart = now_i + base_q;
  assign resend = now_i + tc_resend_q;

  always_comb begin
    for (int unsigned k = 0; k < MAX_BACKOFF; k++) begin
      retry_deadline[k] = now_i + backoff_q[k];
      retry_ins_time[k] = backoff_short_q[k] ? retry_deadline[k] : restart;
    end
  end

  // modify
  thr_send_ctx_t               ctx;
  logic          [  SEQ_W-1:0] next_off;
  logic          [  SEQ_W-1:0] ack_off;
  logic          [  SEQ_W-1:0] ack_ahead;
  logic                        ack_at_unacked;
  logic                        cum_ok;
  logic                        skip_ok;
  logic          [  SEQ_W-1:0] held_count;
  logic                        idle;
  logic          [ TIME_W-1:0] left;
  logic          [ TIME_W-1:0] past_restart;
  logic                        expired;
  logic          [RETRY_W-1:0] retry_up;
  logic          [  SEQ_W-1:0] beyond;
  logic          [ TIME_W-1:0] backoff_deadline;
  logic          [ TIME_W-1:0] backoff_ins_time;

  assign ctx = s2_fwd_q ? s3_q.ctx : s2_ctx_q;

  // Streams inserted in the wheel since its last flush carry the current generation, the others
  // are put back by the rebuild sweep.
  // An insertion leaves the third stage a cycle after the second, so the second stage already
  // uses the generation that a flush in this cycle starts.
  logic gen_q;
  logic gen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= 1'b0;
    end else if (rebuild_i) begin
      gen_q <= !gen_q;
    end
  end

  assign gen = gen_q ^ rebuild_i;

  // U < N stays within half the sequence space, so an acknowledgment A is in (U, N] exactly
  // when A - U and N - A are both positive as signed numbers, with no compare after the
  // subtractions.
  assign next_off = ctx.next - ctx.unacked;
  assign ack_off = s2_q.ack.seq - ctx.unacked;
  assign ack_ahead = ctx.next - s2_q.ack.seq;
  assign ack_at_unacked = s2_q.ack.seq == ctx.unacked;
  assign cum_ok = !ack_at_unacked && !ack_off[SEQ_W-1] && !ack_ahead[SEQ_W-1] && !ctx.skip_wait;
  assign skip_ok = ctx.skip_wait && ack_at_unacked;
  assign idle = ctx.next == ctx.unacked;
  assign beyond = next_off - Window;
  assign held_count = (next_off > Window) ? Window : next_off;

  // A deadline that has not passed is less than 2^21 cycles ahead and the base timeout is below
  // 2^16, so the sign of deadline - restart tells whether the deadline comes first.
  assign left = ctx.deadline - now_i;
  assign past_restart = ctx.deadline - restart;
  assign expired = (left == '0) || left[TIME_W-1];
  assign retry_up = (ctx.retry == '1) ? ctx.retry : ctx.retry + 1'b1;

  always_comb begin
    backoff_deadline = retry_deadline[MAX_BACKOFF-1];
    backoff_ins_time = retry_ins_time[MAX_BACKOFF-1];
    for (int unsigned k = 0; k < MAX_BACKOFF - 1; k++) begin
      if (ctx.retry == RETRY_W'(k)) begin
        backoff_deadline = retry_deadline[k];
        backoff_ins_time = retry_ins_time[k];
      end
    end
  end

  always_comb begin
    s2_result = '0;
    s2_result.op = s2_q;
    s2_result.write = writes(s2_q.op);
    s2_result.ctx = ctx;
    s2_result.match.stream = s2_q.stream;
    s2_result.admit_entry.stream = s2_q.stream;
    // A close seen blocked here may reach the head of the new-data queue after the block has
    // ended, and its stream's resend then comes behind it, so it is held as well.
    s2_result.admit_entry.hold = s2_wait_q;
    s2_result.admit_entry.blocked = s2_blocked_q;
    s2_result.admit_entry.down = s2_down_q;
    s2_result.expired = 1'b0;

    unique case (s2_q.op)
      OP_CLOSE: begin
        s2_result.close_wr.valid = 1'b1;
        s2_result.close_wr.slot = s2_q.close.slot;
        s2_result.close_wr.stream = s2_q.stream;
        s2_result.close_wr.seq = ctx.next;
        s2_result.close_wr.nflits = s2_q.close.nflits;
        s2_result.close_wr.excused = s2_blocked_q;
        s2_result.close_wr.emit_tick = s2_q.close.tick;
        s2_result.close_wr.release_tick = s2_tick_q;
        if (ctx.failed) begin
          s2_result.close_wr.drop = 1'b1;
          s2_result.drop = 1'b1;
        end else begin
          s2_result.ctx.next = ctx.next + 1'b1;
          s2_result.close_wr.admit = (next_off < Window) && !ctx.skip_wait;
          s2_result.admit = (next_off < Window) && !ctx.skip_wait;
        end
        s2_result.admit_entry.range = 1'b0;
        // a packet that finds its stream idle is the packet at U
        s2_result.admit_entry.exempt = (s2_exempt_ok_q && tick_before(s2_q.close.tick, s2_tick_q))
                                       || (idle && !s2_down_q);
        s2_result.admit_entry.slot = s2_q.close.slot;
        s2_result.admit_entry.nflits = s2_q.close.nflits;
        s2_result.admit_entry.seq = ctx.next;
        s2_result.admit_entry.count = SEQ_W'(1);
        if (idle && !ctx.failed && !ctx.skip_wait) begin
          s2_result.ctx.retry = '0;
          s2_result.ctx.deadline = restart;
          if (!ctx.on_wheel) begin
            s2_result.ctx.on_wheel = 1'b1;
            s2_result.ins = 1'b1;
            s2_result.ins_time = restart;
          end
        end
      end

      OP_ACK: begin
        s2_result.match.base  = s2_q.ack.seq;
        s2_result.match.below = 1'b1;
        unique case (s2_q.ack.kind)
          ACK_NAK: begin
            s2_result.match.valid  = !s2_blocked_q
                                     || (!s2_down_q && (s2_exempt_ok_q || ack_at_unacked));
            s2_result.match.exempt_only = s2_blocked_q;
            s2_result.match.flags_ok = s2_exempt_ok_q;
            s2_result.match.first_free = ack_at_unacked;
            s2_result.match.action = MATCH_RETX;
            s2_result.match.below  = 1'b0;
            s2_result.match.mask   = {s2_q.ack.bitmap, 1'b1};
          end
          ACK_SKIP: begin
            s2_result.match.valid = 1'b0;
          end
          ACK_SACK: begin
            s2_result.match.valid  = cum_ok || (ack_at_unacked && !ctx.skip_wait);
            s2_result.match.action = MATCH_FREE;
            s2_result.match.mask   = {s2_q.ack.bitmap, 1'b0};
          end
          default: begin
            s2_result.match.valid  = cum_ok;
            s2_result.match.action = MATCH_FREE;
            s2_result.match.mask   = '0;
          end
        endcase

        // parked packets that the new window admits
        if (cum_ok && (s2_q.ack.kind inside {ACK_CUM, ACK_SACK})) begin
          s2_result.ctx.unacked = s2_q.ack.seq;
          s2_result.ctx.retry = '0;
          s2_result.ctx.deadline = restart;
          if (next_off > Window) begin
            s2_result.admit = 1'b1;
            s2_result.admit_entry.range = 1'b1;
            s2_result.admit_entry.seq = ctx.unacked + Window;
            s2_result.admit_entry.count = (ack_ahead > Window) ? ack_off : beyond;
          end
        end

        // the SKIP of a cleared stream is acknowledged, its parked packets may go
        if (skip_ok && (s2_q.ack.kind == ACK_SKIP)) begin
          s2_result.ctx.skip_wait = 1'b0;
          if (!ctx.failed && !idle) begin
            s2_result.ctx.retry = '0;
            s2_result.ctx.deadline = restart;
            s2_result.admit = 1'b1;
            s2_result.admit_entry.range = 1'b1;
            s2_result.admit_entry.seq = ctx.unacked;
            s2_result.admit_entry.count = held_count;
          end
        end
      end

      OP_CHECK: begin
        if (idle && !ctx.skip_wait) begin
          s2_result.ctx.on_wheel = 1'b0;
        end else if (!expired) begin
          s2_result.ins = 1'b1;
          s2_result.ins_time = past_restart[TIME_W-1] ? ctx.deadline : restart;
        end else if (ctx.skip_wait) begin
          s2_result.skip = 1'b1;
          s2_result.skip_seq = ctx.unacked;
          s2_result.ctx.deadline = resend;
          s2_result.ins = 1'b1;
          s2_result.ins_time = resend;
        end else if (s2_quiet_q) begin
          // refusals are not losses, and the packet at U is sent again, which is exempt
          s2_result.match.valid = !s2_down_q;
          s2_result.match.action = MATCH_RETX;
          s2_result.match.base = ctx.unacked;
          s2_result.match.mask = MATCH_W'(1);
          s2_result.match.exempt_only = 1'b1;
          s2_result.match.first_free = 1'b1;
          s2_result.paused_expiry = 1'b1;
          s2_result.ctx.deadline = restart;
          s2_result.ins = 1'b1;
          s2_result.ins_time = restart;
        end else if (ctx.retry >= RetryLimit) begin
          s2_result = failed(s2_result, 1'b1);
          s2_result.fail_log = 1'b1;
        end else begin
          s2_result.expired = 1'b1;
          s2_result.match.valid = 1'b1;
          s2_result.match.action = MATCH_RETX;
          s2_result.match.base = ctx.unacked;
          s2_result.match.mask = MATCH_W'(1);
          s2_result.ctx.retry = retry_up;
          s2_result.ctx.deadline = backoff_deadline;
          s2_result.ins = 1'b1;
          s2_result.ins_time = backoff_ins_time;
        end
      end

      OP_RESUME: begin
        if (!idle && !ctx.skip_wait) begin
          s2_result.admit = 1'b1;
          s2_result.admit_entry.range = 1'b1;
          s2_result.admit_entry.resume = 1'b1;
          s2_result.admit_entry.hold = 1'b0;
          s2_result.admit_entry.seq = ctx.unacked;
          s2_result.admit_entry.count = held_count;
        end
      end

      OP_CLEAR: begin
        if (ctx.failed) begin
          s2_result.ctx.failed = 1'b0;
          s2_result.ctx.skip_wait = 1'b1;
          s2_result.ctx.unacked = ctx.next;
          s2_result.ctx.retry = '0;
          s2_result.ctx.deadline = resend;
          s2_result.skip = 1'b1;
          s2_result.skip_seq = ctx.next;
          if (!ctx.on_wheel) begin
            s2_result.ctx.on_wheel = 1'b1;
            s2_result.ins = 1'b1;
            s2_result.ins_time = resend;
          end
        end
      end

      OP_FAIL: begin
        if (!ctx.failed) begin
          s2_result = failed(s2_result, !ctx.on_wheel);
        end
      end

      OP_REARM: begin
        if (ctx.on_wheel && (ctx.gen != gen)) begin
          s2_result.ins = 1'b1;
          s2_result.ins_time = past_restart[TIME_W-1] ? ctx.deadline : restart;
        end
      end

      OP_RESTART: begin
        // a damaged word frees the slots of the stream whatever their sequence
        s2_result.match.all = s2_unc_q;
        s2_result.loss = !idle || s2_unc_q;
        s2_result.match.valid = !idle || s2_unc_q;
        s2_result.match.action = MATCH_FREE;
        s2_result.match.base = ctx.next;
        s2_result.match.below = 1'b1;
        s2_result.ctx.next = '0;
        s2_result.ctx.unacked = '0;
        s2_result.ctx.retry = '0;
        s2_result.ctx.failed = 1'b0;
        s2_result.ctx.skip_wait = 1'b0;
      end

      default: begin
      end
    endcase

    // A context read with an uncorrectable error fails its stream. Its slots are freed whatever
    // their sequence and the wheel is rebuilt, because the on-wheel bit cannot be trusted. Markers
    // and sequence reads only return what was read, and a restart rewrites the word anyway.
    if (s2_unc_q && !(s2_q.op inside {OP_NONE, OP_MARKER, OP_SEQ_RD, OP_RESTART})) begin
      s2_result.admit = 1'b0;
      s2_result.paused_expiry = 1'b0;
      s2_result.expired = 1'b0;
      s2_result.fail_log = 1'b0;
      s2_result.ctx = ctx;
      if (s2_q.op == OP_CLOSE) begin
        s2_result.close_wr.admit = 1'b0;
        s2_result.close_wr.drop = 1'b1;
        s2_result.drop = 1'b1;
      end
      s2_result = failed(s2_result, s2_q.op == OP_CHECK);
      s2_result.match.all = 1'b1;
      s2_result.ecc_fail = 1'b1;
      s2_result.ctx.on_wheel = 1'b1;
      s2_result.ctx.gen = gen;
    end

    if (s2_result.ins) begin
      s2_result.ctx.gen = gen;
    end
  end

  // Failure: every slot of the stream is freed, U moves to N and SKIP (stream, N) is asked for.
  // The stream stays on the wheel for the SKIP requests.
  function automatic result_t failed(input result_t given, input logic insert);
    result_t result;
    result = given;
    result.fail = 1'b1;
    result.match = '0;
    result.match.valid = 1'b1;
    result.match.action = MATCH_FREE;
    result.match.stream = s2_q.stream;
    result.match.base = ctx.next;
    result.match.below = 1'b1;
    result.ctx.failed = 1'b1;
    result.ctx.skip_wait = 1'b1;
    result.ctx.unacked = ctx.next;
    result.ctx.next = ctx.next;
    result.ctx.retry = '0;
    result.ctx.deadline = resend;
    result.skip = 1'b1;
    result.skip_seq = ctx.next;
    result.ins = insert;
    result.ins_time = resend;
    if (insert) begin
      result.ctx.on_wheel = 1'b1;
    end
    return result;
  endfunction

  // outputs of the last stage
  assign close_wr_o = s3_q.close_wr;
  assign match_o = s3_q.match;
  assign admit_push_o = s3_q.admit;
  assign admit_entry_o = s3_q.admit_entry;
  assign ins_valid_o = s3_q.ins;
  assign ins_stream_o = s3_q.op.stream;
  assign ins_time_o = s3_q.ins_time;
  assign chg_valid_o = (s3_q.op.op == OP_CLOSE) && !s3_q.drop;
  assign chg_stream_o = s3_q.op.stream;
  assign mark_valid_o = s3_q.op.op == OP_MARKER;
  assign mark_tick_o = s3_q.op.close.tick;
  assign seq_rsp_valid_o = s3_q.op.op == OP_SEQ_RD;
  assign seq_rsp_seq_o = s3_q.ctx.next;
  assign timeout_o = s3_q.expired;
  assign paused_expiry_o = s3_q.paused_expiry;
  assign fail_o = s3_q.fail;
  assign ecc_fail_o = s3_q.ecc_fail;
  assign drop_valid_o = s3_q.drop;
  assign drop_slot_o = s3_q.op.close.slot;

  // stream skips for the control generator
  thr_skip_req_t skip_push;
  logic          skip_push_ready;

  assign skip_push.stream = s3_q.op.stream;
  assign skip_push.seq = s3_q.skip_seq;

  thr_fifo #(
      .WIDTH($bits(thr_skip_req_t)),
      .DEPTH(SKIP_DEPTH)
  ) u_skip_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(s3_q.skip),
      .push_ready_o(skip_push_ready),
      .push_data_i (skip_push),
      .pop_valid_o (skip_valid_o),
      .pop_ready_i (skip_ready_i),
      .pop_data_o  (skip_o),
      .count_o     (skip_count)
  );

  // pair restart, one RESYNC_LOSS record for the 32 streams
  logic restart_loss_q;
  logic restart_op;
  logic restart_loss;

  assign restart_op = s3_q.op.op == OP_RESTART;
  assign restart_loss = restart_loss_q || s3_q.loss;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_loss_q <= 1'b0;
    end else if (restart_op) begin
      restart_loss_q <= restart_loss && !s3_q.op.last;
    end
  end

  assign restart_done_o = restart_op && s3_q.op.last;

  always_comb begin
    op_err_valid_o = 1'b0;
    op_err_rec_o = '0;
    if (s3_q.fail_log) begin
      op_err_valid_o = 1'b1;
      op_err_rec_o.cause = ERR_RETRY_LIMIT;
      op_err_rec_o.id = LOG_ID_W'(s3_q.op.stream);
    end else if (restart_done_o && restart_loss) begin
      op_err_valid_o = 1'b1;
      op_err_rec_o.cause = ERR_RESYNC_LOSS;
      op_err_rec_o.id = LOG_ID_W'(s3_q.op.stream[EP_W-1:0]);
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(check_on_wheel, s2_q.op == OP_CHECK |-> ctx.on_wheel)
  `THR_ASSERT(busy_on_wheel, s3_q.write && s3_q.ctx.next != s3_q.ctx.unacked |-> s3_q.ctx.on_wheel)
  `THR_ASSERT(insert_once, s3_q.ins |-> s3_q.ctx.on_wheel)
  `THR_ASSERT(admit_room, s3_q.admit |-> admit_count_i < 4'd8)
  `THR_ASSERT(skip_room_kept, s3_q.skip |-> skip_push_ready)
  `THR_ASSERT(failed_is_idle, s3_q.write && s3_q.ctx.failed |-> s3_q.ctx.next == s3_q.ctx.unacked)
  `THR_ASSERT(waiting_on_wheel, s3_q.write && s3_q.ctx.skip_wait |-> s3_q.ctx.on_wheel)
  `THR_ASSERT_HANDSHAKE(skip_handshake, skip_valid_o, skip_ready_i, skip_o)
  `THR_ASSERT(unacked_behind_next, s3_q.write |-> s3_q.ctx.next - s3_q.ctx.unacked < 16'h8000)
  `THR_ASSERT_KNOWN(issue_known, issue.op)
  // verilator lint_on SYNCASYNCNET

endmodule
