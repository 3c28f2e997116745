`include "thr_assert.svh"

module thr_send_ctx
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  enable_i,
    output logic                  init_done_o,
    input  thr_cfg_t              cfg_i,
    input  logic     [TIME_W-1:0] now_i,

    // requests
    input  logic                                         close_valid_i,
    output logic                                         close_ready_o,
    input  thr_close_t                                   close_i,
    input  logic                                         ack_valid_i,
    output logic                                         ack_ready_o,
    input  thr_ack_in_t                                  ack_i,
    input  logic                                         seq_rd_valid_i,
    output logic                                         seq_rd_ready_o,
    input  logic         [     STREAM_W-1:0]             seq_rd_stream_i,
    input  logic         [       TICK_W-1:0]             seq_rd_tick_i,
    input  logic                                         seq_rd_busy_i,
    input  logic                                         due_valid_i,
    output logic                                         due_ready_o,
    input  logic         [     STREAM_W-1:0]             due_stream_i,
    input  logic                                         peer_op_valid_i,
    output logic                                         peer_op_ready_o,
    input  thr_peer_op_t                                 peer_op_i,
    input  logic         [NUM_ENDPOINTS-1:0]             blocked_i,
    input  logic         [NUM_ENDPOINTS-1:0]             quiet_i,
    input  logic         [NUM_ENDPOINTS-1:0]             pair_up_i,
    input  thr_pair_t    [NUM_ENDPOINTS-1:0]             pair_i,
    input  logic         [NUM_ENDPOINTS-1:0]             restarting_i,
    input  logic         [NUM_ENDPOINTS-1:0][TICK_W-1:0] release_tick_i,
    input  logic         [NUM_ENDPOINTS-1:0]             exempt_ok_i,
    input  logic                                         rebuild_i,
    input  logic         [NUM_ENDPOINTS-1:0]             resume_pend_i,
    input  logic                                         walk_resume_i,
    input  logic         [         EP_W-1:0]             walk_peer_i,
    input  logic         [    NUM_CORES-1:0]             walk_left_i,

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
    output logic                       skip_valid_o,
    input  logic                       skip_ready_i,
    output thr_skip_req_t              skip_o,
    output logic                       fail_o,
    output logic                       ecc_fail_o,
    output logic                       drop_valid_o,
    output logic          [SLOT_W-1:0] drop_slot_o,
    output logic                       restart_done_o,
    output logic                       op_err_valid_o,
    output thr_err_rec_t               op_err_rec_o,

    output logic                       timeout_o,
    output logic                       paused_expiry_o,
    output logic                       ecc_cor_o,
    output logic                       ecc_unc_o,
    output logic        [STREAM_W-1:0] ecc_stream_o,
    input  thr_inject_t                inject_i,
    output logic                       inject_done_o
);

  localparam int unsigned SKIP_DEPTH = 8;
  localparam int unsigned SKIP_CNT_W = $clog2(SKIP_DEPTH + 1);

  logic                          ram_init_done;
  logic         [SKIP_CNT_W-1:0] skip_count;
  thr_ctx_req_t                  issue;

  thr_send_ctx_issue #(
      .SKIP_DEPTH(SKIP_DEPTH)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .ram_ready_i    (ram_init_done),
      .close_valid_i  (close_valid_i),
      .close_ready_o  (close_ready_o),
      .close_i        (close_i),
      .ack_valid_i    (ack_valid_i),
      .ack_ready_o    (ack_ready_o),
      .ack_i          (ack_i),
      .seq_rd_valid_i (seq_rd_valid_i),
      .seq_rd_ready_o (seq_rd_ready_o),
      .seq_rd_stream_i(seq_rd_stream_i),
      .seq_rd_tick_i  (seq_rd_tick_i),
      .seq_rd_busy_i  (seq_rd_busy_i),
      .due_valid_i    (due_valid_i),
      .due_ready_o    (due_ready_o),
      .due_stream_i   (due_stream_i),
      .peer_op_valid_i(peer_op_valid_i),
      .peer_op_ready_o(peer_op_ready_o),
      .peer_op_i      (peer_op_i),
      .admit_count_i  (admit_count_i),
      .ins_space_i    (ins_space_i),
      .skip_count_i   (skip_count),
      .issue_o        (issue)
  );

  // pipeline registers
  thr_ctx_req_t                   s1_q;
  thr_ctx_req_t                   s2_q;
  thr_send_ctx_t                  s2_ctx_q;
  logic                           s2_fwd_q;
  logic                           s2_blocked_q;
  logic                           s2_quiet_q;
  logic                           s2_down_q;
  logic                           s2_exempt_ok_q;
  logic            [  TICK_W-1:0] s2_tick_q;
  logic                           s2_unc_q;
  logic                           s2_piped_q;
  logic                           s2_seen_q;
  logic                           s2_wait_q;

  thr_ctx_result_t                s3_q;
  thr_ctx_result_t                s2_result;
  logic                           s4_write_q;
  logic            [STREAM_W-1:0] s4_stream_q;
  thr_send_ctx_t                  s4_ctx_q;
  logic                           s4_seen_q;

  // context ram
  thr_send_ctx_t                  ram_rd_data;
  logic                           ram_cor;
  logic                           ram_unc;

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

  // a sequence read writes only the word of a stream it fails
  assign fwd[0] = (ctx_op_writes(
      s2_q.op
  ) || ((s2_q.op == OP_SEQ_RD) && s2_unc_q)) && (s2_q.stream == s1_q.stream);
  assign fwd[1] = s3_q.write && (s3_q.op.stream == s1_q.stream);
  assign fwd[2] = s4_write_q && (s4_stream_q == s1_q.stream);

  // the word comes with a flag that the ops it passed through have seen a damaged read
  logic s1_seen;

  always_comb begin
    if (fwd[1]) begin
      s1_ctx  = s3_q.ctx;
      s1_seen = s3_q.unc_seen;
    end else if (fwd[2]) begin
      s1_ctx  = s4_ctx_q;
      s1_seen = s4_seen_q;
    end else begin
      s1_ctx  = ram_rd_data;
      s1_seen = 1'b0;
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
      s2_piped_q <= 1'b0;
      s2_seen_q <= 1'b0;
      s2_wait_q <= 1'b0;
      s3_q <= '0;
      s4_write_q <= 1'b0;
      s4_stream_q <= '0;
      s4_ctx_q <= '0;
      s4_seen_q <= 1'b0;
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
      s2_unc_q <= ram_unc && (s1_q.op != OP_NONE);
      s2_piped_q <= fwd != '0;
      s2_seen_q <= s1_seen;
      s3_q <= s2_result;
      s4_write_q <= s3_q.write;
      s4_stream_q <= s3_q.op.stream;
      s4_ctx_q <= s3_q.ctx;
      s4_seen_q <= s3_q.unc_seen;
    end
  end

  // modify
  thr_send_ctx_update u_update (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .now_i         (now_i),
      .rebuild_i     (rebuild_i),
      .op_i          (s2_q),
      .ram_ctx_i     (s2_ctx_q),
      .fwd_i         (s2_fwd_q),
      .fwd_ctx_i     (s3_q.ctx),
      .piped_i       (s2_piped_q),
      .seen_i        (s2_seen_q),
      .fwd_seen_i    (s3_q.unc_seen),
      .unc_i         (s2_unc_q),
      .blocked_i     (s2_blocked_q),
      .quiet_i       (s2_quiet_q),
      .down_i        (s2_down_q),
      .exempt_ok_i   (s2_exempt_ok_q),
      .release_tick_i(s2_tick_q),
      .wait_i        (s2_wait_q),
      .result_o      (s2_result)
  );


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
  assign seq_rsp_seq_o = s3_q.rsp_seq;
  assign timeout_o = s3_q.expired;
  assign paused_expiry_o = s3_q.paused_expiry;
  assign fail_o = s3_q.fail;
  assign ecc_fail_o = s3_q.ecc_fail;
  assign drop_valid_o = s3_q.drop;
  assign drop_slot_o = s3_q.op.close.slot;

  // stream skips for the control generator
  // A SKIP of a stream whose pair is restarting belongs to the run being replaced, so it is
  // not queued. Each request carries its pair epoch, and the control generator drops one whose
  // epoch is no longer the pair's.
  thr_skip_req_t   skip_push;
  logic            skip_push_ready;
  logic [EP_W-1:0] skip_ep;
  logic            skip_push_valid;

  assign skip_ep = s3_q.op.stream[EP_W-1:0];
  assign skip_push.stream = s3_q.op.stream;
  assign skip_push.seq = s3_q.skip_seq;
  assign skip_push.epoch = pair_i[skip_ep].epoch;
  assign skip_push_valid = s3_q.skip && !restarting_i[skip_ep];

  thr_fifo #(
      .WIDTH($bits(thr_skip_req_t)),
      .DEPTH(SKIP_DEPTH)
  ) u_skip_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(skip_push_valid),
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

  assign restart_op   = s3_q.op.op == OP_RESTART;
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
    op_err_rec_o   = '0;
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
  // The emit tick of each of the last 32 sequences of every stream is kept beside the design. A
  // sequence read must list every packet emitted up to the tick it carries, and none after.
`ifndef SYNTHESIS
  localparam int unsigned ShadowDepth = WINDOW;
  localparam int unsigned ShadowW = $clog2(ShadowDepth);

  logic [     TICK_W-1:0] shadow_tick_q       [NUM_STREAMS] [ShadowDepth];
  logic [      SEQ_W-1:0] shadow_seq_q        [NUM_STREAMS] [ShadowDepth];
  logic [ShadowDepth-1:0] shadow_valid_q      [NUM_STREAMS];
  logic                   s3_unc_q;
  logic                   shadow_read;
  logic [      SEQ_W-1:0] shadow_last;
  logic [    ShadowW-1:0] shadow_before_index;
  logic [    ShadowW-1:0] shadow_after_index;
  logic                   shadow_before_known;
  logic                   shadow_after_known;
  logic [     TICK_W-1:0] shadow_before_tick;
  logic [     TICK_W-1:0] shadow_after_tick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_unc_q <= 1'b0;
      for (int unsigned k = 0; k < NUM_STREAMS; k++) begin
        shadow_valid_q[k] <= '0;
      end
    end else begin
      s3_unc_q <= s2_unc_q;
      if (s3_q.close_wr.valid && !s3_q.close_wr.drop) begin
        shadow_valid_q[s3_q.op.stream][ShadowW'(s3_q.close_wr.seq)] <= 1'b1;
        shadow_seq_q[s3_q.op.stream][ShadowW'(s3_q.close_wr.seq)]   <= s3_q.close_wr.seq;
        shadow_tick_q[s3_q.op.stream][ShadowW'(s3_q.close_wr.seq)]  <= s3_q.close_wr.emit_tick;
      end
      if (s3_q.op.op == OP_RESTART || s3_q.ecc_fail) begin
        shadow_valid_q[s3_q.op.stream] <= '0;
      end
    end
  end

  assign shadow_read = seq_rsp_valid_o && !s3_unc_q;
  assign shadow_last = seq_rsp_seq_o - 1'b1;
  assign shadow_before_index = ShadowW'(shadow_last);
  assign shadow_after_index = ShadowW'(seq_rsp_seq_o);
  assign shadow_before_known = shadow_read
      && shadow_valid_q[s3_q.op.stream][shadow_before_index]
      && (shadow_seq_q[s3_q.op.stream][shadow_before_index] == shadow_last);
  assign shadow_after_known = shadow_read
      && shadow_valid_q[s3_q.op.stream][shadow_after_index]
      && (shadow_seq_q[s3_q.op.stream][shadow_after_index] == seq_rsp_seq_o);
  assign shadow_before_tick = shadow_tick_q[s3_q.op.stream][shadow_before_index];
  assign shadow_after_tick = shadow_tick_q[s3_q.op.stream][shadow_after_index];
`endif

  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(busy_on_wheel, s3_q.write && s3_q.ctx.next != s3_q.ctx.unacked |-> s3_q.ctx.on_wheel)
  `THR_ASSERT(insert_once, s3_q.ins |-> s3_q.ctx.on_wheel)
  `THR_ASSERT(admit_room, s3_q.admit |-> admit_count_i < 4'd8)
  `THR_ASSERT(skip_room_kept, s3_q.skip |-> skip_push_ready)
  `THR_ASSERT(failed_is_idle, s3_q.write && s3_q.ctx.failed |-> s3_q.ctx.next == s3_q.ctx.unacked)
  `THR_ASSERT(waiting_on_wheel, s3_q.write && s3_q.ctx.skip_wait |-> s3_q.ctx.on_wheel)
  `THR_ASSERT_HANDSHAKE(skip_handshake, skip_valid_o, skip_ready_i, skip_o)
  `THR_ASSERT(unacked_behind_next, s3_q.write |-> s3_q.ctx.next - s3_q.ctx.unacked < 16'h8000)
  `THR_ASSERT(read_lists_no_later_tick, shadow_before_known |-> !tick_before(s3_q.op.close.tick,
                                                                             shadow_before_tick))
  `THR_ASSERT(read_lists_every_earlier_tick, shadow_after_known |-> tick_before(s3_q.op.close.tick,
                                                                                shadow_after_tick))
  // verilator lint_on SYNCASYNCNET

endmodule
