`include "thr_assert.svh"

module thr_rx_ctx
  import thr_pkg::*;
  import thr_rx_pkg::*;
#(
    parameter  int unsigned STREAM_DEPTH = 8,
    localparam int unsigned StreamCountW = $clog2(STREAM_DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  init_done_i,
    output logic                  init_done_o,
    // verilator lint_off UNUSEDSIGNAL
    // the shared settings carry every unit's fields
    input  thr_cfg_t              cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [TICK_W-1:0] cur_tick_i,
    input  logic     [TICK_W-1:0] rel_tick_i,
    input  thr_pair_t [NUM_ENDPOINTS-1:0] pair_i,
    input  logic      [NUM_ENDPOINTS-1:0] restarting_i,

    // data packet headers
    input  logic                              data_valid_i,
    output logic                              data_ready_o,
    input  thr_rx_op_t                        data_op_i,
    output logic                              stream_valid_o,
    output thr_rx_stream_t                    stream_o,
    input  logic           [StreamCountW-1:0] stream_count_i,
    input  logic                              stream_done_i,
    output logic                              unstreamed_o,
    input  logic                              drain_i,
    input  logic                              rob_low_i,

    // stream-skips from the control drain
    input  logic         skip_valid_i,
    output logic         skip_ready_o,
    input  thr_rx_skip_t skip_i,
    output logic         skip_flag_o,

    // restart of every context of one peer
    input  logic            restart_valid_i,
    input  logic [EP_W-1:0] restart_peer_i,
    output logic            restart_done_o,

    // requirement writes from the tick tracker
    input  logic                req_valid_i,
    output logic                req_ready_o,
    input  logic [RX_CTX_W-1:0] req_ctx_i,
    input  logic [   SEQ_W-1:0] req_seq_i,
    output logic                req_done_o,

    // reorder buffer admission
    output logic            adm_valid_o,
    input  logic            adm_ready_i,
    output thr_rob_adm_t    adm_o,
    input  logic            adm_rsp_valid_i,
    input  thr_adm_result_e adm_rsp_i,

    // transmit side
    output thr_pb_ack_t    [NUM_ENDPOINTS-1:0] pb_ack_o,
    input  logic                               carried_valid_i,
    input  logic           [         EP_W-1:0] carried_peer_i,
    input  logic           [  WIRE_CORE_W-1:0] carried_core_i,
    input  logic           [        SEQ_W-1:0] carried_seq_i,
    output logic                               ctrl_valid_o,
    input  logic                               ctrl_ready_i,
    output thr_ctrl_item_t                     ctrl_o,

    // closure summary
    output logic [NUM_ENDPOINTS-1:0] peer_blocked_o,
    output logic [       TICK_W-1:0] blocked_tick_o,

    // status
    output logic           drop_valid_o,
    input  logic           drop_ready_i,
    output thr_err_cause_e drop_cause_o,
    output logic           accepted_o,
    output logic           ecc_cor_o,
    output logic           ecc_unc_o,
    output logic           err_valid_o,
    output thr_err_rec_t   err_rec_o,
    input  thr_inject_t    inject_i,
    output logic           inject_done_o
);

  localparam int unsigned DropDepth = 8;
  localparam int unsigned CtrlDepth = 4;
  localparam int unsigned DropCountW = $clog2(DropDepth + 1);
  localparam int unsigned CtrlCountW = $clog2(CtrlDepth + 1);
  localparam int unsigned UnstreamedW = $clog2(STREAM_DEPTH + 2);

  // pipeline registers
  logic                            r2_valid;
  thr_rx_op_t                      r2_op;
  thr_rx_ctx_t                     r2_ctx;
  logic                            r2_stale;
  logic                            r2_forward;
  logic                            r3_valid_q;
  thr_rx_op_t                      r3_op_q;
  thr_rx_ctx_t                     r3_ctx_q;
  thr_rx_dec_e                     r3_dec_q;
  logic           [    DIST_W-1:0] r3_dist_q;
  logic                            r4_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  // the last stage needs only the kind, the context and the length
  thr_rx_op_t                      r4_op_q;
  // verilator lint_on UNUSEDSIGNAL
  thr_rx_dec_e                     r4_dec_q;
  thr_rx_ctx_t                     r4_ok_q;
  thr_rx_ctx_t                     r4_refused_q;
  logic                            r4_sack_q;
  logic                            r4_nak_q;
  logic                            r4_item_nak_q;
  logic                            r4_nak_stale_q;
  logic                            r4_count_reset_q;
  thr_ctrl_item_t                  r4_item_q;

  logic                            r0_stall;
  logic                            r2_stall;
  logic                            r3_stall;
  thr_rx_ctx_t                     s4_word;
  logic                            s4_accepted;
  logic                            s4_refused;
  logic                            s4_data;
  logic                            s4_build;
  logic                            s4_skip;
  logic                            s4_skipped;
  logic                            s4_restart;
  logic                            s4_item_push;
  logic                            s4_item_due;
  logic           [      EP_W-1:0] s4_peer;

  // issue
  logic           [DropCountW-1:0] drop_count;
  logic           [CtrlCountW-1:0] ctrl_count;
  logic                            due_valid;
  logic           [  RX_CTX_W-1:0] due_ctx;
  logic                            due_likely;
  logic                            recheck_valid;
  logic           [  RX_CTX_W-1:0] recheck_ctx;
  logic                            recheck_likely;
  logic                            rnr_valid;
  logic                            skip_log_q;
  logic                            restart_issue;
  logic           [  RX_CTX_W-1:0] restart_ctx;
  logic                            build_busy;
  logic                            grant_data;
  logic                            grant_req;
  logic                            grant_build;
  logic                            grant_recheck;
  logic                            grant_skip;
  logic                            grant_restart;
  logic                            issue_valid;
  thr_rx_op_t                      issue_op;

  thr_rx_ctx_issue #(
      .STREAM_DEPTH(STREAM_DEPTH),
      .DROP_DEPTH  (DropDepth),
      .CTRL_DEPTH  (CtrlDepth)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i && !r0_stall),
      .data_valid_i   (data_valid_i),
      .data_op_i      (data_op_i),
      .stream_count_i (stream_count_i),
      .drop_count_i   (drop_count),
      .req_valid_i    (req_valid_i),
      .req_ctx_i      (req_ctx_i),
      .req_seq_i      (req_seq_i),
      .due_valid_i     (due_valid),
      .due_ctx_i       (due_ctx),
      .due_likely_i    (due_likely),
      .recheck_valid_i (recheck_valid),
      .recheck_ctx_i   (recheck_ctx),
      .recheck_likely_i(recheck_likely),
      .skip_valid_i   (skip_valid_i),
      .skip_i         (skip_i),
      .skip_log_i     (skip_log_q),
      .restart_issue_i(restart_issue),
      .restart_ctx_i  (restart_ctx),
      .ctrl_count_i   (ctrl_count),
      .rnr_valid_i    (rnr_valid),
      .grant_data_o   (grant_data),
      .grant_req_o    (grant_req),
      .grant_build_o  (grant_build),
      .grant_recheck_o(grant_recheck),
      .grant_skip_o   (grant_skip),
      .grant_restart_o(grant_restart),
      .issue_valid_o  (issue_valid),
      .issue_op_o     (issue_op),
      .data_out_i     (s4_data),
      .build_out_i    (s4_build || s4_skip),
      .skip_out_i     (s4_skip),
      .build_busy_o   (build_busy)
  );

  thr_rx_ctx_restart u_restart (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (restart_valid_i),
      .peer_i     (restart_peer_i),
      .issue_o    (restart_issue),
      .ctx_o      (restart_ctx),
      .grant_i    (grant_restart),
      .write_i    (s4_restart),
      .write_ctx_i(r4_op_q.ctx),
      .done_o     (restart_done_o)
  );

  assign data_ready_o = grant_data;
  assign req_ready_o = grant_req;
  assign skip_ready_o = grant_skip;

  // issue register, RAM read and read return
  logic                ram_cor;
  logic                s1_lost;
  logic [RX_CTX_W-1:0] ram_err_addr;

  thr_rx_ctx_read u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (init_done_o),
      .pair_i       (pair_i),
      .issue_valid_i(issue_valid),
      .issue_op_i   (issue_op),
      .issue_stall_o(r0_stall),
      .r2_stall_i   (r2_stall),
      .r2_valid_o   (r2_valid),
      .r2_op_o      (r2_op),
      .r2_ctx_o     (r2_ctx),
      .r2_stale_o   (r2_stale),
      .r2_forward_o (r2_forward),
      .write_valid_i(r4_valid_q),
      .write_ctx_i  (r4_op_q.ctx),
      .write_word_i (s4_word),
      .ecc_cor_o    (ram_cor),
      .ecc_unc_o    (s1_lost),
      .ecc_addr_o   (ram_err_addr),
      .inject_i     (inject_i),
      .inject_done_o(inject_done_o)
  );

  // stage 2: duplicate, window and epoch filter, with the word being written this cycle forwarded
  thr_rx_ctx_t              s2_ctx;
  thr_rx_dec_e              s2_dec;
  logic        [DIST_W-1:0] s2_dist;

  // While the closure waits only for the streamer, data stays here, where it is not yet counted.
  assign r2_stall = r2_valid && (r3_stall || (r3_valid_q && r3_op_q.ctx == r2_op.ctx) ||
      (drain_i && r2_op.kind == OP_DATA));

  thr_rx_ctx_filter u_filter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (r2_valid),
      .op_i          (r2_op),
      .stale_i       (r2_stale),
      .held_i        (r2_ctx),
      .forward_i     (r2_forward),
      .refused_i     (s4_refused),
      .ok_word_i     (r4_ok_q),
      .refused_word_i(r4_refused_q),
      .write_word_i  (s4_word),
      .ctx_o         (s2_ctx),
      .dec_o         (s2_dec),
      .dist_o        (s2_dist)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r3_valid_q <= 1'b0;
      r3_op_q <= '0;
      r3_ctx_q <= '0;
      r3_dec_q <= DEC_PASS;
      r3_dist_q <= '0;
    end else if (!r3_stall) begin
      r3_valid_q <= r2_valid && !r2_stall;
      r3_op_q <= r2_op;
      r3_ctx_q <= s2_ctx;
      r3_dec_q <= s2_dec;
      r3_dist_q <= s2_dist;
    end
  end

  // stage 3: admission request and both possible outcomes
  logic           [NAK_TIME_W-1:0] now_q;
  thr_rx_ctx_t                     s3_ok;
  thr_rx_ctx_t                     s3_refused;
  logic                            s3_sack;
  logic                            s3_nak;
  logic                            s3_item_nak;
  logic                            s3_nak_stale;
  thr_ctrl_item_t                  s3_item;
  logic                            s3_sack_due;
  logic                            s3_nak_due;
  logic                            s3_count_reset;

  assign r3_stall = r3_valid_q && r3_dec_q == DEC_CAND && !adm_ready_i;
  assign adm_valid_o = r3_valid_q && r3_dec_q == DEC_CAND;
  assign adm_o.peer = r3_op_q.ctx[RX_CTX_W-1:CORE_W];
  assign adm_o.nevents = r3_op_q.nevents;
  assign adm_o.emit_tick = r3_op_q.emit_tick;
  assign adm_o.ahead_min = r3_op_q.ahead_min;
  assign adm_o.ahead_max = r3_op_q.ahead_max;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  thr_rx_ctx_update u_update (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .now_i        (now_q),
      .valid_i      (r3_valid_q),
      .op_i         (r3_op_q),
      .ctx_i        (r3_ctx_q),
      .dec_i        (r3_dec_q),
      .dist_i       (r3_dist_q),
      .sack_due_i   (s3_sack_due),
      .nak_due_i    (s3_nak_due),
      .count_reset_i(s3_count_reset),
      .ok_o         (s3_ok),
      .refused_o    (s3_refused),
      .sack_o       (s3_sack),
      .nak_o        (s3_nak),
      .item_nak_o   (s3_item_nak),
      .nak_stale_o  (s3_nak_stale),
      .item_o       (s3_item)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r4_valid_q <= 1'b0;
      r4_op_q <= '0;
      r4_dec_q <= DEC_PASS;
      r4_ok_q <= '0;
      r4_refused_q <= '0;
      r4_sack_q <= 1'b0;
      r4_nak_q <= 1'b0;
      r4_item_nak_q <= 1'b0;
      r4_nak_stale_q <= 1'b0;
      r4_count_reset_q <= 1'b0;
      r4_item_q <= '0;
    end else begin
      r4_valid_q <= r3_valid_q && !r3_stall;
      r4_op_q <= r3_op_q;
      r4_dec_q <= r3_dec_q;
      r4_ok_q <= s3_ok;
      r4_refused_q <= s3_refused;
      r4_sack_q <= s3_sack;
      r4_nak_q <= s3_nak;
      r4_item_nak_q <= s3_item_nak;
      r4_nak_stale_q <= s3_nak_stale;
      r4_count_reset_q <= s3_count_reset;
      r4_item_q <= s3_item;
    end
  end

  // stage 4: admission answer, write back
  logic           accepted_q;
  logic           s4_sack_due;
  logic           s4_nak_due;
  logic           s4_drop;
  thr_err_cause_e s4_cause;

  assign s4_data = r4_valid_q && r4_op_q.kind == OP_DATA;
  assign s4_build = r4_valid_q && r4_op_q.kind == OP_BUILD;
  assign s4_skip = r4_valid_q && r4_op_q.kind == OP_SKIP;
  assign s4_skipped = s4_skip && r4_dec_q == DEC_SKIP;
  assign s4_restart = r4_valid_q && r4_op_q.kind == OP_RESTART;
  assign s4_accepted = s4_data && r4_dec_q == DEC_CAND && adm_rsp_i == ADM_OK;
  assign s4_refused = s4_data && r4_dec_q == DEC_CAND && adm_rsp_i != ADM_OK;
  assign s4_word = s4_refused ? r4_refused_q : r4_ok_q;
  assign s4_peer = r4_op_q.ctx[RX_CTX_W-1:CORE_W];
  assign s4_item_due = r4_item_nak_q ? s4_nak_due : s4_sack_due;
  assign s4_item_push = (s4_build && s4_item_due && !r4_ok_q.lost) || s4_skip;

  always_comb begin
    s4_drop  = s4_data && r4_dec_q != DEC_CAND;
    s4_cause = ERR_NONE;
    unique case (r4_dec_q)
      DEC_EPOCH: s4_cause = ERR_EPOCH;
      DEC_WINDOW: s4_cause = ERR_OUT_WINDOW;
      DEC_DUP: s4_cause = ERR_DUPLICATE;
      default: s4_cause = ERR_ROB_FULL;
    endcase
    if (s4_refused) s4_drop = 1'b1;
  end

  assign stream_valid_o   = s4_data;
  assign stream_o.accept  = s4_accepted;
  assign stream_o.nflits  = r4_op_q.nflits;
  assign stream_o.nevents = r4_op_q.nevents;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= 1'b0;
    end else begin
      accepted_q <= s4_accepted;
    end
  end

  assign accepted_o = accepted_q;
  assign req_done_o = r4_valid_q && r4_op_q.kind == OP_REQ;

  // due, age and blocked bits
  logic                covered_valid;
  logic [RX_CTX_W-1:0] covered_ctx;
  logic sack_set;
  logic age_set;
  logic nak_set;
  logic sack_clear;
  logic nak_clear;
  logic count_clear;

  assign sack_set = s4_data && (r4_dec_q == DEC_DUP || (s4_accepted && r4_sack_q));
  assign age_set = s4_accepted && !r4_sack_q;
  assign nak_set = s4_accepted && r4_nak_q;
  assign sack_clear = s4_build && (s4_item_due && !r4_item_nak_q || r4_ok_q.lost) ||
      s4_skipped || s4_restart;
  assign nak_clear = s4_build && (s4_item_due && r4_item_nak_q || r4_nak_stale_q ||
      r4_ok_q.lost) || s4_skipped || s4_restart;
  assign count_clear = s4_accepted && r4_count_reset_q || s4_restart;

  thr_rx_ctx_bits u_bits (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .rel_tick_i        (rel_tick_i),
      .due_valid_o       (due_valid),
      .due_ctx_o         (due_ctx),
      .due_likely_o      (due_likely),
      .due_take_i        (grant_build),
      .build_done_i      (s4_build),
      .recheck_valid_o   (recheck_valid),
      .recheck_ctx_o     (recheck_ctx),
      .recheck_likely_o  (recheck_likely),
      .recheck_take_i    (grant_recheck),
      .look_ctx_i        (r3_op_q.ctx),
      .look_sack_due_o   (s3_sack_due),
      .look_nak_due_o    (s3_nak_due),
      .look_count_reset_o(s3_count_reset),
      .write_sack_due_o  (s4_sack_due),
      .write_nak_due_o   (s4_nak_due),
      .write_valid_i     (r4_valid_q),
      .write_ctx_i       (r4_op_q.ctx),
      .write_word_i      (s4_word),
      .sack_set_i        (sack_set),
      .age_set_i         (age_set),
      .nak_set_i         (nak_set),
      .sack_clear_i      (sack_clear),
      .nak_clear_i       (nak_clear),
      .count_clear_i     (count_clear),
      .covered_valid_i   (covered_valid),
      .covered_ctx_i     (covered_ctx),
      .peer_blocked_o    (peer_blocked_o),
      .blocked_tick_o    (blocked_tick_o)
  );

  // packets that may be accepted and still have events to hand over
  // A candidate is counted as it enters S3, two cycles before its blocked bit can change, so
  // the closure never sees its new state without the count.
  logic [UnstreamedW-1:0] unstreamed_q;
  logic                   cand_enter;

  assign cand_enter = r2_valid && !r2_stall && s2_dec == DEC_CAND;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unstreamed_q <= '0;
    end else begin
      unstreamed_q <= unstreamed_q + UnstreamedW'(cand_enter) - UnstreamedW'(s4_refused) -
          UnstreamedW'(stream_done_i);
    end
  end

  assign unstreamed_o = unstreamed_q != '0;

  // dropped packets wait here for the shared drop report
  logic [$bits(thr_err_cause_e)-1:0] drop_cause_bits;

  assign drop_cause_o = thr_err_cause_e'(drop_cause_bits);

  thr_fifo #(
      .WIDTH($bits(thr_err_cause_e)),
      .DEPTH(DropDepth)
  ) u_drop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(s4_drop),
      // issue is held back while the drops in flight could fill it
      // verilator lint_off PINCONNECTEMPTY
      .push_ready_o(),
      // verilator lint_on PINCONNECTEMPTY
      .push_data_i (s4_cause),
      .pop_valid_o (drop_valid_o),
      .pop_ready_i (drop_ready_i),
      .pop_data_o  (drop_cause_bits),
      .count_o     (drop_count)
  );

  // control items: acknowledgments, stream-skip answers and receiver-not-ready
  thr_rx_ctrl_queue #(
      .DEPTH(CtrlDepth)
  ) u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .rel_tick_i  (rel_tick_i),
      .pair_i      (pair_i),
      .restarting_i(restarting_i),
      .build_busy_i(build_busy),
      .build_out_i (s4_build || s4_skip),
      .item_push_i (s4_item_push),
      .item_i      (r4_item_q),
      .count_o     (ctrl_count),
      .rnr_set_i   (s4_refused || (s4_data && rob_low_i)),
      .rnr_peer_i  (s4_peer),
      .rnr_valid_o (rnr_valid),
      .ctrl_valid_o(ctrl_valid_o),
      .ctrl_ready_i(ctrl_ready_i),
      .ctrl_o      (ctrl_o)
  );

  // piggybacked acknowledgments
  thr_rx_offer_ev_e offer_kind;

  always_comb begin
    if (s4_restart) offer_kind = OFFER_RESTART;
    else if (s4_skipped) offer_kind = OFFER_SKIP;
    else offer_kind = OFFER_ACCEPT;
  end

  thr_rx_pb_offer u_offer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .event_valid_i  (s4_accepted || s4_skipped || s4_restart),
      .event_kind_i   (offer_kind),
      .event_ctx_i    (r4_op_q.ctx),
      .event_seq_i    (s4_word.expected),
      .event_clean_i  (s4_word.received == '0),
      .stage_valid_i  (r4_valid_q),
      .stage_ctx_i    (r4_op_q.ctx),
      .before_valid_i (r3_valid_q),
      .before_ctx_i   (r3_op_q.ctx),
      .carried_valid_i(carried_valid_i),
      .carried_peer_i (carried_peer_i),
      .carried_core_i (carried_core_i),
      .carried_seq_i  (carried_seq_i),
      .pb_ack_o       (pb_ack_o),
      .covered_valid_o(covered_valid),
      .covered_ctx_o  (covered_ctx)
  );

  // uncorrectable context words and applied stream-skips are logged
  // A stream-skip record waits while an ECC record goes first, and no other stream-skip is
  // issued until it has gone.
  logic [RX_CTX_W-1:0] skip_log_ctx_q;
  logic                skip_flag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_log_q <= 1'b0;
      skip_log_ctx_q <= '0;
      skip_flag_q <= 1'b0;
    end else begin
      if (!s1_lost) skip_log_q <= 1'b0;
      if (s4_skipped) begin
        skip_log_q <= 1'b1;
        skip_log_ctx_q <= r4_op_q.ctx;
      end
      skip_flag_q <= s1_lost || s4_skipped;
    end
  end

  assign skip_flag_o = skip_flag_q;
  assign ecc_cor_o = ram_cor;
  assign ecc_unc_o = s1_lost;
  assign err_valid_o = s1_lost || skip_log_q;
  assign err_rec_o.cause = s1_lost ? ERR_CTX_ECC : ERR_STREAM_SKIP;
  assign err_rec_o.id = LOG_ID_W'(s1_lost ? ram_err_addr : skip_log_ctx_q);
  assign err_rec_o.tick = cur_tick_i;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(adm_handshake, adm_valid_o, adm_ready_i, adm_o)
  `THR_ASSERT(adm_answer_timing, adm_rsp_valid_i == (r4_valid_q && r4_dec_q == DEC_CAND))
  `THR_ASSERT(events_after_ok,
              stream_valid_o && stream_o.accept |-> adm_rsp_valid_i && adm_rsp_i == ADM_OK)
  `THR_ASSERT(drop_fifo_room, s4_drop |-> drop_count < DropCountW'(DropDepth))
  `THR_ASSERT(skip_log_kept, !(s4_skipped && skip_log_q))
  `THR_ASSERT(no_same_context_behind,
              r2_valid && !r2_stall && r3_valid_q |-> r3_op_q.ctx != r2_op.ctx)
  `THR_ASSERT(unstreamed_bound, unstreamed_q <= UnstreamedW'(STREAM_DEPTH + 1))
  `THR_ASSERT(unstreamed_no_underflow,
              unstreamed_q == '0 |-> !s4_refused && !stream_done_i && !s4_accepted)
  `THR_ASSERT(answer_counted, r4_valid_q && r4_dec_q == DEC_CAND |-> unstreamed_q != '0)
  `THR_ASSERT(stream_room, stream_valid_o |-> stream_count_i < StreamCountW'(STREAM_DEPTH))
  `THR_COVER(same_context_back_to_back, r2_valid && r3_valid_q && r3_op_q.ctx == r2_op.ctx)
  `THR_COVER(refused_head, s4_refused && r4_refused_q.refused_valid)
  `THR_COVER(skip_applied, s4_skipped)
  `THR_COVER(skip_not_applied, s4_skip && !s4_skipped)
  `THR_COVER(context_lost, s1_lost)
  // verilator lint_on SYNCASYNCNET

endmodule
