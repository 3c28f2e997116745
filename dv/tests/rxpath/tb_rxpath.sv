`include "thr_assert.svh"
`include "common/thr_ecc.svh"

module tb_rxpath
  import thr_pkg::*;
#(
  localparam int unsigned TcCodeW = `THR_ECC_CODE_W(FLIT_W)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // settings
  input  logic                          enable_i,
  input  logic [WIRE_EP_W-1:0]          local_ep_i,
  input  logic [EPOCH_W-1:0]            epoch_i,
  input  logic [RESET_ID_W-1:0]         reset_id_i,
  input  logic [NUM_CORES-1:0]          core_enable_i,
  input  logic [NUM_ENDPOINTS-1:0]      sub_mask_i,
  input  logic [NUM_ENDPOINTS-1:0]      peer_mask_i,
  input  logic [15:0]                   base_timeout_i,
  input  logic [3:0]                    ack_count_i,
  input  logic [7:0]                    ack_age_i,
  input  logic [15:0]                   nak_holdoff_i,
  input  logic [15:0]                   tc_resend_i,
  input  logic [23:0]                   tick_timeout_i,
  input  logic [FREE_W-1:0]             rnr_threshold_i,
  input  logic [PAUSE_W-1:0]            rnr_pause_i,
  input  logic [FREE_W-1:0]             rob_reserve_i,

  // the init sweep of the units outside this bench
  input  logic                          others_init_done_i,
  output logic                          link_down_o,

  // tick as the ingress unit keeps it
  input  logic [TICK_W-1:0]             cur_tick_i,
  input  logic                          tick_seen_i,

  // router port
  input  logic                          link_rx_valid_i,
  input  logic                          link_rx_vc_i,
  input  logic                          link_rx_last_i,
  input  logic [FLIT_W-1:0]             link_rx_flit_i,
  output logic [NUM_VC-1:0]             link_rx_credit_o,
  output logic [CREDIT_W:0]             vc0_balance_o,
  output logic [CREDIT_W:0]             vc1_balance_o,

  // acknowledgments for the send contexts
  output logic                          ack_valid_o,
  input  logic                          ack_ready_i,
  output logic [1:0]                    ack_kind_o,
  output logic [STREAM_W-1:0]           ack_stream_o,
  output logic [SEQ_W-1:0]              ack_seq_o,
  output logic [WINDOW-1:0]             ack_bitmap_o,

  // state offered to the transmit side
  output thr_pb_ack_t [NUM_ENDPOINTS-1:0]   pb_ack_o,
  output logic                          ctrl_valid_o,
  input  logic                          ctrl_ready_i,
  output logic [3:0]                    ctrl_type_o,
  output logic [EP_W-1:0]               ctrl_peer_o,
  output logic [CORE_W-1:0]             ctrl_core_o,
  output logic [SEQ_W-1:0]              ctrl_seq_o,
  output logic [WINDOW-1:0]             ctrl_bitmap_o,
  output logic [PAUSE_W-1:0]            ctrl_pause_o,
  output thr_tick_opt_t [NUM_ENDPOINTS-1:0] tc_newest_o,
  output logic [NUM_ENDPOINTS-1:0]      tc_ack_due_o,
  input  logic [NUM_ENDPOINTS-1:0]      tc_ack_clear_i,
  output logic                          tc_acked_valid_o,
  output logic [EP_W-1:0]               tc_acked_ep_o,
  output logic [TICK_W-1:0]             tc_acked_tick_o,

  // delivery stream, taken and counted here while walk_i is high
  input  logic                          walk_i,
  output logic [31:0]                   walk_events_o,
  output logic                          m_axis_tvalid_o,
  input  logic                          m_axis_tready_i,
  output logic [FLIT_W-1:0]             m_axis_tdata_o,
  output logic [FLIT_BYTES-1:0]         m_axis_tkeep_o,
  output logic                          m_axis_tlast_o,
  output logic [TICK_W:0]               m_axis_tuser_o,

  // status
  output logic                          closed_valid_o,
  output logic [TICK_W-1:0]             closed_tick_o,
  output logic [TICK_W-1:0]             rel_tick_o,
  output logic                          rob_low_o,
  output logic [FREE_W-1:0]             rob_free_o,
  output logic                          rx_drop_valid_o,
  output logic [4:0]                    rx_drop_cause_o,
  output logic                          rx_accepted_o,
  output logic                          sack_rcvd_o,
  output logic                          nak_rcvd_o,
  output logic                          tclose_rcvd_o,
  output logic                          rnr_rcvd_o,
  output logic                          peer_fail_o,
  output logic                          parser_err_valid_o,
  output logic [4:0]                    parser_err_cause_o,
  output logic [LOG_ID_W-1:0]           parser_err_id_o,
  output logic                          rx_err_valid_o,
  output logic [4:0]                    rx_err_cause_o,
  output logic [LOG_ID_W-1:0]           rx_err_id_o,
  output logic [TICK_W-1:0]             rx_err_tick_o,
  output logic                          rx_peer_failed_o,
  output logic                          closed_error_o,

  // pair restart, and the flip mask of the tick-close records
  input  logic                          restart_valid_i,
  input  logic [EP_W-1:0]               restart_peer_i,
  input  logic                          tc_inj_enable_i,
  input  logic [TcCodeW-1:0]            tc_inj_mask_i,
  output logic [1:0]                    delivered_o,
  output logic                          late_event_o,
  output logic                          tick_released_o,
  output logic                          tick_error_o,
  output logic                          ecc_o,
  output logic                          activity_o
);

  // settings
  thr_cfg_t cfg;

  always_comb begin
    cfg               = '0;
    cfg.enable        = enable_i;
    cfg.local_ep      = local_ep_i;
    cfg.epoch         = epoch_i;
    cfg.reset_id      = reset_id_i;
    cfg.core_enable   = core_enable_i;
    cfg.sub_mask      = sub_mask_i;
    cfg.peer_mask     = peer_mask_i;
    cfg.base_timeout  = base_timeout_i;
    cfg.ack_count     = ack_count_i;
    cfg.ack_age       = ack_age_i;
    cfg.nak_holdoff   = nak_holdoff_i;
    cfg.tc_resend     = tc_resend_i;
    cfg.tick_timeout  = tick_timeout_i;
    cfg.rnr_threshold = rnr_threshold_i;
    cfg.rnr_pause     = rnr_pause_i;
    cfg.rob_reserve   = rob_reserve_i;
  end

  // init sweep, registered as the top level does
  logic rx_init_done;
  logic reorder_init_done;
  logic init_done;
  logic init_done_q;

  assign init_done = rx_init_done && reorder_init_done && others_init_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  assign link_down_o = !init_done_q;

  // receive side to reorder buffer
  thr_ack_in_t      ack;
  thr_ctrl_item_t   ctrl;
  logic             adm_valid;
  logic             adm_ready;
  thr_rob_adm_t     adm;
  logic             adm_rsp_valid;
  thr_adm_result_e  adm_rsp;
  logic [1:0]       rx_ev_valid;
  logic [1:0]       rx_ev_ready;
  thr_event_t [1:0] rx_ev;
  thr_tick_opt_t    closed;
  thr_err_rec_t     parser_err_rec;
  thr_err_rec_t     rx_err_rec;
  thr_err_cause_e   rx_drop_cause;
  thr_err_rec_t     rob_err_rec;
  logic             pkt_rcvd;
  logic             flit_rcvd;
  logic             rx_ecc_cor;
  logic             rx_ecc_unc;
  logic             rob_ecc_cor;
  logic             rob_ecc_unc;
  logic             rob_err_valid;
  logic             skip_flag;

  // every pair up at the configured epoch
  thr_pair_t [NUM_ENDPOINTS-1:0] pair;

  for (genvar ep = 0; ep < NUM_ENDPOINTS; ep++) begin : g_pair
    assign pair[ep].up = 1'b1;
    assign pair[ep].epoch = epoch_i;
  end

  thr_rx u_rx (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_i       (init_done_q),
    .init_done_o       (rx_init_done),
    .cfg_i             (cfg),
    .cur_tick_i        (cur_tick_i),
    .pair_i            (pair),
    .restarting_i      ('0),
    .tick_seen_i       (tick_seen_i),
    .link_rx_valid_i   (link_rx_valid_i),
    .link_rx_vc_i      (link_rx_vc_i),
    .link_rx_last_i    (link_rx_last_i),
    .link_rx_flit_i    (link_rx_flit_i),
    .link_rx_credit_o  (link_rx_credit_o),
    .ack_valid_o       (ack_valid_o),
    .ack_ready_i       (ack_ready_i),
    .ack_o             (ack),
    // verilator lint_off PINCONNECTEMPTY
    .rnr_valid_o       (),
    .rnr_o             (),
    .rs_rx_valid_o     (),
    .rs_rx_o           (),
    .restart_valid_i   (restart_valid_i),
    .restart_ready_o   (),
    .restart_peer_i    (restart_peer_i),
    .restart_done_o    (),
    // verilator lint_on PINCONNECTEMPTY
    .pb_ack_o          (pb_ack_o),
    // no transmit side, so no header carries an acknowledgment
    .ack_carried_valid_i(1'b0),
    .ack_carried_peer_i ('0),
    .ack_carried_core_i ('0),
    .ack_carried_seq_i  ('0),
    .ctrl_valid_o      (ctrl_valid_o),
    .ctrl_ready_i      (ctrl_ready_i),
    .ctrl_o            (ctrl),
    .tc_newest_o       (tc_newest_o),
    .tc_ack_due_o      (tc_ack_due_o),
    .tc_ack_clear_i    (tc_ack_clear_i),
    .tc_acked_valid_o  (tc_acked_valid_o),
    .tc_acked_ep_o     (tc_acked_ep_o),
    .tc_acked_tick_o   (tc_acked_tick_o),
    .adm_valid_o       (adm_valid),
    .adm_ready_i       (adm_ready),
    .adm_o             (adm),
    .adm_rsp_valid_i   (adm_rsp_valid),
    .adm_rsp_i         (adm_rsp),
    .ev_valid_o        (rx_ev_valid),
    .ev_ready_i        (rx_ev_ready),
    .ev_o              (rx_ev),
    .rob_low_i         (rob_low_o),
    .rel_tick_i        (rel_tick_o),
    .closed_o          (closed),
    .closed_error_o    (closed_error_o),
    .skip_flag_o       (skip_flag),
    .pkt_rcvd_o        (pkt_rcvd),
    .flit_rcvd_o       (flit_rcvd),
    .rx_drop_valid_o   (rx_drop_valid_o),
    .rx_drop_cause_o   (rx_drop_cause),
    .rx_accepted_o     (rx_accepted_o),
    .sack_rcvd_o       (sack_rcvd_o),
    .nak_rcvd_o        (nak_rcvd_o),
    .tclose_rcvd_o     (tclose_rcvd_o),
    .rnr_rcvd_o        (rnr_rcvd_o),
    // verilator lint_off PINCONNECTEMPTY
    .skip_rcvd_o       (),
    // verilator lint_on PINCONNECTEMPTY
    .peer_fail_o       (peer_fail_o),
    .rx_peer_failed_o  (rx_peer_failed_o),
    .ecc_cor_o         (rx_ecc_cor),
    .ecc_unc_o         (rx_ecc_unc),
    .parser_err_valid_o(parser_err_valid_o),
    .parser_err_rec_o  (parser_err_rec),
    .rx_err_valid_o    (rx_err_valid_o),
    .rx_err_rec_o      (rx_err_rec),
    .inject_i          ('0),
    // verilator lint_off PINCONNECTEMPTY
    .inject_done_o     ()
    // verilator lint_on PINCONNECTEMPTY
  );

  logic rob_tvalid;
  logic rob_tready;

  assign m_axis_tvalid_o = rob_tvalid && !walk_i;
  assign rob_tready      = m_axis_tready_i || walk_i;

  thr_reorder u_reorder (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_i    (init_done_q),
    .init_done_d_i  (init_done),
    .init_done_o    (reorder_init_done),
    .cfg_i          (cfg),
    .cur_tick_i     (cur_tick_i),
    .tick_seen_i    (tick_seen_i),
    .adm_valid_i    (adm_valid),
    .adm_ready_o    (adm_ready),
    .adm_i          (adm),
    .adm_rsp_valid_o(adm_rsp_valid),
    .adm_rsp_o      (adm_rsp),
    .ev_valid_i     (rx_ev_valid),
    .ev_ready_o     (rx_ev_ready),
    .ev_i           (rx_ev),
    .closed_i       (closed),
    .closed_error_i (closed_error_o),
    .skip_flag_i    (skip_flag),
    .rel_tick_o     (rel_tick_o),
    .rob_low_o      (rob_low_o),
    .rob_free_o     (rob_free_o),
    .m_axis_tvalid_o(rob_tvalid),
    .m_axis_tready_i(rob_tready),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tkeep_o (m_axis_tkeep_o),
    .m_axis_tlast_o (m_axis_tlast_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .delivered_o    (delivered_o),
    .late_event_o   (late_event_o),
    .tick_released_o(tick_released_o),
    .tick_error_o   (tick_error_o),
    .ecc_cor_o      (rob_ecc_cor),
    .ecc_unc_o      (rob_ecc_unc),
    .err_valid_o    (rob_err_valid),
    .err_rec_o      (rob_err_rec),
    .inject_i       ('0),
    // verilator lint_off PINCONNECTEMPTY
    .inject_done_o  ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // flattened for the testbench
  assign ack_kind_o         = ack.kind;
  assign ack_stream_o       = ack.stream;
  assign ack_seq_o          = ack.seq;
  assign ack_bitmap_o       = ack.bitmap;
  assign ctrl_type_o        = ctrl.ptype;
  assign ctrl_peer_o        = ctrl.peer;
  assign ctrl_core_o        = ctrl.core;
  assign ctrl_seq_o         = ctrl.seq;
  assign ctrl_bitmap_o      = ctrl.bitmap;
  assign ctrl_pause_o       = ctrl.pause;
  assign closed_valid_o     = closed.valid;
  assign closed_tick_o      = closed.tick;
  assign rx_drop_cause_o    = rx_drop_cause;
  assign parser_err_cause_o = parser_err_rec.cause;
  assign parser_err_id_o    = parser_err_rec.id;
  assign rx_err_cause_o     = rx_err_rec.cause;
  assign rx_err_id_o        = rx_err_rec.id;
  assign rx_err_tick_o      = rx_err_rec.tick;
  assign ecc_o              = rx_ecc_cor || rx_ecc_unc || rob_ecc_cor || rob_ecc_unc;

  // events taken while walking
  logic [31:0] walk_events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_events_q <= '0;
    end else if (walk_i && rob_tvalid) begin
      walk_events_q <= walk_events_q + 32'(m_axis_tkeep_o[0]) + 32'(m_axis_tkeep_o[8]);
    end
  end

  assign walk_events_o = walk_events_q;

  // router credit balance, forgotten in reset
  logic [CREDIT_W:0] vc0_balance_q;
  logic [CREDIT_W:0] vc1_balance_q;
  logic [CREDIT_W:0] vc0_balance_d;
  logic [CREDIT_W:0] vc1_balance_d;

  always_comb begin
    vc0_balance_d = vc0_balance_q + link_rx_credit_o[VC_DATA];
    vc1_balance_d = vc1_balance_q + link_rx_credit_o[VC_CTRL];
    if (link_rx_valid_i && link_rx_vc_i == VC_DATA) begin
      vc0_balance_d = vc0_balance_d - 1'b1;
    end
    if (link_rx_valid_i && link_rx_vc_i == VC_CTRL) begin
      vc1_balance_d = vc1_balance_d - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc0_balance_q <= '0;
      vc1_balance_q <= '0;
    end else begin
      vc0_balance_q <= vc0_balance_d;
      vc1_balance_q <= vc1_balance_d;
    end
  end

  assign vc0_balance_o = vc0_balance_q;
  assign vc1_balance_o = vc1_balance_q;

  // anything the monitor must look at this cycle
  thr_tick_opt_t [NUM_ENDPOINTS-1:0] tc_newest_q;
  logic [NUM_ENDPOINTS-1:0]          tc_ack_due_q;
  thr_pb_ack_t [NUM_ENDPOINTS-1:0]   pb_ack_q;
  logic [TICK_W-1:0]                 rel_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tc_newest_q  <= '0;
      tc_ack_due_q <= '0;
      pb_ack_q     <= '0;
      rel_tick_q   <= '0;
    end else begin
      tc_newest_q  <= tc_newest_o;
      tc_ack_due_q <= tc_ack_due_o;
      pb_ack_q     <= pb_ack_o;
      rel_tick_q   <= rel_tick_o;
    end
  end

  // first beat of a tick on offer
  logic first_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_beat_q <= 1'b1;
    end else if (rob_tvalid && rob_tready) begin
      first_beat_q <= m_axis_tlast_o;
    end
  end

  assign activity_o = ack_valid_o || ctrl_valid_o || tc_acked_valid_o || rx_drop_valid_o
                    || rx_accepted_o || late_event_o || tick_released_o || tick_error_o
                    || parser_err_valid_o || rx_err_valid_o || peer_fail_o || rx_peer_failed_o
                    || (m_axis_tvalid_o && first_beat_q)
                    || sack_rcvd_o || nak_rcvd_o || tclose_rcvd_o || rnr_rcvd_o || ecc_o
                    || closed.valid || (tc_newest_o != tc_newest_q) || (tc_ack_due_o != tc_ack_due_q)
                    || (pb_ack_o != pb_ack_q) || (rel_tick_o != rel_tick_q);

  // the router sends only against credits, and the block never advertises more than its buffers
  `THR_ASSERT(router_vc0_credit, link_rx_valid_i && link_rx_vc_i == VC_DATA |-> vc0_balance_q != '0)
  `THR_ASSERT(router_vc1_credit, link_rx_valid_i && link_rx_vc_i == VC_CTRL |-> vc1_balance_q != '0)
  `THR_ASSERT(vc0_advertised, vc0_balance_q <= VC0_CREDITS)
  `THR_ASSERT(vc1_advertised, vc1_balance_q <= VC1_CREDITS)
  `THR_ASSERT(no_credit_while_down, link_down_o |-> link_rx_credit_o == '0)
  `THR_ASSERT(no_beat_while_down, link_down_o |-> !rob_tvalid)
  `THR_ASSERT_HANDSHAKE(delivery, rob_tvalid, rob_tready,
                        {m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o})

  always @(tc_inj_enable_i or tc_inj_mask_i) begin
    if (tc_inj_enable_i) begin
      force u_rx.u_tracker.u_rows.flip_mask = tc_inj_mask_i;
    end else begin
      release u_rx.u_tracker.u_rows.flip_mask;
    end
  end

endmodule
