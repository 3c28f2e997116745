`include "thr_assert.svh"

module thr_rx
  import thr_pkg::*;
  import thr_rx_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  init_done_i,
    output logic                  init_done_o,
    input  thr_cfg_t              cfg_i,
    input  logic     [TICK_W-1:0] cur_tick_i,
    input  thr_pair_t [NUM_ENDPOINTS-1:0] pair_i,
    input  logic      [NUM_ENDPOINTS-1:0] restarting_i,
    // verilator lint_off UNUSEDSIGNAL
    // the tick is read through rel_tick_i
    input  logic                  tick_seen_i,
    // verilator lint_on UNUSEDSIGNAL

    // link receive
    input  logic              link_rx_valid_i,
    input  logic              link_rx_vc_i,
    input  logic              link_rx_last_i,
    input  logic [FLIT_W-1:0] link_rx_flit_i,
    output logic [NUM_VC-1:0] link_rx_credit_o,

    // acknowledgments for the send contexts
    output logic        ack_valid_o,
    input  logic        ack_ready_i,
    output thr_ack_in_t ack_o,

    // peer requests for the send side and the resync handshake
    output logic        rnr_valid_o,
    output thr_rnr_in_t rnr_o,
    output logic        rs_rx_valid_o,
    output thr_rs_msg_t rs_rx_o,

    // restart of one peer
    input  logic            restart_valid_i,
    output logic            restart_ready_o,
    input  logic [EP_W-1:0] restart_peer_i,
    output logic            restart_done_o,

    // state offered to the transmit side
    output thr_pb_ack_t    [NUM_ENDPOINTS-1:0] pb_ack_o,
    input  logic                               ack_carried_valid_i,
    input  logic           [         EP_W-1:0] ack_carried_peer_i,
    input  logic           [  WIRE_CORE_W-1:0] ack_carried_core_i,
    input  logic           [        SEQ_W-1:0] ack_carried_seq_i,
    output logic                               ctrl_valid_o,
    input  logic                               ctrl_ready_i,
    output thr_ctrl_item_t                     ctrl_o,
    output thr_tick_opt_t  [NUM_ENDPOINTS-1:0] tc_newest_o,
    output logic           [NUM_ENDPOINTS-1:0] tc_ack_due_o,
    input  logic           [NUM_ENDPOINTS-1:0] tc_ack_clear_i,
    output logic                               tc_acked_valid_o,
    output logic           [         EP_W-1:0] tc_acked_ep_o,
    output logic           [       TICK_W-1:0] tc_acked_tick_o,

    // reorder buffer
    output logic                         adm_valid_o,
    input  logic                         adm_ready_i,
    output thr_rob_adm_t                 adm_o,
    input  logic                         adm_rsp_valid_i,
    input  thr_adm_result_e              adm_rsp_i,
    output logic            [       1:0] ev_valid_o,
    input  logic            [       1:0] ev_ready_i,
    output thr_event_t      [       1:0] ev_o,
    input  logic                         rob_low_i,
    input  logic            [TICK_W-1:0] rel_tick_i,
    output thr_tick_opt_t                closed_o,
    output logic                         closed_error_o,
    output logic                         skip_flag_o,

    // status
    output logic           pkt_rcvd_o,
    output logic           flit_rcvd_o,
    output logic           rx_drop_valid_o,
    output thr_err_cause_e rx_drop_cause_o,
    output logic           rx_accepted_o,
    output logic           sack_rcvd_o,
    output logic           nak_rcvd_o,
    output logic           tclose_rcvd_o,
    output logic           rnr_rcvd_o,
    output logic           skip_rcvd_o,
    output logic           peer_fail_o,
    output logic           rx_peer_failed_o,
    output logic           ecc_cor_o,
    output logic           ecc_unc_o,
    output logic           parser_err_valid_o,
    output thr_err_rec_t   parser_err_rec_o,
    output logic           rx_err_valid_o,
    output thr_err_rec_t   rx_err_rec_o,
    input  thr_inject_t    inject_i,
    output logic           inject_done_o
);

  localparam int unsigned StreamDepth = 8;
  localparam int unsigned Vc0PtrW = $clog2(VC0_CREDITS);
  localparam int unsigned Vc0FreeW = $clog2(MAX_PAYLOAD_FLITS + 2);
  localparam int unsigned StreamCountW = $clog2(StreamDepth + 1);

  // parser
  logic                          data_good;
  logic           [ AHEAD_W-1:0] data_ahead_min;
  logic           [ AHEAD_W-1:0] data_ahead_max;
  logic           [   Vc0PtrW:0] data_commit_ptr;
  logic           [ Vc0PtrW-1:0] data_rd_addr_a;
  logic           [  FLIT_W-1:0] data_rd_data_a;
  logic           [ Vc0PtrW-1:0] data_rd_addr_b;
  logic           [  FLIT_W-1:0] data_rd_data_b;
  logic           [Vc0FreeW-1:0] data_free;
  logic                          ctrl_ack_valid;
  logic                          ctrl_ack_ready;
  thr_ack_in_t                   ctrl_ack;
  logic           [ EPOCH_W-1:0] ctrl_ack_epoch;
  logic                          tc_hdr_valid;
  thr_rx_tc_hdr_t                tc_hdr;
  logic                          tc_row_valid;
  thr_rx_tc_row_t                tc_row;
  logic                          tc_lock_valid;
  logic           [    EP_W-1:0] tc_lock_peer;
  logic                          parser_drop_valid;
  thr_err_cause_e                parser_drop_cause;
  logic                          epoch_drop_valid;
  logic                          epoch_drop_ready;
  logic                          skip_valid;
  logic                          skip_ready;
  thr_rx_skip_t                  skip;

  thr_rx_parser u_parser (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_i),
      .cfg_i            (cfg_i),
      .cur_tick_i       (cur_tick_i),
      .pair_i           (pair_i),
      .link_rx_valid_i  (link_rx_valid_i),
      .link_rx_vc_i     (link_rx_vc_i),
      .link_rx_last_i   (link_rx_last_i),
      .link_rx_flit_i   (link_rx_flit_i),
      .link_rx_credit_o (link_rx_credit_o),
      .data_good_o      (data_good),
      .data_ahead_min_o (data_ahead_min),
      .data_ahead_max_o (data_ahead_max),
      .data_commit_ptr_o(data_commit_ptr),
      .data_rd_addr_a_i (data_rd_addr_a),
      .data_rd_data_a_o (data_rd_data_a),
      .data_rd_addr_b_i (data_rd_addr_b),
      .data_rd_data_b_o (data_rd_data_b),
      .data_free_i      (data_free),
      .ack_valid_o      (ctrl_ack_valid),
      .ack_ready_i      (ctrl_ack_ready),
      .ack_o            (ctrl_ack),
      .ack_epoch_o      (ctrl_ack_epoch),
      .rnr_valid_o      (rnr_valid_o),
      .rnr_o            (rnr_o),
      .rs_rx_valid_o    (rs_rx_valid_o),
      .rs_rx_o          (rs_rx_o),
      .skip_valid_o     (skip_valid),
      .skip_ready_i     (skip_ready),
      .skip_o           (skip),
      .tc_hdr_valid_o   (tc_hdr_valid),
      .tc_hdr_o         (tc_hdr),
      .tc_row_valid_o   (tc_row_valid),
      .tc_row_o         (tc_row),
      .tc_lock_valid_i  (tc_lock_valid),
      .tc_lock_peer_i   (tc_lock_peer),
      .tc_acked_valid_o (tc_acked_valid_o),
      .tc_acked_ep_o    (tc_acked_ep_o),
      .tc_acked_tick_o  (tc_acked_tick_o),
      .pkt_rcvd_o       (pkt_rcvd_o),
      .flit_rcvd_o      (flit_rcvd_o),
      .drop_valid_o     (parser_drop_valid),
      .drop_cause_o     (parser_drop_cause),
      .err_rec_o        (parser_err_rec_o),
      .sack_rcvd_o      (sack_rcvd_o),
      .nak_rcvd_o       (nak_rcvd_o),
      .tclose_rcvd_o    (tclose_rcvd_o),
      .rnr_rcvd_o       (rnr_rcvd_o),
      .skip_rcvd_o      (skip_rcvd_o),
      .epoch_drop_valid_o(epoch_drop_valid),
      .epoch_drop_ready_i(epoch_drop_ready)
  );

  assign parser_err_valid_o = parser_drop_valid;

  // restart of one peer, taken by the contexts and the tracker together
  logic            restart_start;
  logic            restart_busy_q;
  logic            ctx_restart_done;
  logic            ctx_restart_seen_q;
  logic            tracker_restart_done;
  logic            tracker_restart_seen_q;
  logic            restart_both;

  assign restart_ready_o = !restart_busy_q;
  assign restart_start = restart_valid_i && restart_ready_o;
  assign restart_both = (ctx_restart_done || ctx_restart_seen_q) &&
      (tracker_restart_done || tracker_restart_seen_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_busy_q <= 1'b0;
      ctx_restart_seen_q <= 1'b0;
      tracker_restart_seen_q <= 1'b0;
    end else begin
      if (restart_start) restart_busy_q <= 1'b1;
      if (ctx_restart_done) ctx_restart_seen_q <= 1'b1;
      if (tracker_restart_done) tracker_restart_seen_q <= 1'b1;
      if (restart_both) begin
        restart_busy_q <= 1'b0;
        ctx_restart_seen_q <= 1'b0;
        tracker_restart_seen_q <= 1'b0;
      end
    end
  end

  assign restart_done_o = restart_both;

  // data front end and event streamer
  logic                              data_op_valid;
  logic                              data_op_ready;
  thr_rx_op_t                        data_op;
  logic                              stream_valid;
  thr_rx_stream_t                    stream;
  logic           [StreamCountW-1:0] stream_count;
  logic                              stream_done;
  logic                              pb_valid;
  logic                              pb_ready;
  thr_ack_in_t                       pb;

  thr_rx_data #(
      .STREAM_DEPTH(StreamDepth)
  ) u_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pair_i         (pair_i),
      .restart_valid_i(restart_start),
      .restart_peer_i (restart_peer_i),
      .good_i        (data_good),
      .ahead_min_i   (data_ahead_min),
      .ahead_max_i   (data_ahead_max),
      .commit_ptr_i  (data_commit_ptr),
      .rd_addr_a_o   (data_rd_addr_a),
      .rd_data_a_i   (data_rd_data_a),
      .rd_addr_b_o   (data_rd_addr_b),
      .rd_data_b_i   (data_rd_data_b),
      .free_o        (data_free),
      .op_valid_o    (data_op_valid),
      .op_ready_i    (data_op_ready),
      .op_o          (data_op),
      .stream_valid_i(stream_valid),
      .stream_i      (stream),
      .stream_count_o(stream_count),
      .stream_done_o (stream_done),
      .pb_valid_o    (pb_valid),
      .pb_ready_i    (pb_ready),
      .pb_o          (pb),
      .ev_valid_o    (ev_valid_o),
      .ev_ready_i    (ev_ready_i),
      .ev_o          (ev_o)
  );

  // receive contexts
  logic                               ctx_init_done;
  logic                               req_valid;
  logic                               req_ready;
  logic           [     RX_CTX_W-1:0] req_ctx;
  logic           [        SEQ_W-1:0] req_seq;
  logic                               req_done;
  logic           [NUM_ENDPOINTS-1:0] peer_blocked;
  logic           [       TICK_W-1:0] blocked_tick;
  logic                               unstreamed;
  logic                               drain;
  logic                               ctx_drop_valid;
  logic                               ctx_drop_ready;
  thr_err_cause_e                     ctx_drop_cause;
  logic                               ctx_ecc_cor;
  logic                               ctx_inject_done;
  logic                               ctx_ecc_unc;
  logic                               ctx_err_valid;
  thr_err_rec_t                       ctx_err_rec;

  thr_rx_ctx #(
      .STREAM_DEPTH(StreamDepth)
  ) u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .init_done_o    (ctx_init_done),
      .cfg_i          (cfg_i),
      .cur_tick_i     (cur_tick_i),
      .rel_tick_i     (rel_tick_i),
      .pair_i         (pair_i),
      .restarting_i   (restarting_i),
      .skip_valid_i   (skip_valid),
      .skip_ready_o   (skip_ready),
      .skip_i         (skip),
      .skip_flag_o    (skip_flag_o),
      .restart_valid_i(restart_start),
      .restart_peer_i (restart_peer_i),
      .restart_done_o (ctx_restart_done),
      .data_valid_i   (data_op_valid),
      .data_ready_o   (data_op_ready),
      .data_op_i      (data_op),
      .stream_valid_o (stream_valid),
      .stream_o       (stream),
      .stream_count_i (stream_count),
      .stream_done_i  (stream_done),
      .unstreamed_o   (unstreamed),
      .drain_i        (drain),
      .rob_low_i      (rob_low_i),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_ctx_i      (req_ctx),
      .req_seq_i      (req_seq),
      .req_done_o     (req_done),
      .adm_valid_o    (adm_valid_o),
      .adm_ready_i    (adm_ready_i),
      .adm_o          (adm_o),
      .adm_rsp_valid_i(adm_rsp_valid_i),
      .adm_rsp_i      (adm_rsp_i),
      .pb_ack_o       (pb_ack_o),
      .carried_valid_i(ack_carried_valid_i),
      .carried_peer_i (ack_carried_peer_i),
      .carried_core_i (ack_carried_core_i),
      .carried_seq_i  (ack_carried_seq_i),
      .ctrl_valid_o   (ctrl_valid_o),
      .ctrl_ready_i   (ctrl_ready_i),
      .ctrl_o         (ctrl_o),
      .peer_blocked_o (peer_blocked),
      .blocked_tick_o (blocked_tick),
      .drop_valid_o   (ctx_drop_valid),
      .drop_ready_i   (ctx_drop_ready),
      .drop_cause_o   (ctx_drop_cause),
      .accepted_o     (rx_accepted_o),
      .ecc_cor_o      (ctx_ecc_cor),
      .ecc_unc_o      (ctx_ecc_unc),
      .err_valid_o    (ctx_err_valid),
      .err_rec_o      (ctx_err_rec),
      .inject_i       (inject_i),
      .inject_done_o  (ctx_inject_done)
  );

  // tick tracker, receiving side
  logic                             tracker_init_done;
  logic                             tracker_ecc_cor;
  logic                             tracker_ecc_unc;
  logic                             tracker_inject_done;
  logic                             tracker_err_valid;
  logic                             tracker_err_ready;
  thr_err_rec_t                     tracker_err_rec;
  logic         [NUM_ENDPOINTS-1:0] peer_failed;
  logic         [NUM_ENDPOINTS-1:0] pair_up;

  always_comb begin
    for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
      pair_up[peer] = pair_i[peer].up;
    end
  end

  thr_tick_tracker u_tracker (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (tracker_init_done),
      .cfg_i          (cfg_i),
      .cur_tick_i     (cur_tick_i),
      .tc_hdr_valid_i (tc_hdr_valid),
      .tc_hdr_i       (tc_hdr),
      .tc_row_valid_i (tc_row_valid),
      .tc_row_i       (tc_row),
      .tc_lock_valid_o(tc_lock_valid),
      .tc_lock_peer_o (tc_lock_peer),
      .pair_up_i      (pair_up),
      .req_valid_o    (req_valid),
      .req_ready_i    (req_ready),
      .req_ctx_o      (req_ctx),
      .req_seq_o      (req_seq),
      .req_done_i     (req_done),
      .peer_blocked_i (peer_blocked),
      .blocked_tick_i (blocked_tick),
      .unstreamed_i   (unstreamed),
      .drain_o        (drain),
      .closed_o       (closed_o),
      .closed_error_o (closed_error_o),
      .peer_failed_o  (peer_failed),
      .peer_fail_o    (peer_fail_o),
      .restart_valid_i(restart_start),
      .restart_peer_i (restart_peer_i),
      .restart_done_o (tracker_restart_done),
      .tc_newest_o    (tc_newest_o),
      .tc_ack_due_o   (tc_ack_due_o),
      .tc_ack_clear_i (tc_ack_clear_i),
      .ecc_cor_o      (tracker_ecc_cor),
      .ecc_unc_o      (tracker_ecc_unc),
      .err_valid_o    (tracker_err_valid),
      .err_ready_i    (tracker_err_ready),
      .err_rec_o      (tracker_err_rec),
      .inject_i       (inject_i),
      .inject_done_o  (tracker_inject_done)
  );

  assign init_done_o   = ctx_init_done && tracker_init_done;
  assign inject_done_o = ctx_inject_done || tracker_inject_done;

  // packets admitted from a failed peer, the answer comes the cycle after the request is taken
  logic            adm_taken_q;
  logic [EP_W-1:0] adm_peer_q;
  logic            peer_failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_taken_q <= 1'b0;
      adm_peer_q <= '0;
      peer_failed_q <= 1'b0;
    end else begin
      adm_taken_q <= adm_valid_o && adm_ready_i;
      if (adm_valid_o && adm_ready_i) adm_peer_q <= adm_o.peer;
      peer_failed_q <= adm_rsp_valid_i && adm_rsp_i == ADM_OK && peer_failed[adm_peer_q];
    end
  end

  assign rx_peer_failed_o = peer_failed_q;

  // acknowledgments to the send contexts, the two sources take turns and a choice holds
  // until it is taken
  // A SACK, NAK or SKIP_ACK whose pair epoch has changed while it waited in the register is
  // dropped unless it is already offered. The comparison is registered, because ack_valid_o
  // reaches the send side and its ready comes back within the cycle. A new entry was checked
  // as it was taken, so it starts as not stale.
  logic ack_turn_q;
  logic ack_hold_q;
  logic ack_hold_pb_q;
  logic ack_pick_pb;
  logic ctrl_ack_stale_q;
  logic ctrl_ack_drop;
  logic ctrl_ack_live;

  assign ctrl_ack_drop = ctrl_ack_valid && ctrl_ack_stale_q && !(ack_hold_q && !ack_hold_pb_q);
  assign ctrl_ack_live = ctrl_ack_valid && !ctrl_ack_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_ack_stale_q <= 1'b0;
    end else if (ctrl_ack_ready) begin
      ctrl_ack_stale_q <= 1'b0;
    end else begin
      ctrl_ack_stale_q <= ctrl_ack_valid &&
          ctrl_ack_epoch != pair_i[ctrl_ack.stream[EP_W-1:0]].epoch;
    end
  end

  assign ack_pick_pb = ack_hold_q ? ack_hold_pb_q : pb_valid && (!ctrl_ack_live || ack_turn_q);
  assign ack_valid_o = ctrl_ack_live || pb_valid;
  assign ack_o = ack_pick_pb ? pb : ctrl_ack;
  assign pb_ready = ack_pick_pb && ack_ready_i;
  assign ctrl_ack_ready = !ack_pick_pb && ack_ready_i || ctrl_ack_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_turn_q <= 1'b0;
      ack_hold_q <= 1'b0;
      ack_hold_pb_q <= 1'b0;
    end else begin
      ack_hold_q <= ack_valid_o && !ack_ready_i;
      ack_hold_pb_q <= ack_pick_pb;
      if (ack_valid_o && ack_ready_i) begin
        ack_turn_q <= !ack_pick_pb;
      end
    end
  end

  // drop reports, the parser's verdict cannot wait
  assign rx_drop_valid_o = parser_drop_valid || epoch_drop_valid || ctx_drop_valid;
  always_comb begin
    if (parser_drop_valid) rx_drop_cause_o = parser_drop_cause;
    else if (epoch_drop_valid) rx_drop_cause_o = ERR_EPOCH;
    else rx_drop_cause_o = ctx_drop_cause;
  end
  assign epoch_drop_ready = !parser_drop_valid;
  assign ctx_drop_ready   = !parser_drop_valid && !epoch_drop_valid;

  // ecc events from both RAMs, a second one in the same cycle waits a cycle, and the reports
  // leave through registers
  // tracker records wait while the contexts report
  logic         cor_held_q;
  logic         unc_held_q;
  logic         ecc_cor_q;
  logic         ecc_unc_q;
  logic         err_valid_q;
  thr_err_rec_t err_rec_q;

  assign tracker_err_ready = !ctx_err_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cor_held_q  <= 1'b0;
      unc_held_q  <= 1'b0;
      ecc_cor_q   <= 1'b0;
      ecc_unc_q   <= 1'b0;
      err_valid_q <= 1'b0;
      err_rec_q   <= '0;
    end else begin
      cor_held_q  <= 32'(ctx_ecc_cor) + 32'(tracker_ecc_cor) + 32'(cor_held_q) > 32'd1;
      unc_held_q  <= 32'(ctx_ecc_unc) + 32'(tracker_ecc_unc) + 32'(unc_held_q) > 32'd1;
      ecc_cor_q   <= ctx_ecc_cor || tracker_ecc_cor || cor_held_q;
      ecc_unc_q   <= ctx_ecc_unc || tracker_ecc_unc || unc_held_q;
      err_valid_q <= ctx_err_valid || tracker_err_valid;
      err_rec_q   <= ctx_err_valid ? ctx_err_rec : tracker_err_rec;
    end
  end

  assign ecc_cor_o = ecc_cor_q;
  assign ecc_unc_o = ecc_unc_q;
  assign rx_err_valid_o = err_valid_q;
  assign rx_err_rec_o = err_rec_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(ack_handshake, ack_valid_o, ack_ready_i, ack_o)
  `THR_ASSERT_HANDSHAKE(ctrl_handshake, ctrl_valid_o, ctrl_ready_i, ctrl_o)
  `THR_ASSERT(no_credit_before_init, !init_done_i |-> link_rx_credit_o == '0)
  `THR_ASSERT(ev_lane_order, ev_valid_o[1] |-> ev_valid_o[0])
  `THR_ASSERT(no_close_with_events_out, ev_valid_o[0] |-> !closed_o.valid)
  `THR_ASSERT(no_close_at_acceptance, adm_rsp_valid_i && adm_rsp_i == ADM_OK |-> !closed_o.valid)
  `THR_ASSERT(admission_answer_follows, adm_rsp_valid_i |-> adm_taken_q)
  `THR_ASSERT(restart_done_when_busy, restart_done_o |-> restart_busy_q)
  // verilator lint_on SYNCASYNCNET

endmodule
