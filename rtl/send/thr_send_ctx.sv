`include "thr_assert.svh"

module thr_send_ctx
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    output logic                  init_done_o,
    // only the base timeout is read here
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

    output logic                       timeout_o,
    output logic                       ecc_cor_o,
    output logic                       ecc_unc_o,
    output logic        [STREAM_W-1:0] ecc_stream_o,
    input  thr_inject_t                inject_i,
    output logic                       inject_done_o
);

  localparam int unsigned IN_DEPTH = 2;
  localparam logic [3:0] AckAdmitLimit = 4'd4;
  localparam logic [3:0] CloseAdmitLimit = 4'd3;
  localparam logic [SEQ_W-1:0] Window = SEQ_W'(WINDOW);

  typedef struct packed {
    thr_ctx_op_e         op;
    logic [STREAM_W-1:0] stream;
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
  logic ram_init_done;
  logic running;
  logic ack_go;
  logic due_go;
  logic seq_go;
  logic close_go;
  op_t  issue;

  assign running = enable_i && ram_init_done;
  assign ack_go = running && ack_q_valid && ins_space_i && (admit_count_i <= AckAdmitLimit);
  assign due_go = running && due_valid_i && ins_space_i && !ack_go;
  assign close_go = running && close_q_valid && ins_space_i && (admit_count_i <= CloseAdmitLimit)
                    && !ack_go && !due_go;
  // A sequence read waits for every close queued ahead of it, so it returns their sequences.
  assign seq_go = running && seq_q_valid && !close_q_valid && !ack_go && !due_go;

  assign ack_pop = ack_go;
  assign due_ready_o = due_go;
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
    return op inside {OP_CLOSE, OP_ACK, OP_CHECK};
  endfunction

  // pipeline registers
  op_t           s1_q;
  op_t           s2_q;
  thr_send_ctx_t s2_ctx_q;
  logic          s2_fwd_q;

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
      s3_q <= '0;
      s4_write_q <= 1'b0;
      s4_stream_q <= '0;
      s4_ctx_q <= '0;
    end else begin
      s1_q <= issue;
      s2_q <= s1_q;
      s2_ctx_q <= s1_ctx;
      s2_fwd_q <= (s1_q.op != OP_NONE) && fwd[0];
      s3_q <= s2_result;
      s4_write_q <= s3_q.write;
      s4_stream_q <= s3_q.op.stream;
      s4_ctx_q <= s3_q.ctx;
    end
  end

  // timeouts after a retry, base << min(retry + 1, 7) saturated, one per retry count
  logic [TIME_W-1:0] base_q;
  logic [MAX_BACKOFF-1:0][TIME_W-1:0] backoff_q;
  logic [MAX_BACKOFF-1:0] backoff_short_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      backoff_q <= '0;
      backoff_short_q <= '0;
    end else begin
      base_q <= TIME_W'(cfg_i.base_timeout);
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
  logic [MAX_BACKOFF-1:0][TIME_W-1:0] retry_deadline;
  logic [MAX_BACKOFF-1:0][TIME_W-1:0] retry_ins_time;

  assign restart = now_i + base_q;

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
  logic                        idle;
  logic          [ TIME_W-1:0] left;
  logic          [ TIME_W-1:0] past_restart;
  logic                        expired;
  logic          [RETRY_W-1:0] retry_up;
  logic          [  SEQ_W-1:0] beyond;
  logic          [ TIME_W-1:0] backoff_deadline;
  logic          [ TIME_W-1:0] backoff_ins_time;

  assign ctx = s2_fwd_q ? s3_q.ctx : s2_ctx_q;

  // U < N stays within half the sequence space, so an acknowledgment A is in (U, N] exactly
  // when A - U and N - A are both positive as signed numbers, with no compare after the
  // subtractions.
  assign next_off = ctx.next - ctx.unacked;
  assign ack_off = s2_q.ack.seq - ctx.unacked;
  assign ack_ahead = ctx.next - s2_q.ack.seq;
  assign ack_at_unacked = s2_q.ack.seq == ctx.unacked;
  assign cum_ok = !ack_at_unacked && !ack_off[SEQ_W-1] && !ack_ahead[SEQ_W-1];
  assign idle = ctx.next == ctx.unacked;
  assign beyond = next_off - Window;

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
    s2_result.expired = 1'b0;

    unique case (s2_q.op)
      OP_CLOSE: begin
        s2_result.ctx.next = ctx.next + 1'b1;
        s2_result.close_wr.valid = 1'b1;
        s2_result.close_wr.slot = s2_q.close.slot;
        s2_result.close_wr.admit = next_off < Window;
        s2_result.close_wr.stream = s2_q.stream;
        s2_result.close_wr.seq = ctx.next;
        s2_result.close_wr.nflits = s2_q.close.nflits;
        s2_result.admit = next_off < Window;
        s2_result.admit_entry.range = 1'b0;
        s2_result.admit_entry.slot = s2_q.close.slot;
        s2_result.admit_entry.nflits = s2_q.close.nflits;
        s2_result.admit_entry.seq = ctx.next;
        s2_result.admit_entry.count = SEQ_W'(1);
        if (idle) begin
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
            s2_result.match.valid  = 1'b1;
            s2_result.match.action = MATCH_RETX;
            s2_result.match.below  = 1'b0;
            s2_result.match.mask   = {s2_q.ack.bitmap, 1'b1};
          end
          ACK_SACK: begin
            s2_result.match.valid  = cum_ok || ack_at_unacked;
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
        if (cum_ok && (s2_q.ack.kind != ACK_NAK)) begin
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
      end

      OP_CHECK: begin
        if (idle) begin
          s2_result.ctx.on_wheel = 1'b0;
        end else if (!expired) begin
          s2_result.ins = 1'b1;
          s2_result.ins_time = past_restart[TIME_W-1] ? ctx.deadline : restart;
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

      default: begin
      end
    endcase
  end

  // outputs of the last stage
  assign close_wr_o = s3_q.close_wr;
  assign match_o = s3_q.match;
  assign admit_push_o = s3_q.admit;
  assign admit_entry_o = s3_q.admit_entry;
  assign ins_valid_o = s3_q.ins;
  assign ins_stream_o = s3_q.op.stream;
  assign ins_time_o = s3_q.ins_time;
  assign chg_valid_o = s3_q.op.op == OP_CLOSE;
  assign chg_stream_o = s3_q.op.stream;
  assign mark_valid_o = s3_q.op.op == OP_MARKER;
  assign mark_tick_o = s3_q.op.close.tick;
  assign seq_rsp_valid_o = s3_q.op.op == OP_SEQ_RD;
  assign seq_rsp_seq_o = s3_q.ctx.next;
  assign timeout_o = s3_q.expired;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(check_on_wheel, s2_q.op == OP_CHECK |-> ctx.on_wheel)
  `THR_ASSERT(busy_on_wheel, s3_q.write && s3_q.ctx.next != s3_q.ctx.unacked |-> s3_q.ctx.on_wheel)
  `THR_ASSERT(insert_once, s3_q.ins |-> s3_q.ctx.on_wheel)
  `THR_ASSERT(admit_room, s3_q.admit |-> admit_count_i < 4'd8)
  `THR_ASSERT(unacked_behind_next, s3_q.write |-> s3_q.ctx.next - s3_q.ctx.unacked < 16'h8000)
  `THR_ASSERT_KNOWN(issue_known, issue.op)
  // verilator lint_on SYNCASYNCNET

endmodule
