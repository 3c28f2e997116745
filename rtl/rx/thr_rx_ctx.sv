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
  localparam int unsigned CtrlDepth = 2;
  localparam int unsigned InflightW = 3;
  localparam int unsigned DropCountW = $clog2(DropDepth + 1);
  localparam int unsigned CtrlCountW = $clog2(CtrlDepth + 1);
  localparam int unsigned UnstreamedW = $clog2(STREAM_DEPTH + 2);

  typedef logic [NUM_RX_CTX-1:0] ctx_bits_t;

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

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic blocks_tick(input thr_rx_ctx_t ctx, input logic [TICK_W-1:0] tick);
    if (ctx.lost) return ctx.lost_wait;
    return seq_before(ctx.expected, ctx.required) &&
        !(ctx.refused_valid && tick_before(tick, ctx.refused_tick));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // status bitmaps, one bit per context
  ctx_bits_t                       sack_due_q;
  ctx_bits_t                       nak_due_q;
  ctx_bits_t                       age_new_q;
  ctx_bits_t                       age_old_q;
  ctx_bits_t                       blocked_q;
  ctx_bits_t                       guarded_q;
  ctx_bits_t                       recheck_q;

  // pipeline registers
  logic                            r0_valid_q;
  thr_rx_op_t                      r0_op_q;
  logic                            r1_valid_q;
  thr_rx_op_t                      r1_op_q;
  logic                            r1_held_q;
  thr_rx_ctx_t                     r1_hold_q;
  logic                            r2_valid_q;
  thr_rx_op_t                      r2_op_q;
  thr_rx_ctx_t                     r2_ctx_q;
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
  thr_ctrl_item_t                  r4_item_q;
  logic                            wb_valid_q;
  logic           [  RX_CTX_W-1:0] wb_ctx_q;
  thr_rx_ctx_t                     wb_word_q;

  logic                            r0_stall;
  logic                            r1_stall;
  logic                            r2_stall;
  logic                            r3_stall;
  thr_rx_ctx_t                     s4_word;
  logic                            s4_accepted;
  logic                            s4_refused;

  // arbitration
  logic           [ InflightW-1:0] data_inflight_q;
  logic                            build_busy_q;
  logic                            recheck_busy_q;
  logic           [           1:0] turn_q;
  logic           [DropCountW-1:0] drop_count;
  logic           [CtrlCountW-1:0] ctrl_count;
  logic                            due_valid;
  logic           [  RX_CTX_W-1:0] due_ctx;
  logic                            recheck_valid;
  logic           [  RX_CTX_W-1:0] recheck_ctx;
  logic                            data_ok;
  logic                            build_ok;
  logic                            rnr_valid;
  logic           [      EP_W-1:0] rnr_peer;
  logic                            rnr_push;
  logic                            recheck_ok;
  logic                            skip_ok;
  logic                            restart_ok;
  logic                            skip_log_q;
  logic                            restart_busy_q;
  logic                            restart_issue_q;
  logic           [      EP_W-1:0] restart_peer_q;
  logic           [    CORE_W-1:0] restart_core_q;
  logic                            issue;
  logic                            grant_data;
  logic                            grant_req;
  logic                            grant_build;
  logic                            grant_recheck;
  logic                            grant_skip;
  logic                            grant_restart;
  thr_rx_op_t                      issue_op;

  thr_rx_scan #(
      .ENTRIES(NUM_RX_CTX)
  ) u_due_scan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pending_i   (sack_due_q | nak_due_q),
      .cand_valid_o(due_valid),
      .cand_o      (due_ctx),
      .take_i      (grant_build)
  );

  thr_rx_scan #(
      .ENTRIES(NUM_RX_CTX)
  ) u_recheck_scan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pending_i   (recheck_q),
      .cand_valid_o(recheck_valid),
      .cand_o      (recheck_ctx),
      .take_i      (grant_recheck)
  );

  assign data_ok = data_valid_i &&
      {1'b0, data_inflight_q} + (InflightW + 1)'(stream_count_i) < (InflightW + 1)'(STREAM_DEPTH) &&
      {1'b0, data_inflight_q} + (InflightW + 1)'(drop_count) < (InflightW + 1)'(DropDepth);
  assign build_ok = due_valid && !build_busy_q && ctrl_count < CtrlCountW'(CtrlDepth) && !rnr_valid;
  assign recheck_ok = recheck_valid && !recheck_busy_q;
  assign skip_ok = skip_valid_i && !build_busy_q && ctrl_count < CtrlCountW'(CtrlDepth) &&
      !rnr_valid && !skip_log_q;
  assign restart_ok = restart_issue_q;
  assign issue = init_done_i && !r0_stall;

  // Data goes first, but a waiting user of another kind gets every other slot, because a burst
  // of one stream leaves only every other cycle free and would starve the control builder.
  logic other_ok;
  logic other_turn_q;

  assign other_ok = req_valid_i || build_ok || recheck_ok || skip_ok || restart_ok;

  // A restart takes every slot until its last context is issued. A stream-skip takes the place
  // of a build, since both push one control item.
  always_comb begin
    grant_data = 1'b0;
    grant_req = 1'b0;
    grant_build = 1'b0;
    grant_recheck = 1'b0;
    grant_skip = 1'b0;
    grant_restart = 1'b0;
    if (issue) begin
      if (restart_ok) begin
        grant_restart = 1'b1;
      end else if (data_ok && !(other_turn_q && other_ok)) begin
        grant_data = 1'b1;
      end else if (skip_ok) begin
        grant_skip = 1'b1;
      end else begin
        unique case (turn_q)
          2'd0: begin
            if (req_valid_i) grant_req = 1'b1;
            else if (build_ok) grant_build = 1'b1;
            else if (recheck_ok) grant_recheck = 1'b1;
          end
          2'd1: begin
            if (build_ok) grant_build = 1'b1;
            else if (recheck_ok) grant_recheck = 1'b1;
            else if (req_valid_i) grant_req = 1'b1;
          end
          default: begin
            if (recheck_ok) grant_recheck = 1'b1;
            else if (req_valid_i) grant_req = 1'b1;
            else if (build_ok) grant_build = 1'b1;
          end
        endcase
      end
    end
  end

  always_comb begin
    issue_op = '0;
    if (grant_data) begin
      issue_op = data_op_i;
    end else if (grant_req) begin
      issue_op.kind = OP_REQ;
      issue_op.ctx  = req_ctx_i;
      issue_op.seq  = req_seq_i;
    end else if (grant_build) begin
      issue_op.kind = OP_BUILD;
      issue_op.ctx  = due_ctx;
    end else if (grant_skip) begin
      issue_op.kind = OP_SKIP;
      issue_op.ctx  = {skip_i.peer, skip_i.core};
      issue_op.seq  = skip_i.seq;
    end else if (grant_restart) begin
      issue_op.kind = OP_RESTART;
      issue_op.ctx  = {restart_peer_q, restart_core_q};
    end else begin
      issue_op.kind = OP_EVAL;
      issue_op.ctx  = recheck_ctx;
    end
  end

  assign data_ready_o = grant_data;
  assign req_ready_o = grant_req;
  assign skip_ready_o = grant_skip;

  // issue register
  // The granted operation is registered before the read, because the read address fans out to
  // every macro of the array.
  assign r0_stall = r0_valid_q && r1_stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q <= 1'b0;
      r0_op_q <= '0;
    end else if (!r0_stall) begin
      r0_valid_q <= grant_data || grant_req || grant_build || grant_recheck || grant_skip ||
          grant_restart;
      r0_op_q <= issue_op;
    end
  end

  // stage 0: RAM read
  // The read repeats while the operation waits here, so the macro pins see only flops.
  thr_rx_ctx_t                ram_rd_data;
  logic                       ram_cor;
  logic                       ram_unc;
  logic        [RX_CTX_W-1:0] ram_err_addr;

  thr_ecc_ram #(
      .WORDS   (NUM_RX_CTX),
      .WIDTH   (CTX_WORD_W),
      .TWO_PORT(1)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(init_done_o),
      .rd_req_i   (r0_valid_q),
      .rd_addr_i  (r0_op_q.ctx),
      .rd_data_o  (ram_rd_data),
      .wr_req_i   (r4_valid_q),
      .wr_addr_i  (r4_op_q.ctx),
      .wr_data_i  (s4_word),
      .err_cor_o  (ram_cor),
      .err_unc_o  (ram_unc),
      .err_addr_o (ram_err_addr),
      .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_RX_CTX),
      .inj_two_i  (inject_i.two_bits),
      .inj_done_o (inject_done_o)
  );

  // stage 1: read returns, picks up writes the read missed
  // A waiting operation keeps its word in r1_hold_q, since the array is already reading for the
  // operation behind it.
  logic        s4_hits_r1;
  logic        wb_hits_r1;
  logic        s4_hits_r2;
  logic        ram_used;
  logic        s1_lost;
  thr_pair_t   s1_pair;
  logic        s1_stale;
  logic        r2_stale_q;
  thr_rx_ctx_t lost_word;
  thr_rx_ctx_t r1_word;
  thr_rx_ctx_t r2_load;

  assign s4_hits_r1 = r4_valid_q && r4_op_q.ctx == r1_op_q.ctx;
  assign wb_hits_r1 = wb_valid_q && wb_ctx_q == r1_op_q.ctx;
  assign s4_hits_r2 = r4_valid_q && r4_op_q.ctx == r2_op_q.ctx;
  assign r1_stall   = r1_valid_q && r2_valid_q && r2_stall;

  // An uncorrectable word is replaced by a lost context as it is read, and only a read that the
  // operation uses is counted, since a waiting operation reads its word again every cycle.
  assign ram_used = r1_valid_q && !r1_held_q && !wb_hits_r1 && !s4_hits_r1;
  assign s1_lost = ram_used && ram_unc;
  assign s1_pair = pair_i[r1_op_q.ctx[RX_CTX_W-1:CORE_W]];
  assign s1_stale = !s1_pair.up || r1_op_q.epoch != s1_pair.epoch;

  always_comb begin
    lost_word = '0;
    lost_word.lost = 1'b1;
  end

  always_comb begin
    if (r1_held_q) r1_word = r1_hold_q;
    else if (wb_hits_r1) r1_word = wb_word_q;
    else if (ram_unc) r1_word = lost_word;
    else r1_word = ram_rd_data;
  end

  assign r2_load = s4_hits_r1 ? s4_word : r1_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_op_q <= '0;
      r1_held_q <= 1'b0;
      r1_hold_q <= '0;
      r2_valid_q <= 1'b0;
      r2_op_q <= '0;
      r2_ctx_q <= '0;
      r2_stale_q <= 1'b0;
    end else begin
      r1_held_q <= r1_stall;
      if (r1_stall) r1_hold_q <= r2_load;
      if (!r1_stall) begin
        r1_valid_q <= r0_valid_q;
        r1_op_q <= r0_op_q;
      end
      if (r2_stall) begin
        if (s4_hits_r2) r2_ctx_q <= s4_word;
      end else begin
        r2_valid_q <= r1_valid_q;
        r2_op_q <= r1_op_q;
        r2_ctx_q <= r2_load;
        r2_stale_q <= s1_stale;
      end
    end
  end

  // stage 2: classify, with the word being written this cycle forwarded
  // The word is classified as held, as written if admitted and as written if refused, and the
  // admission answer picks one at the end, because it arrives late in the cycle.
  function automatic thr_rx_dec_e classify(
      input thr_rx_op_e kind, input logic [SEQ_W-1:0] seq, input logic stale,
      input logic [SEQ_W-1:0] expected, input logic [RECEIVED_W-1:0] received,
      input logic lost);
    logic        [ SEQ_W-1:0] distance;
    logic        [WINDOW-1:0] window;
    thr_rx_dec_e              dec;
    distance = seq - expected;
    window = {1'b0, received};
    dec = DEC_PASS;
    if (kind == OP_SKIP) begin
      if (lost || (distance != '0 && !distance[SEQ_W-1])) dec = DEC_SKIP;
    end else if (kind == OP_DATA) begin
      if (stale || lost) begin
        dec = DEC_EPOCH;
      end else if (distance == '0) begin
        dec = DEC_CAND;
      end else if (distance < SEQ_W'(WINDOW)) begin
        dec = window[DIST_W'(distance-1'b1)] ? DEC_DUP : DEC_CAND;
      end else if (distance[SEQ_W-1]) begin
        dec = DEC_DUP;
      end else begin
        dec = DEC_WINDOW;
      end
    end
    return dec;
  endfunction

  thr_rx_ctx_t              s2_ctx;
  thr_rx_dec_e              s2_dec;
  thr_rx_dec_e              held_dec;
  thr_rx_dec_e              ok_dec;
  thr_rx_dec_e              refused_dec;
  logic        [DIST_W-1:0] s2_dist;
  logic        [DIST_W-1:0] held_dist;
  logic        [DIST_W-1:0] ok_dist;
  logic        [DIST_W-1:0] refused_dist;

  // While the closure waits only for the streamer, data stays here, where it is not yet counted.
  assign r2_stall = r2_valid_q && (r3_stall || (r3_valid_q && r3_op_q.ctx == r2_op_q.ctx) ||
      (drain_i && r2_op_q.kind == OP_DATA));
  assign s2_ctx = s4_hits_r2 ? s4_word : r2_ctx_q;

  assign held_dec = classify(
      r2_op_q.kind, r2_op_q.seq, r2_stale_q, r2_ctx_q.expected, r2_ctx_q.received, r2_ctx_q.lost
  );
  assign ok_dec = classify(
      r2_op_q.kind, r2_op_q.seq, r2_stale_q, r4_ok_q.expected, r4_ok_q.received, r4_ok_q.lost
  );
  assign refused_dec = classify(
      r2_op_q.kind,
      r2_op_q.seq,
      r2_stale_q,
      r4_refused_q.expected,
      r4_refused_q.received,
      r4_refused_q.lost
  );
  assign held_dist = DIST_W'(r2_op_q.seq - r2_ctx_q.expected);
  assign ok_dist = DIST_W'(r2_op_q.seq - r4_ok_q.expected);
  assign refused_dist = DIST_W'(r2_op_q.seq - r4_refused_q.expected);

  always_comb begin
    if (!s4_hits_r2) begin
      s2_dec  = held_dec;
      s2_dist = held_dist;
    end else if (s4_refused) begin
      s2_dec  = refused_dec;
      s2_dist = refused_dist;
    end else begin
      s2_dec  = ok_dec;
      s2_dist = ok_dist;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r3_valid_q <= 1'b0;
      r3_op_q <= '0;
      r3_ctx_q <= '0;
      r3_dec_q <= DEC_PASS;
      r3_dist_q <= '0;
    end else if (!r3_stall) begin
      r3_valid_q <= r2_valid_q && !r2_stall;
      r3_op_q <= r2_op_q;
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
  logic           [    WINDOW-1:0] s3_window;
  logic           [      DIST_W:0] s3_advance;
  logic           [ ACK_COUNT_W:0] s3_count;
  logic                            s3_recent_nak;

  assign r3_stall = r3_valid_q && r3_dec_q == DEC_CAND && !adm_ready_i;
  assign adm_valid_o = r3_valid_q && r3_dec_q == DEC_CAND;
  assign adm_o.peer = r3_op_q.ctx[RX_CTX_W-1:CORE_W];
  assign adm_o.nevents = r3_op_q.nevents;
  assign adm_o.emit_tick = r3_op_q.emit_tick;
  assign adm_o.ahead_min = r3_op_q.ahead_min;
  assign adm_o.ahead_max = r3_op_q.ahead_max;

  assign s3_window = {r3_ctx_q.received, 1'b1};
  assign s3_advance = trailing_ones(s3_window);
  assign s3_count = {1'b0, r3_ctx_q.sack_count} + 1'b1;
  // a NAK made due for a gap that E has since left, with nothing received beyond the new E
  assign s3_nak_stale = nak_due_q[r3_op_q.ctx] && r3_ctx_q.received == '0;
  assign s3_recent_nak = r3_ctx_q.nak_valid && r3_ctx_q.nak_seq == r3_ctx_q.expected &&
      (now_q - r3_ctx_q.nak_time) < cfg_i.nak_holdoff;

  always_comb begin
    s3_ok = r3_ctx_q;
    s3_refused = r3_ctx_q;
    s3_sack = 1'b0;
    s3_nak = 1'b0;
    s3_item_nak = nak_due_q[r3_op_q.ctx] && r3_ctx_q.received != '0;
    s3_item = '0;
    s3_item.ptype = s3_item_nak ? PKT_NAK : PKT_SACK;
    s3_item.peer = r3_op_q.ctx[RX_CTX_W-1:CORE_W];
    s3_item.core = r3_op_q.ctx[CORE_W-1:0];
    s3_item.seq = r3_ctx_q.expected;
    s3_item.bitmap = s3_item_nak ?
        {1'b0, missing_below_top(r3_ctx_q.received)} : {1'b0, r3_ctx_q.received};
    unique case (r3_op_q.kind)
      OP_DATA: begin
        if (r3_dec_q == DEC_DUP) begin
          s3_sack = 1'b1;
        end else if (r3_dec_q == DEC_CAND) begin
          // accepted
          if (r3_dist_q == '0) begin
            s3_ok.expected = r3_ctx_q.expected + SEQ_W'(s3_advance);
            s3_ok.received = RECEIVED_W'({1'b0, s3_window} >> (s3_advance + 1'b1));
            s3_ok.refused_valid = 1'b0;
          end else begin
            s3_ok.received = r3_ctx_q.received | RECEIVED_W'(WINDOW'(1) << (r3_dist_q - 1'b1));
            if (!s3_recent_nak) begin
              s3_nak = 1'b1;
              s3_ok.nak_valid = 1'b1;
              s3_ok.nak_seq = r3_ctx_q.expected;
              s3_ok.nak_time = now_q;
            end
          end
          s3_ok.sack_count = s3_count[ACK_COUNT_W] ? '1 : s3_count[ACK_COUNT_W-1:0];
          s3_sack = s3_count >= {1'b0, cfg_i.ack_count};
          // refused
          if (r3_dist_q == '0) begin
            s3_refused.refused_valid = 1'b1;
            s3_refused.refused_tick  = r3_op_q.emit_tick;
          end
        end
      end
      OP_REQ: begin
        s3_ok.required = r3_op_q.seq;
        if (r3_ctx_q.lost) s3_ok.lost_wait = 1'b1;
      end
      OP_SKIP: begin
        s3_item.ptype  = PKT_SKIP_ACK;
        s3_item.seq    = r3_op_q.seq;
        s3_item.bitmap = '0;
        if (r3_dec_q == DEC_SKIP) begin
          s3_ok.expected = r3_op_q.seq;
          s3_ok.received = '0;
          s3_ok.refused_valid = 1'b0;
          s3_ok.sack_count = '0;
          s3_ok.nak_valid = 1'b0;
          s3_ok.lost = 1'b0;
          s3_ok.lost_wait = 1'b0;
        end
      end
      OP_RESTART: s3_ok = '0;
      OP_BUILD: begin
        // The due bit may be older than E. The holdoff is kept for the E that is sent.
        if (s3_item_nak) begin
          s3_ok.nak_valid = 1'b1;
          s3_ok.nak_seq   = r3_ctx_q.expected;
          s3_ok.nak_time  = now_q;
        end else if (sack_due_q[r3_op_q.ctx]) begin
          s3_ok.sack_count = '0;
        end
      end
      default: ;
    endcase
  end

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
      r4_item_q <= s3_item;
    end
  end

  // stage 4: admission answer, write back
  logic                      accepted_q;
  logic                      s4_data;
  logic                      s4_build;
  logic                      s4_skip;
  logic                      s4_skipped;
  logic                      s4_restart;
  logic                      s4_item_push;
  logic                      s4_item_due;
  logic                      s4_drop;
  thr_err_cause_e            s4_cause;
  logic           [EP_W-1:0] s4_peer;

  assign s4_data = r4_valid_q && r4_op_q.kind == OP_DATA;
  assign s4_build = r4_valid_q && r4_op_q.kind == OP_BUILD;
  assign s4_skip = r4_valid_q && r4_op_q.kind == OP_SKIP;
  assign s4_skipped = s4_skip && r4_dec_q == DEC_SKIP;
  assign s4_restart = r4_valid_q && r4_op_q.kind == OP_RESTART;
  assign s4_accepted = s4_data && r4_dec_q == DEC_CAND && adm_rsp_i == ADM_OK;
  assign s4_refused = s4_data && r4_dec_q == DEC_CAND && adm_rsp_i != ADM_OK;
  assign s4_word = s4_refused ? r4_refused_q : r4_ok_q;
  assign s4_peer = r4_op_q.ctx[RX_CTX_W-1:CORE_W];
  assign s4_item_due = r4_item_nak_q ? nak_due_q[r4_op_q.ctx] : sack_due_q[r4_op_q.ctx];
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_ctx_q   <= '0;
      wb_word_q  <= '0;
    end else begin
      wb_valid_q <= r4_valid_q;
      wb_ctx_q   <= r4_op_q.ctx;
      wb_word_q  <= s4_word;
    end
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

  // packets that may be accepted and still have events to hand over
  // A candidate is counted as it enters S3, two cycles before its blocked bit can change, so
  // the closure never sees its new state without the count.
  logic [UnstreamedW-1:0] unstreamed_q;
  logic                   cand_enter;

  assign cand_enter = r2_valid_q && !r2_stall && s2_dec == DEC_CAND;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unstreamed_q <= '0;
    end else begin
      unstreamed_q <= unstreamed_q + UnstreamedW'(cand_enter) - UnstreamedW'(s4_refused) -
          UnstreamedW'(stream_done_i);
    end
  end

  assign unstreamed_o = unstreamed_q != '0;

  // occupancy of the pipeline per user
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_inflight_q <= '0;
      build_busy_q <= 1'b0;
      recheck_busy_q <= 1'b0;
      turn_q <= '0;
      other_turn_q <= 1'b0;
    end else begin
      data_inflight_q <= data_inflight_q + InflightW'(grant_data) - InflightW'(s4_data);
      if (grant_build || grant_skip) build_busy_q <= 1'b1;
      else if (s4_build || s4_skip) build_busy_q <= 1'b0;
      if (grant_recheck) recheck_busy_q <= 1'b1;
      else if (r4_valid_q && r4_op_q.kind == OP_EVAL) recheck_busy_q <= 1'b0;
      if (grant_data) other_turn_q <= other_ok;
      else if (grant_req || grant_build || grant_recheck || grant_skip || grant_restart) begin
        other_turn_q <= 1'b0;
      end
      if (grant_req) turn_q <= 2'd1;
      else if (grant_build) turn_q <= 2'd2;
      else if (grant_recheck) turn_q <= 2'd0;
    end
  end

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

  // built control items, and receiver-not-ready items between builds
  thr_ctrl_item_t ctrl_push;

  assign rnr_push = rnr_valid && !build_busy_q && ctrl_count < CtrlCountW'(CtrlDepth);

  always_comb begin
    ctrl_push = r4_item_q;
    if (rnr_push) begin
      ctrl_push       = '0;
      ctrl_push.ptype = PKT_RNR;
      ctrl_push.peer  = rnr_peer;
      ctrl_push.pause = cfg_i.rnr_pause;
    end
  end

  thr_fifo #(
      .WIDTH($bits(thr_ctrl_item_t)),
      .DEPTH(CtrlDepth)
  ) u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(s4_item_push || rnr_push),
      // a build is issued only with room for its item, and an rnr item only with no build out
      // verilator lint_off PINCONNECTEMPTY
      .push_ready_o(),
      // verilator lint_on PINCONNECTEMPTY
      .push_data_i (ctrl_push),
      .pop_valid_o (ctrl_valid_o),
      .pop_ready_i (ctrl_ready_i),
      .pop_data_o  (ctrl_o),
      .count_o     (ctrl_count)
  );

  // piggyback state
  thr_pb_ack_t [NUM_ENDPOINTS-1:0] pb_ack_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pb_ack_q <= '0;
    end else begin
      if (s4_restart) begin
        pb_ack_q[s4_peer].valid <= 1'b0;
      end
      if (s4_accepted) begin
        pb_ack_q[s4_peer].valid <= 1'b1;
        pb_ack_q[s4_peer].core  <= WIRE_CORE_W'(r4_op_q.ctx[CORE_W-1:0]);
        pb_ack_q[s4_peer].seq   <= s4_word.expected;
      end
    end
  end

  assign pb_ack_o = pb_ack_q;

  // receiver-not-ready per peer
  // A hold is timed from the cycle the item leaves on ctrl_o, since it may wait in the queue.
  // Holds end in the order they began, so a queue of held peers with their stamps releases each
  // one exactly rnr_pause cycles after its item left. Every peer is in the queue at most once.
  logic [NUM_ENDPOINTS-1:0] rnr_due_q;
  logic [NUM_ENDPOINTS-1:0] rnr_hold_q;
  logic [      PAUSE_W-1:0] rnr_now_q;
  logic                     rnr_set;
  logic                     hold_valid;
  logic [         EP_W-1:0] hold_peer;
  logic [      PAUSE_W-1:0] hold_stamp;
  logic                     hold_end;
  logic                     rnr_sent;

  assign rnr_set  = s4_refused || (s4_data && rob_low_i);
  assign rnr_sent = ctrl_valid_o && ctrl_ready_i && ctrl_o.ptype == PKT_RNR;
  assign hold_end = hold_valid && rnr_now_q - hold_stamp >= cfg_i.rnr_pause;

  thr_rx_scan #(
      .ENTRIES(NUM_ENDPOINTS),
      .GROUP  (8)
  ) u_rnr_scan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .pending_i   (rnr_due_q & ~rnr_hold_q),
      .cand_valid_o(rnr_valid),
      .cand_o      (rnr_peer),
      .take_i      (rnr_push)
  );

  thr_fifo #(
      .WIDTH(EP_W + PAUSE_W),
      .DEPTH(NUM_ENDPOINTS)
  ) u_hold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rnr_sent),
      // a held peer is never pushed again
      // verilator lint_off PINCONNECTEMPTY
      .push_ready_o(),
      // verilator lint_on PINCONNECTEMPTY
      .push_data_i ({ctrl_o.peer, rnr_now_q}),
      .pop_valid_o (hold_valid),
      .pop_ready_i (hold_end),
      .pop_data_o  ({hold_peer, hold_stamp}),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rnr_due_q  <= '0;
      rnr_hold_q <= '0;
      rnr_now_q  <= '0;
    end else begin
      rnr_now_q <= rnr_now_q + 1'b1;
      if (hold_end) begin
        rnr_hold_q[hold_peer] <= 1'b0;
      end
      if (rnr_set) begin
        rnr_due_q[s4_peer] <= 1'b1;
      end
      if (rnr_push) begin
        rnr_due_q[rnr_peer]  <= 1'b0;
        rnr_hold_q[rnr_peer] <= 1'b1;
      end
    end
  end

  // acknowledgment aging in two phases
  logic [7:0] phase_count_q;
  logic       phase_end;

  assign phase_end = phase_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_count_q <= '0;
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (phase_end) begin
        phase_count_q <= (cfg_i.ack_age >> 1) == '0 ? '0 : (cfg_i.ack_age >> 1) - 1'b1;
      end else begin
        phase_count_q <= phase_count_q - 1'b1;
      end
    end
  end

  // bitmap updates
  logic      [TICK_W-1:0] tick_now_q;
  logic      [TICK_W-1:0] tick_now;
  logic      [TICK_W-1:0] tick_q;
  logic                   tick_changed;
  ctx_bits_t              s4_onehot;
  ctx_bits_t              sack_set;
  ctx_bits_t              sack_clear;
  ctx_bits_t              nak_set;
  ctx_bits_t              nak_clear;
  ctx_bits_t              age_set;
  ctx_bits_t              newly_guarded;
  logic                   s4_blocks;
  logic                   s4_guarded;

  // The tick under judgement is registered at the unit boundary, because the release tick
  // arrives late from the reorder buffer and fans out to every context bit. The tracker matches
  // the summary by the tick it carries, so the extra cycle only delays a release by one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_now_q <= '1;
    end else begin
      tick_now_q <= rel_tick_i - 1'b1;
    end
  end

  assign tick_now = tick_now_q;
  assign tick_changed = tick_now != tick_q;
  assign s4_onehot = r4_valid_q ? ctx_bits_t'(1) << r4_op_q.ctx : '0;
  assign sack_set = (s4_data && (r4_dec_q == DEC_DUP || (s4_accepted && r4_sack_q))) ?
      s4_onehot : '0;
  assign age_set = (s4_accepted && !r4_sack_q) ? s4_onehot : '0;
  assign nak_set = (s4_accepted && r4_nak_q) ? s4_onehot : '0;
  assign sack_clear = (s4_build && (s4_item_due && !r4_item_nak_q || r4_ok_q.lost) ||
      s4_skipped || s4_restart) ? s4_onehot : '0;
  assign nak_clear = (s4_build && (s4_item_due && r4_item_nak_q || r4_nak_stale_q ||
      r4_ok_q.lost) || s4_skipped || s4_restart) ? s4_onehot : '0;
  assign s4_blocks = blocks_tick(s4_word, tick_now);
  assign s4_guarded = !s4_word.lost && seq_before(s4_word.expected, s4_word.required) &&
      s4_word.refused_valid;
  assign newly_guarded = tick_changed ? guarded_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sack_due_q <= '0;
      nak_due_q <= '0;
      age_new_q <= '0;
      age_old_q <= '0;
      blocked_q <= '0;
      guarded_q <= '0;
      recheck_q <= '0;
      tick_q <= '1;
    end else begin
      sack_due_q <= (sack_due_q | sack_set | (phase_end ? age_old_q : '0)) & ~sack_clear;
      nak_due_q <= (nak_due_q | nak_set) & ~nak_clear;
      age_new_q <= ((phase_end ? '0 : age_new_q) | age_set) & ~sack_clear;
      age_old_q <= (phase_end ? age_new_q : age_old_q) & ~sack_clear;
      blocked_q <= ((blocked_q | newly_guarded) & ~s4_onehot) | (s4_blocks ? s4_onehot : '0);
      guarded_q <= (guarded_q & ~s4_onehot) | (s4_guarded ? s4_onehot : '0);
      recheck_q <= (recheck_q | newly_guarded) & ~s4_onehot;
      tick_q <= tick_now;
    end
  end

  // per-peer summary, one cycle behind the bitmap and carrying the tick it was judged for
  logic [NUM_ENDPOINTS-1:0] peer_blocked_q;
  logic [       TICK_W-1:0] blocked_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_blocked_q <= '1;
      blocked_tick_q <= '0;
    end else begin
      for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
        peer_blocked_q[peer] <= |blocked_q[peer*NUM_CORES+:NUM_CORES];
      end
      blocked_tick_q <= tick_q;
    end
  end

  assign peer_blocked_o = peer_blocked_q;
  assign blocked_tick_o = blocked_tick_q;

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
  assign ecc_cor_o = ram_used && ram_cor;
  assign ecc_unc_o = s1_lost;
  assign err_valid_o = s1_lost || skip_log_q;
  assign err_rec_o.cause = s1_lost ? ERR_CTX_ECC : ERR_STREAM_SKIP;
  assign err_rec_o.id = LOG_ID_W'(s1_lost ? ram_err_addr : skip_log_ctx_q);
  assign err_rec_o.tick = cur_tick_i;

  // restart of one peer, one context per issue slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_busy_q <= 1'b0;
      restart_issue_q <= 1'b0;
      restart_peer_q <= '0;
      restart_core_q <= '0;
    end else begin
      if (restart_valid_i) begin
        restart_busy_q <= 1'b1;
        restart_issue_q <= 1'b1;
        restart_peer_q <= restart_peer_i;
        restart_core_q <= '0;
      end else if (grant_restart) begin
        restart_core_q <= restart_core_q + 1'b1;
        if (restart_core_q == CORE_W'(NUM_CORES - 1)) restart_issue_q <= 1'b0;
      end
      if (restart_done_o) restart_busy_q <= 1'b0;
    end
  end

  assign restart_done_o = s4_restart && r4_op_q.ctx[CORE_W-1:0] == CORE_W'(NUM_CORES - 1);

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(adm_handshake, adm_valid_o, adm_ready_i, adm_o)
  `THR_ASSERT(adm_answer_timing, adm_rsp_valid_i == (r4_valid_q && r4_dec_q == DEC_CAND))
  `THR_ASSERT(events_after_ok,
              stream_valid_o && stream_o.accept |-> adm_rsp_valid_i && adm_rsp_i == ADM_OK)
  `THR_ASSERT(drop_fifo_room, s4_drop |-> drop_count < DropCountW'(DropDepth))
  `THR_ASSERT(ctrl_fifo_room, s4_build || s4_skip |-> ctrl_count < CtrlCountW'(CtrlDepth))
  `THR_ASSERT(one_ctrl_push, !(rnr_push && (s4_build || s4_skip)))
  `THR_ASSERT(restart_one_at_a_time, restart_valid_i |-> !restart_busy_q)
  `THR_ASSERT(skip_log_kept, !(s4_skipped && skip_log_q))
  `THR_ASSERT(rnr_not_held, rnr_push |-> !rnr_hold_q[rnr_peer])
  `THR_ASSERT(hold_queued, hold_end |-> rnr_hold_q[hold_peer])
  `THR_ASSERT(late_select_classifies, r2_valid_q |-> s2_dec == classify(
                                      r2_op_q.kind, r2_op_q.seq, r2_stale_q, s2_ctx.expected,
                                      s2_ctx.received, s2_ctx.lost))
  `THR_ASSERT(no_same_context_behind,
              r2_valid_q && !r2_stall && r3_valid_q |-> r3_op_q.ctx != r2_op_q.ctx)
  `THR_ASSERT(data_inflight_bound, data_inflight_q <= InflightW'(5))
  `THR_ASSERT(unstreamed_bound, unstreamed_q <= UnstreamedW'(STREAM_DEPTH + 1))
  `THR_ASSERT(unstreamed_no_underflow,
              unstreamed_q == '0 |-> !s4_refused && !stream_done_i && !s4_accepted)
  `THR_ASSERT(answer_counted, r4_valid_q && r4_dec_q == DEC_CAND |-> unstreamed_q != '0)
  `THR_ASSERT(stream_room, stream_valid_o |-> stream_count_i < StreamCountW'(STREAM_DEPTH))
  `THR_COVER(same_context_back_to_back, r2_valid_q && r3_valid_q && r3_op_q.ctx == r2_op_q.ctx)
  `THR_COVER(forward_from_write, r2_valid_q && s4_hits_r2)
  `THR_COVER(held_word_forwarded, r1_held_q && s4_hits_r1)
  `THR_COVER(issue_waits, r0_stall)
  `THR_COVER(refused_head, s4_refused && r4_refused_q.refused_valid)
  `THR_COVER(skip_applied, s4_skipped)
  `THR_COVER(skip_not_applied, s4_skip && !s4_skipped)
  `THR_COVER(context_lost, s1_lost)
  // verilator lint_on SYNCASYNCNET

  // A dropped packet leaves its context as it was.
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(
      dropped_context_unchanged,
      r3_valid_q && r3_op_q.kind inside {OP_DATA, OP_SKIP} && r3_dec_q inside {DEC_EPOCH, DEC_WINDOW, DEC_DUP, DEC_PASS} |-> s3_ok == r3_ctx_q)
  // verilator lint_on SYNCASYNCNET

endmodule
