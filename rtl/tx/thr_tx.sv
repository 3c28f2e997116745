`include "thr_assert.svh"

module thr_tx
  import thr_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          init_done_i,
    input thr_cfg_t                      cfg_i,
    input thr_pair_t [NUM_ENDPOINTS-1:0] pair_i,
    input logic      [NUM_ENDPOINTS-1:0] restarting_i,

    // transmit queues from the send side
    input  logic           newq_valid_i,
    output logic           newq_ready_o,
    input  thr_txq_entry_t newq_i,
    input  logic           retxq_valid_i,
    output logic           retxq_ready_o,
    input  thr_txq_entry_t retxq_i,

    // packet read
    output logic                       rd_req_valid_o,
    input  logic                       rd_req_ready_i,
    output logic          [SLOT_W-1:0] rd_req_slot_o,
    input  logic                       rd_info_valid_i,
    output logic                       rd_info_ready_o,
    input  thr_pkt_info_t              rd_info_i,
    input  logic                       rd_flit_valid_i,
    output logic                       rd_flit_ready_o,
    input  logic          [FLIT_W-1:0] rd_flit_i,

    // receive side state for control packets
    input  thr_pb_ack_t    [NUM_ENDPOINTS-1:0] pb_ack_i,
    input  logic                               ctrl_valid_i,
    output logic                               ctrl_ready_o,
    input  thr_ctrl_item_t                     ctrl_i,
    input  thr_tick_opt_t  [NUM_ENDPOINTS-1:0] tc_newest_i,
    input  logic           [NUM_ENDPOINTS-1:0] tc_ack_due_i,
    output logic           [NUM_ENDPOINTS-1:0] tc_ack_clear_o,
    input  logic                               tc_acked_valid_i,
    input  logic           [         EP_W-1:0] tc_acked_ep_i,
    input  logic           [       TICK_W-1:0] tc_acked_tick_i,

    // stream-skip requests from the send side
    input  logic          skip_valid_i,
    output logic          skip_ready_o,
    input  thr_skip_req_t skip_i,

    // resync messages
    input  logic        rs_tx_valid_i,
    output logic        rs_tx_ready_o,
    input  thr_rs_msg_t rs_tx_i,

    // tick-close sources in the send contexts
    input  logic                chg_valid_i,
    input  logic [STREAM_W-1:0] chg_stream_i,
    input  logic                mark_valid_i,
    input  logic [  TICK_W-1:0] mark_tick_i,
    output logic                seq_rd_valid_o,
    input  logic                seq_rd_ready_i,
    output logic [STREAM_W-1:0] seq_rd_stream_o,
    output logic [  TICK_W-1:0] seq_rd_tick_o,
    output logic                seq_rd_busy_o,
    input  logic                seq_rsp_valid_i,
    input  logic [   SEQ_W-1:0] seq_rsp_seq_i,

    // link transmit
    output logic              link_tx_valid_o,
    output logic              link_tx_vc_o,
    output logic              link_tx_last_o,
    output logic [FLIT_W-1:0] link_tx_flit_o,
    input  logic [NUM_VC-1:0] link_tx_credit_i,

    // status
    output logic [CREDIT_W:0] vc0_credits_o,
    output logic [CREDIT_W:0] vc1_credits_o,
    output logic              data_sent_o,
    output logic              retx_sent_o,
    output logic              ctrl_sent_o,
    output logic              flit_sent_o,
    output logic              sack_sent_o,
    output logic              nak_sent_o,
    output logic              tclose_sent_o,
    output logic              rnr_sent_o,
    output logic              skip_sent_o,

    // piggybacked acknowledgments that left on the link
    output logic                   ack_carried_valid_o,
    output logic [       EP_W-1:0] ack_carried_peer_o,
    output logic [WIRE_CORE_W-1:0] ack_carried_core_o,
    output logic [      SEQ_W-1:0] ack_carried_seq_o
);

  // scheduler and framer interface
  logic                              tag_valid;
  logic                              tag_retx;
  logic          [     NFLITS_W-1:0] tag_nflits;
  logic                              tag_pop;
  logic                              discard;
  logic                              drop;
  logic                              boundary;
  logic                              data_ready;
  logic                              data_retx;
  logic          [     NFLITS_W-1:0] data_nflits;
  logic                              grant_data;
  logic                              grant_ctrl;
  logic                              grant_tclose;
  logic                              flit_load;
  logic                              flit_vc;

  // control packets
  logic                              ctrl_hdr_valid;
  logic          [       FLIT_W-1:0] ctrl_hdr;
  logic                              tclose_valid;
  logic          [       FLIT_W-1:0] tclose_hdr;
  logic          [     NFLITS_W-1:0] tclose_nflits;
  logic          [       FLIT_W-1:0] tclose_flit;
  logic          [              1:0] tclose_index;
  logic                              tclose_done;
  logic          [NUM_ENDPOINTS-1:0] tclose_pending;
  logic          [         EP_W-1:0] tclose_dst;
  thr_tick_opt_t                     tclose_carried;

  // the other settings belong to other units
  logic                              unused_cfg;

  assign unused_cfg = ^cfg_i;

  thr_tx_sched u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .newq_valid_i   (newq_valid_i),
      .newq_ready_o   (newq_ready_o),
      .newq_i         (newq_i),
      .retxq_valid_i  (retxq_valid_i),
      .retxq_ready_o  (retxq_ready_o),
      .retxq_i        (retxq_i),
      .rd_req_valid_o (rd_req_valid_o),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_slot_o  (rd_req_slot_o),
      .tag_valid_o    (tag_valid),
      .tag_retx_o     (tag_retx),
      .tag_nflits_o   (tag_nflits),
      .tag_pop_i      (tag_pop),
      .discard_i      (discard),
      .drop_i         (drop),
      .boundary_i     (boundary),
      .data_ready_i   (data_ready),
      .data_retx_i    (data_retx),
      .data_nflits_i  (data_nflits),
      .ctrl_ready_i   (ctrl_hdr_valid),
      .tclose_ready_i (tclose_valid),
      .tclose_nflits_i(tclose_nflits),
      .grant_data_o   (grant_data),
      .grant_ctrl_o   (grant_ctrl),
      .grant_tclose_o (grant_tclose),
      .flit_load_i    (flit_load),
      .flit_vc_i      (flit_vc),
      .credit_i       (link_tx_credit_i),
      .vc0_credits_o  (vc0_credits_o),
      .vc1_credits_o  (vc1_credits_o)
  );

  thr_framer u_framer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .local_ep_i         (cfg_i.local_ep),
      .pair_i             (pair_i),
      .rd_info_valid_i    (rd_info_valid_i),
      .rd_info_ready_o    (rd_info_ready_o),
      .rd_info_i          (rd_info_i),
      .rd_flit_valid_i    (rd_flit_valid_i),
      .rd_flit_ready_o    (rd_flit_ready_o),
      .rd_flit_i          (rd_flit_i),
      .pb_ack_i           (pb_ack_i),
      .tag_valid_i        (tag_valid),
      .tag_retx_i         (tag_retx),
      .tag_nflits_i       (tag_nflits),
      .tag_pop_o          (tag_pop),
      .discard_o          (discard),
      .drop_o             (drop),
      .boundary_o         (boundary),
      .data_ready_o       (data_ready),
      .data_retx_o        (data_retx),
      .data_nflits_o      (data_nflits),
      .grant_data_i       (grant_data),
      .grant_ctrl_i       (grant_ctrl),
      .grant_tclose_i     (grant_tclose),
      .ctrl_hdr_i         (ctrl_hdr),
      .tclose_hdr_i       (tclose_hdr),
      .tclose_nflits_i    (tclose_nflits),
      .tclose_flit_i      (tclose_flit),
      .tclose_index_o     (tclose_index),
      .tclose_done_o      (tclose_done),
      .flit_load_o        (flit_load),
      .flit_vc_o          (flit_vc),
      .link_tx_valid_o    (link_tx_valid_o),
      .link_tx_vc_o       (link_tx_vc_o),
      .link_tx_last_o     (link_tx_last_o),
      .link_tx_flit_o     (link_tx_flit_o),
      .data_sent_o        (data_sent_o),
      .retx_sent_o        (retx_sent_o),
      .ctrl_sent_o        (ctrl_sent_o),
      .flit_sent_o        (flit_sent_o),
      .sack_sent_o        (sack_sent_o),
      .nak_sent_o         (nak_sent_o),
      .tclose_sent_o      (tclose_sent_o),
      .rnr_sent_o         (rnr_sent_o),
      .skip_sent_o        (skip_sent_o),
      .ack_carried_valid_o(ack_carried_valid_o),
      .ack_carried_peer_o (ack_carried_peer_o),
      .ack_carried_core_o (ack_carried_core_o),
      .ack_carried_seq_o  (ack_carried_seq_o)
  );

  thr_ctrl_gen u_ctrl_gen (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .local_ep_i      (cfg_i.local_ep),
      .pair_i          (pair_i),
      .restarting_i    (restarting_i),
      .ctrl_valid_i    (ctrl_valid_i),
      .ctrl_ready_o    (ctrl_ready_o),
      .ctrl_i          (ctrl_i),
      .tc_newest_i     (tc_newest_i),
      .tc_ack_due_i    (tc_ack_due_i),
      .tc_ack_clear_o  (tc_ack_clear_o),
      .skip_valid_i    (skip_valid_i),
      .skip_ready_o    (skip_ready_o),
      .skip_i          (skip_i),
      .rs_tx_valid_i   (rs_tx_valid_i),
      .rs_tx_ready_o   (rs_tx_ready_o),
      .rs_tx_i         (rs_tx_i),
      .tclose_pending_i(tclose_pending),
      .hdr_valid_o     (ctrl_hdr_valid),
      .hdr_o           (ctrl_hdr),
      .pop_i           (grant_ctrl),
      .tclose_start_i  (grant_tclose),
      .tclose_dst_i    (tclose_dst),
      .tclose_carried_i(tclose_carried)
  );

  thr_tclose_build u_tclose_build (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .local_ep_i      (cfg_i.local_ep),
      .pair_i          (pair_i),
      .restarting_i    (restarting_i),
      .sub_mask_i      (cfg_i.sub_mask),
      .resend_i        (cfg_i.tc_resend),
      .chg_valid_i     (chg_valid_i),
      .chg_stream_i    (chg_stream_i),
      .mark_valid_i    (mark_valid_i),
      .mark_tick_i     (mark_tick_i),
      .tc_acked_valid_i(tc_acked_valid_i),
      .tc_acked_ep_i   (tc_acked_ep_i),
      .tc_acked_tick_i (tc_acked_tick_i),
      .tc_newest_i     (tc_newest_i),
      .seq_rd_valid_o  (seq_rd_valid_o),
      .seq_rd_ready_i  (seq_rd_ready_i),
      .seq_rd_stream_o (seq_rd_stream_o),
      .seq_rd_tick_o   (seq_rd_tick_o),
      .seq_rd_busy_o   (seq_rd_busy_o),
      .seq_rsp_valid_i (seq_rsp_valid_i),
      .seq_rsp_seq_i   (seq_rsp_seq_i),
      .valid_o         (tclose_valid),
      .hdr_o           (tclose_hdr),
      .nflits_o        (tclose_nflits),
      .flit_o          (tclose_flit),
      .dst_o           (tclose_dst),
      .carried_o       (tclose_carried),
      .index_i         (tclose_index),
      .start_i         (grant_tclose),
      .done_i          (tclose_done),
      .pending_o       (tclose_pending)
  );

endmodule
