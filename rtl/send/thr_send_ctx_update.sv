`include "thr_assert.svh"

module thr_send_ctx_update
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // only the base timeout and the resend time are read here
    // verilator lint_off UNUSEDSIGNAL
    input thr_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TIME_W-1:0] now_i,
    input logic rebuild_i,

    // operation and its word, from the RAM or forwarded from the write stage
    input thr_ctx_req_t  op_i,
    input thr_send_ctx_t ram_ctx_i,
    input logic          fwd_i,
    input thr_send_ctx_t fwd_ctx_i,
    input logic          piped_i,
    input logic          seen_i,
    input logic          fwd_seen_i,
    input logic          unc_i,

    // endpoint state sampled with the read
    input logic              blocked_i,
    input logic              quiet_i,
    input logic              down_i,
    input logic              exempt_ok_i,
    input logic [TICK_W-1:0] release_tick_i,
    input logic              wait_i,

    output thr_ctx_result_t result_o
);

  localparam logic [SEQ_W-1:0] Window = SEQ_W'(WINDOW);
  localparam logic [RETRY_W-1:0] RetryLimit = RETRY_W'(RETRY_LIMIT);
  localparam int unsigned TopVotes = NEXT_COPIES + 1;
  localparam int unsigned VoteW = $clog2(TopVotes + 1);
  localparam int unsigned LowW = SEQ_W - NEXT_TOP_W;
  localparam logic [LowW-1:0] SafeOffset = LowW'(1 << (LowW - 1));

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
  assign resend  = now_i + tc_resend_q;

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

  assign ctx = fwd_i ? fwd_ctx_i : ram_ctx_i;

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
  assign ack_off = op_i.ack.seq - ctx.unacked;
  assign ack_ahead = ctx.next - op_i.ack.seq;
  assign ack_at_unacked = op_i.ack.seq == ctx.unacked;
  assign cum_ok = !ack_at_unacked && !ack_off[SEQ_W-1] && !ack_ahead[SEQ_W-1] && !ctx.skip_wait;
  assign skip_ok = ctx.skip_wait && ack_at_unacked;
  assign idle = ctx.next == ctx.unacked;
  assign beyond = next_off - Window;
  assign held_count = (next_off > Window) ? Window : next_off;

  // closes of the last tick, kept as the count of the tick before when the next tick closes
  logic [       TICK_W-1:0] tick_after_last;
  logic [       TICK_W-1:0] tick_before_last;
  logic [        SEQ_W-1:0] last_closes;
  logic [PREV_COUNT_W-1:0] last_count;

  assign tick_after_last = ctx.last_tick + 1'b1;
  assign tick_before_last = ctx.last_tick - 1'b1;
  assign last_closes = ctx.next - ctx.tick_first;
  assign last_count = (last_closes > SEQ_W'({PREV_COUNT_W{1'b1}})) ? '1 : PREV_COUNT_W'(last_closes);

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

  // Sequence after a damaged word: the middle of the quarter of the sequence space after the one
  // that holds N, found by a majority over N and its copies. S - N is then 8,193 to 24,576 and
  // N - U is below 289, so the receiver applies the SKIP from anywhere in [U, N].
  logic [NEXT_TOP_W-1:0] top_vote;
  logic [     SEQ_W-1:0] safe_seq;

  always_comb begin
    for (int unsigned b = 0; b < NEXT_TOP_W; b++) begin
      logic [VoteW-1:0] votes;
      votes = VoteW'(ctx.next[SEQ_W-NEXT_TOP_W+b]);
      for (int unsigned c = 0; c < NEXT_COPIES; c++) begin
        votes = votes + VoteW'(ctx.next_top[c][b]);
      end
      top_vote[b] = votes > VoteW'(TopVotes / 2);
    end
  end

  assign safe_seq = {top_vote + 1'b1, SafeOffset};

  logic seen;

  assign seen = fwd_i ? fwd_seen_i : seen_i;

  always_comb begin
    result_o = '0;
    result_o.op = op_i;
    result_o.write = ctx_op_writes(op_i.op);
    result_o.ctx = ctx;
    result_o.match.stream = op_i.stream;
    result_o.admit_entry.stream = op_i.stream;
    // A close seen blocked here may reach the head of the new-data queue after the block has
    // ended, and its stream's resend then comes behind it, so it is held as well.
    result_o.admit_entry.hold = wait_i;
    result_o.admit_entry.blocked = blocked_i;
    result_o.admit_entry.down = down_i;
    result_o.expired = 1'b0;

    unique case (op_i.op)
      OP_CLOSE: begin
        result_o.close_wr.valid = 1'b1;
        result_o.close_wr.slot = op_i.close.slot;
        result_o.close_wr.stream = op_i.stream;
        result_o.close_wr.seq = ctx.next;
        result_o.close_wr.nflits = op_i.close.nflits;
        result_o.close_wr.excused = blocked_i;
        result_o.close_wr.emit_tick = op_i.close.tick;
        result_o.close_wr.release_tick = release_tick_i;
        if (ctx.failed) begin
          result_o.close_wr.drop = 1'b1;
          result_o.drop = 1'b1;
        end else begin
          result_o.ctx.next = ctx.next + 1'b1;
          if (op_i.close.tick != ctx.last_tick) begin
            result_o.ctx.last_tick  = op_i.close.tick;
            result_o.ctx.tick_first = ctx.next;
            result_o.ctx.prev_count = (op_i.close.tick == tick_after_last) ? last_count : '0;
          end
          result_o.close_wr.admit = (next_off < Window) && !ctx.skip_wait;
          result_o.admit = (next_off < Window) && !ctx.skip_wait;
        end
        result_o.admit_entry.range = 1'b0;
        // a packet that finds its stream idle is the packet at U
        result_o.admit_entry.exempt =
            (exempt_ok_i && tick_before(op_i.close.tick, release_tick_i)) || (idle && !down_i);
        result_o.admit_entry.slot = op_i.close.slot;
        result_o.admit_entry.nflits = op_i.close.nflits;
        result_o.admit_entry.seq = ctx.next;
        result_o.admit_entry.count = SEQ_W'(1);
        if (idle && !ctx.failed && !ctx.skip_wait) begin
          result_o.ctx.retry = '0;
          result_o.ctx.deadline = restart;
          if (!ctx.on_wheel) begin
            result_o.ctx.on_wheel = 1'b1;
            result_o.ins = 1'b1;
            result_o.ins_time = restart;
          end
        end
      end

      OP_ACK: begin
        result_o.match.base  = op_i.ack.seq;
        result_o.match.below = 1'b1;
        unique case (op_i.ack.kind)
          ACK_NAK: begin
            result_o.match.valid = !blocked_i || (!down_i && (exempt_ok_i || ack_at_unacked));
            result_o.match.exempt_only = blocked_i;
            result_o.match.flags_ok = exempt_ok_i;
            result_o.match.first_free = ack_at_unacked;
            result_o.match.action = MATCH_RETX;
            result_o.match.below = 1'b0;
            result_o.match.mask = {op_i.ack.bitmap, 1'b1};
          end
          ACK_SKIP: begin
            result_o.match.valid = 1'b0;
          end
          // A stale cumulative value still brings its bitmap, which can only mark sequences
          // from U to N-1. Only a taken value covers the sequences below it.
          ACK_SACK: begin
            result_o.match.valid  = !ctx.skip_wait;
            result_o.match.below  = cum_ok || ack_at_unacked;
            result_o.match.action = MATCH_FREE;
            result_o.match.mask   = {op_i.ack.bitmap, 1'b0};
          end
          default: begin
            result_o.match.valid  = cum_ok;
            result_o.match.action = MATCH_FREE;
            result_o.match.mask   = '0;
          end
        endcase

        // parked packets that the new window admits
        if (cum_ok && (op_i.ack.kind inside {ACK_CUM, ACK_SACK})) begin
          result_o.ctx.unacked = op_i.ack.seq;
          result_o.ctx.retry = '0;
          result_o.ctx.deadline = restart;
          if (next_off > Window) begin
            result_o.admit = 1'b1;
            result_o.admit_entry.range = 1'b1;
            result_o.admit_entry.seq = ctx.unacked + Window;
            result_o.admit_entry.count = (ack_ahead > Window) ? ack_off : beyond;
          end
        end

        // the SKIP of a cleared stream is acknowledged, its parked packets may go
        if (skip_ok && (op_i.ack.kind == ACK_SKIP)) begin
          result_o.ctx.skip_wait = 1'b0;
          if (!ctx.failed && !idle) begin
            result_o.ctx.retry = '0;
            result_o.ctx.deadline = restart;
            result_o.admit = 1'b1;
            result_o.admit_entry.range = 1'b1;
            result_o.admit_entry.seq = ctx.unacked;
            result_o.admit_entry.count = held_count;
          end
        end
      end

      OP_CHECK: begin
        if (idle && !ctx.skip_wait) begin
          result_o.ctx.on_wheel = 1'b0;
        end else if (!expired) begin
          result_o.ins = 1'b1;
          result_o.ins_time = past_restart[TIME_W-1] ? ctx.deadline : restart;
        end else if (ctx.skip_wait) begin
          result_o.skip = 1'b1;
          result_o.skip_seq = ctx.unacked;
          result_o.ctx.deadline = resend;
          result_o.ins = 1'b1;
          result_o.ins_time = resend;
        end else if (quiet_i) begin
          // refusals are not losses, and the packet at U is sent again, which is exempt
          result_o.match.valid = !down_i;
          result_o.match.action = MATCH_RETX;
          result_o.match.base = ctx.unacked;
          result_o.match.mask = MATCH_W'(1);
          result_o.match.exempt_only = 1'b1;
          result_o.match.first_free = 1'b1;
          result_o.paused_expiry = 1'b1;
          result_o.ctx.deadline = restart;
          result_o.ins = 1'b1;
          result_o.ins_time = restart;
        end else if (ctx.retry >= RetryLimit) begin
          result_o = failed(result_o, 1'b1);
          result_o.fail_log = 1'b1;
        end else begin
          result_o.expired = 1'b1;
          result_o.match.valid = 1'b1;
          result_o.match.action = MATCH_RETX;
          result_o.match.base = ctx.unacked;
          result_o.match.mask = MATCH_W'(1);
          result_o.ctx.retry = retry_up;
          result_o.ctx.deadline = backoff_deadline;
          result_o.ins = 1'b1;
          result_o.ins_time = backoff_ins_time;
        end
      end

      OP_RESUME: begin
        if (!idle && !ctx.skip_wait) begin
          result_o.admit = 1'b1;
          result_o.admit_entry.range = 1'b1;
          result_o.admit_entry.resume = 1'b1;
          result_o.admit_entry.hold = 1'b0;
          result_o.admit_entry.seq = ctx.unacked;
          result_o.admit_entry.count = held_count;
        end
      end

      OP_CLEAR: begin
        if (ctx.failed) begin
          result_o.ctx.failed = 1'b0;
          result_o.ctx.skip_wait = 1'b1;
          result_o.ctx.unacked = ctx.next;
          result_o.ctx.retry = '0;
          result_o.ctx.deadline = resend;
          result_o.skip = 1'b1;
          result_o.skip_seq = ctx.next;
          if (!ctx.on_wheel) begin
            result_o.ctx.on_wheel = 1'b1;
            result_o.ins = 1'b1;
            result_o.ins_time = resend;
          end
        end
      end

      OP_FAIL: begin
        if (!ctx.failed) begin
          result_o = failed(result_o, !ctx.on_wheel);
        end
      end

      // the endpoint's record is logged by the peer control
      OP_SILENT: begin
        if (!idle) begin
          result_o = failed(result_o, !ctx.on_wheel);
        end
      end

      // Only closes up to the read's tick count. The record holds the first sequence of the
      // last close's tick and the closes of the tick before it, so the answer is exact while
      // the stream has closed in at most two ticks after the read's.
      OP_SEQ_RD: begin
        if (!tick_before(op_i.close.tick, ctx.last_tick)) begin
          result_o.rsp_seq = ctx.next;
        end else if (op_i.close.tick == tick_before_last) begin
          result_o.rsp_seq = ctx.tick_first;
        end else begin
          result_o.rsp_seq = ctx.tick_first - SEQ_W'(ctx.prev_count);
        end
      end

      OP_REARM: begin
        if (ctx.on_wheel && (ctx.gen != gen)) begin
          result_o.ins = 1'b1;
          result_o.ins_time = past_restart[TIME_W-1] ? ctx.deadline : restart;
        end
      end

      OP_RESTART: begin
        // a damaged word frees the slots of the stream whatever their sequence
        result_o.match.all = unc_i;
        result_o.loss = !idle || unc_i;
        result_o.match.valid = !idle || unc_i;
        result_o.match.action = MATCH_FREE;
        result_o.match.base = ctx.next;
        result_o.match.below = 1'b1;
        result_o.ctx.next = '0;
        result_o.ctx.unacked = '0;
        result_o.ctx.tick_first = '0;
        result_o.ctx.prev_count = '0;
        result_o.ctx.retry = '0;
        result_o.ctx.failed = 1'b0;
        result_o.ctx.skip_wait = 1'b0;
      end

      default: begin
      end
    endcase

    // A context read with an uncorrectable error fails its stream. Its slots are freed whatever
    // their sequence and the wheel is rebuilt, because the on-wheel bit cannot be trusted. A
    // sequence read writes the failed word and answers with its new N. Markers do not use the
    // word, and a restart rewrites it anyway. An op that takes its word from the pipeline fails
    // the stream as well, unless an op ahead of it has already seen the damage or the stream has
    // already failed.
    result_o.unc_seen = unc_i || seen;
    if (unc_i && !(op_i.op inside {OP_NONE, OP_MARKER, OP_RESTART})
        && !(piped_i && (seen || ctx.failed))) begin
      result_o.admit = 1'b0;
      result_o.paused_expiry = 1'b0;
      result_o.expired = 1'b0;
      result_o.fail_log = 1'b0;
      result_o.ctx = ctx;
      if (op_i.op == OP_CLOSE) begin
        result_o.close_wr.admit = 1'b0;
        result_o.close_wr.drop = 1'b1;
        result_o.drop = 1'b1;
      end
      result_o = failed(result_o, op_i.op == OP_CHECK);
      result_o.ctx.next = safe_seq;
      result_o.ctx.unacked = safe_seq;
      result_o.ctx.tick_first = safe_seq;
      result_o.ctx.prev_count = '0;
      result_o.skip_seq = safe_seq;
      result_o.rsp_seq = safe_seq;
      result_o.write = 1'b1;
      result_o.match.all = 1'b1;
      result_o.ecc_fail = 1'b1;
      result_o.ctx.on_wheel = 1'b1;
      result_o.ctx.gen = gen;
    end

    if (result_o.ins) begin
      result_o.ctx.gen = gen;
    end
    result_o.ctx.next_top = {NEXT_COPIES{result_o.ctx.next[SEQ_W-1-:NEXT_TOP_W]}};
  end

  // Failure: every slot of the stream is freed, U moves to N and SKIP (stream, N) is asked for.
  // The stream stays on the wheel for the SKIP requests.
  function automatic thr_ctx_result_t failed(input thr_ctx_result_t given, input logic insert);
    thr_ctx_result_t result;
    result = given;
    result.fail = 1'b1;
    result.match = '0;
    result.match.valid = 1'b1;
    result.match.action = MATCH_FREE;
    result.match.stream = op_i.stream;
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

  // checks
  // A word from the pipeline is clean, one from the RAM unless it had an uncorrectable error. The
  // window and wheel checks below hold for every clean word that keeps the rules of a written one.
  logic             word_ok;
  logic [SEQ_W-1:0] new_next_off;
  logic [SEQ_W-1:0] range_end;

  assign word_ok = (!unc_i || piped_i) && (next_off < 16'h7fff) && (!ctx.failed || idle)
                   && (ctx.on_wheel || (idle && !ctx.skip_wait));
  assign new_next_off = result_o.ctx.next - result_o.ctx.unacked;
  assign range_end = result_o.admit_entry.seq + result_o.admit_entry.count
                     - result_o.ctx.unacked;

  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(check_on_wheel, op_i.op == OP_CHECK |-> ctx.on_wheel)
  `THR_ASSERT(window_close, result_o.close_wr.admit |-> result_o.close_wr.seq - ctx.unacked < Window)
  `THR_ASSERT(window_range,
              word_ok && result_o.admit && result_o.admit_entry.range
              |-> (range_end <= Window) && (range_end <= new_next_off))
  `THR_ASSERT(expiry_at_unacked,
              result_o.match.valid && (result_o.match.action == MATCH_RETX) && (op_i.op != OP_ACK)
              |-> (result_o.match.base == ctx.unacked) && (result_o.match.mask == MATCH_W'(1)))
  `THR_ASSERT(insert_off_wheel,
              word_ok && result_o.ins |-> !ctx.on_wheel || (op_i.op == OP_CHECK) || (ctx.gen != gen))
  `THR_ASSERT(leave_wheel_at_check,
              word_ok && result_o.write && ctx.on_wheel && !result_o.ctx.on_wheel
              |-> op_i.op == OP_CHECK)
  // verilator lint_on SYNCASYNCNET

endmodule
