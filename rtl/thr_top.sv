`include "thr_assert.svh"

module thr_top
  import thr_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // event ports
  input  logic [NUM_CORES-1:0]          ev_valid_i,
  output logic [NUM_CORES-1:0]          ev_ready_o,
  input  thr_event_t [NUM_CORES-1:0]    ev_data_i,

  // delivery stream
  output logic                          m_axis_tvalid_o,
  input  logic                          m_axis_tready_i,
  output logic [FLIT_W-1:0]             m_axis_tdata_o,
  output logic [FLIT_BYTES-1:0]         m_axis_tkeep_o,
  output logic                          m_axis_tlast_o,
  output logic [TICK_W:0]               m_axis_tuser_o,

  // apb4 configuration
  input  logic                          psel_i,
  input  logic                          penable_i,
  input  logic                          pwrite_i,
  input  logic [APB_AW-1:0]             paddr_i,
  input  logic [APB_DW-1:0]             pwdata_i,
  input  logic [APB_DW/8-1:0]           pstrb_i,
  input  logic [2:0]                    pprot_i,
  output logic [APB_DW-1:0]             prdata_o,
  output logic                          pready_o,
  output logic                          pslverr_o,

  // timestep and interrupt
  input  logic                          tick_i,
  input  logic [TICK_W-1:0]             tick_num_i,
  output logic                          irq_o,

  // router port
  output logic                          link_down_o,
  output logic                          link_tx_valid_o,
  output logic                          link_tx_vc_o,
  output logic                          link_tx_last_o,
  output logic [FLIT_W-1:0]             link_tx_flit_o,
  input  logic [NUM_VC-1:0]             link_tx_credit_i,
  input  logic                          link_rx_valid_i,
  input  logic                          link_rx_vc_i,
  input  logic                          link_rx_last_i,
  input  logic [FLIT_W-1:0]             link_rx_flit_i,
  output logic [NUM_VC-1:0]             link_rx_credit_o
);

  // settings
  thr_cfg_t                        cfg;
  thr_police_cfg_t [NUM_CORES-1:0] police_cfg;
  thr_status_t                     status;

  // init sweep
  logic init_done;
  logic mcast_init_done;
  logic send_init_done;
  logic rx_init_done;
  logic reorder_init_done;
  logic init_done_q;

  assign init_done = mcast_init_done && send_init_done && rx_init_done && reorder_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done;
    end
  end

  assign link_down_o = !init_done_q;

  // resync requests from software, for the resync unit
  logic            resync_req_valid;
  logic [EP_W-1:0] resync_req_peer;

  // error injection
  thr_inject_t inject;
  logic        mcast_inject_done;
  logic        send_inject_done;
  logic        rx_inject_done;
  logic        rob_inject_done;
  logic        inject_done;

  assign inject_done = mcast_inject_done || send_inject_done || rx_inject_done || rob_inject_done;

  // tick
  logic [TICK_W-1:0] cur_tick;
  logic              tick_seen;

  // ingress to multicast
  logic [1:0]           ing_valid;
  logic [1:0]           ing_ready;
  thr_ing_entry_t [1:0] ing_entry;
  logic [NUM_CORES-1:0]            core_drop_valid;
  thr_drop_cause_e [NUM_CORES-1:0] core_drop_cause;
  logic [STAT_INC_W-1:0]           ing_accepted;

  // multicast to assembler
  logic [1:0]      copy_valid;
  logic [1:0]      copy_ready;
  thr_copy_t [1:0] copy;
  logic            tbl_req_valid;
  logic            tbl_req_ready;
  logic            tbl_req_write;
  logic [MCAST_AW-1:0]      tbl_req_addr;
  logic [NUM_ENDPOINTS-1:0] tbl_req_data;
  logic                     tbl_rsp_valid;
  logic [NUM_ENDPOINTS-1:0] tbl_rsp_data;
  logic [1:0]   mcast_copies;
  logic [1:0]   mcast_empty_map;
  logic         mcast_ecc_cor;
  logic         mcast_ecc_unc;
  logic         mcast_err_valid;
  thr_err_rec_t mcast_err_rec;
  logic [ERR_LOST_W-1:0] mcast_err_lost;

  // assembler to send side
  logic              slot_valid;
  logic [SLOT_W-1:0] slot_id;
  logic              slot_take;
  thr_close_gate_t   close_gate;
  logic [STREAM_W-1:0] win_stream;
  logic              win_keep;
  logic              win_open;
  logic              row_wr_valid;
  logic              row_wr_ready;
  thr_row_wr_t       row_wr;
  logic              desc_wr_valid;
  logic              desc_wr_ready;
  thr_desc_wr_t      desc_wr;
  logic              close_valid;
  logic              close_ready;
  logic [       1:0] close_new;
  thr_close_t        close;
  logic              pkt_closed;

  // send side to transmit
  logic                newq_valid;
  logic                newq_ready;
  thr_txq_entry_t      newq;
  logic                retxq_valid;
  logic                retxq_ready;
  thr_txq_entry_t      retxq;
  logic                rd_req_valid;
  logic                rd_req_ready;
  logic [SLOT_W-1:0]   rd_req_slot;
  logic                rd_info_valid;
  logic                rd_info_ready;
  thr_pkt_info_t       rd_info;
  logic                rd_flit_valid;
  logic                rd_flit_ready;
  logic [FLIT_W-1:0]   rd_flit;
  logic                chg_valid;
  logic [STREAM_W-1:0] chg_stream;
  logic                mark_valid;
  logic [TICK_W-1:0]   mark_tick;
  logic                seq_rd_valid;
  logic                seq_rd_ready;
  logic [STREAM_W-1:0] seq_rd_stream;
  logic [TICK_W-1:0]   seq_rd_tick;
  logic                seq_rd_busy;
  logic                seq_rsp_valid;
  logic [SEQ_W-1:0]    seq_rsp_seq;
  logic [SLOT_W:0]     free_slots;
  logic                send_timeout;
  logic                send_stream_fail;
  logic                send_ecc_cor;
  logic                send_ecc_unc;
  logic                send_err_valid;
  thr_err_rec_t        send_err_rec;
  logic [ERR_LOST_W-1:0] send_err_lost;
  logic                send_paused_expiry;
  logic                send_ep_silent;
  logic [NEVENTS_W-1:0] send_fail_drop;

  // software clears and pair restarts of the send side
  logic                            stream_clear_valid;
  logic [STREAM_W-1:0]             stream_clear_stream;
  logic                            send_restart_valid;
  logic [EP_W-1:0]                 send_restart_peer;
  logic                            send_restart_ready;
  logic                            send_restart_done;

  // receive side to send and transmit
  logic                              ack_valid;
  logic                              ack_ready;
  thr_ack_in_t                       ack;
  thr_pb_ack_t [NUM_ENDPOINTS-1:0]   pb_ack;
  logic                              ctrl_valid;
  logic                              ctrl_ready;
  thr_ctrl_item_t                    ctrl;
  thr_tick_opt_t [NUM_ENDPOINTS-1:0] tc_newest;
  logic [NUM_ENDPOINTS-1:0]          tc_ack_due;
  logic [NUM_ENDPOINTS-1:0]          tc_ack_clear;
  logic                              tc_acked_valid;
  logic [EP_W-1:0]                   tc_acked_ep;
  logic [TICK_W-1:0]                 tc_acked_tick;

  // stream-skip and resync messages to the control generator
  logic                          skip_valid;
  logic                          skip_ready;
  thr_skip_req_t                 skip;
  logic                          rs_tx_valid;
  logic                          rs_tx_ready;
  thr_rs_msg_t                   rs_tx;

  // transmit status
  logic [CREDIT_W:0] vc0_credits;
  logic [CREDIT_W:0] vc1_credits;
  logic              data_sent;
  logic              retx_sent;
  logic              ctrl_sent;
  logic              flit_sent;
  logic              sack_sent;
  logic              nak_sent;
  logic              tclose_sent;
  logic              rnr_sent;
  logic              skip_sent;

  // piggybacked acknowledgments that left, for the receive side
  logic                   ack_carried_valid;
  logic [EP_W-1:0]        ack_carried_peer;
  logic [WIRE_CORE_W-1:0] ack_carried_core;
  logic [SEQ_W-1:0]       ack_carried_seq;

  // receive side to reorder buffer
  logic             adm_valid;
  logic             adm_ready;
  thr_rob_adm_t     adm;
  logic             adm_rsp_valid;
  thr_adm_result_e  adm_rsp;
  logic [1:0]       rx_ev_valid;
  logic [1:0]       rx_ev_ready;
  thr_event_t [1:0] rx_ev;
  logic             rob_low;
  logic [TICK_W-1:0] rel_tick;
  thr_tick_opt_t    closed;
  logic             closed_error;
  logic [FREE_W-1:0] rob_free;

  // receive status
  logic           pkt_rcvd;
  logic           flit_rcvd;
  logic           rx_drop_valid;
  thr_err_cause_e rx_drop_cause;
  logic           rx_accepted;
  logic           sack_rcvd;
  logic           nak_rcvd;
  logic           tclose_rcvd;
  logic           rnr_rcvd;
  logic           skip_rcvd;
  logic           peer_fail;
  logic           rx_peer_failed;
  logic           rx_ecc_cor;
  logic           rx_ecc_unc;
  logic           parser_err_valid;
  thr_err_rec_t   parser_err_rec;
  logic           rx_err_valid;
  thr_err_rec_t   rx_err_rec;

  // receive side to send side, resync and reorder buffer
  thr_pair_t [NUM_ENDPOINTS-1:0] pair;
  logic      [NUM_ENDPOINTS-1:0] restarting;
  logic                          rnr_valid;
  thr_rnr_in_t                   rnr;
  logic                          rs_rx_valid;
  thr_rs_msg_t                   rs_rx;
  logic                          rx_restart_valid;
  logic                          rx_restart_ready;
  logic [EP_W-1:0]               rx_restart_peer;
  logic                          rx_restart_done;
  logic                          skip_flag;

  // pair restarts counted
  logic            pair_restarted;

  // reorder status
  logic [1:0]   delivered;
  logic         late_event;
  logic         tick_released;
  logic         tick_error;
  logic         rob_ecc_cor;
  logic         rob_ecc_unc;
  logic         rob_err_valid;
  thr_err_rec_t rob_err_rec;


  // event and tick pins, registered
  logic                       port_tick;
  logic [TICK_W-1:0]          port_tick_num;
  logic [NUM_CORES-1:0]       port_ev_valid;
  logic [NUM_CORES-1:0]       port_ev_ready;
  logic [NUM_CORES-1:0]       port_ready_ahead;
  thr_event_t [NUM_CORES-1:0] port_ev_data;

  thr_ingress_port u_ingress_port (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tick_i       (tick_i),
    .tick_num_i   (tick_num_i),
    .ev_valid_i   (ev_valid_i),
    .ev_ready_o   (ev_ready_o),
    .ev_data_i    (ev_data_i),
    .tick_o       (port_tick),
    .tick_num_o   (port_tick_num),
    .ev_valid_o   (port_ev_valid),
    .ev_ready_i   (port_ev_ready),
    .ready_ahead_i(port_ready_ahead),
    .ev_data_o    (port_ev_data)
  );

  // ingress, policer, concentrator and queue
  thr_ingress u_ingress (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .init_done_i      (init_done_q),
    .cfg_i            (cfg),
    .police_cfg_i     (police_cfg),
    .tick_i           (port_tick),
    .tick_num_i       (port_tick_num),
    .cur_tick_o       (cur_tick),
    .tick_seen_o      (tick_seen),
    .ev_valid_i       (port_ev_valid),
    .ev_ready_o       (port_ev_ready),
    .ev_data_i        (port_ev_data),
    .ready_ahead_o    (port_ready_ahead),
    .out_valid_o      (ing_valid),
    .out_ready_i      (ing_ready),
    .out_entry_o      (ing_entry),
    .core_drop_valid_o(core_drop_valid),
    .core_drop_cause_o(core_drop_cause),
    .accepted_o       (ing_accepted)
  );

  // multicast translation and duplicator
  thr_mcast u_mcast (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_i    (init_done_q),
    .init_done_o    (mcast_init_done),
    .cfg_i          (cfg),
    .in_valid_i     (ing_valid),
    .in_ready_o     (ing_ready),
    .in_entry_i     (ing_entry),
    .out_valid_o    (copy_valid),
    .out_ready_i    (copy_ready),
    .out_copy_o     (copy),
    .tbl_req_valid_i(tbl_req_valid),
    .tbl_req_ready_o(tbl_req_ready),
    .tbl_req_write_i(tbl_req_write),
    .tbl_req_addr_i (tbl_req_addr),
    .tbl_req_data_i (tbl_req_data),
    .tbl_rsp_valid_o(tbl_rsp_valid),
    .tbl_rsp_data_o (tbl_rsp_data),
    .copies_o       (mcast_copies),
    .empty_map_o    (mcast_empty_map),
    .ecc_cor_o      (mcast_ecc_cor),
    .ecc_unc_o      (mcast_ecc_unc),
    .err_valid_o    (mcast_err_valid),
    .err_rec_o      (mcast_err_rec),
    .err_lost_o     (mcast_err_lost),
    .inject_i       (inject),
    .inject_done_o  (mcast_inject_done)
  );

  // packet assembler
  thr_assembler u_assembler (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg),
    .in_valid_i     (copy_valid),
    .in_ready_o     (copy_ready),
    .in_copy_i      (copy),
    .slot_valid_i   (slot_valid),
    .slot_id_i      (slot_id),
    .slot_take_o    (slot_take),
    .close_gate_i   (close_gate),
    .win_stream_o   (win_stream),
    .win_keep_o     (win_keep),
    .win_open_i     (win_open),
    .row_wr_valid_o (row_wr_valid),
    .row_wr_ready_i (row_wr_ready),
    .row_wr_o       (row_wr),
    .desc_wr_valid_o(desc_wr_valid),
    .desc_wr_ready_i(desc_wr_ready),
    .desc_wr_o      (desc_wr),
    .close_valid_o  (close_valid),
    .close_ready_i  (close_ready),
    .close_o        (close),
    .close_new_o    (close_new),
    .pkt_closed_o   (pkt_closed)
  );

  // send contexts, retransmit buffer and timer wheel
  thr_send u_send (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_i    (init_done_q),
    .init_done_o    (send_init_done),
    .cfg_i          (cfg),
    .slot_valid_o   (slot_valid),
    .slot_id_o      (slot_id),
    .slot_take_i    (slot_take),
    .row_wr_valid_i (row_wr_valid),
    .row_wr_ready_o (row_wr_ready),
    .row_wr_i       (row_wr),
    .desc_wr_valid_i(desc_wr_valid),
    .desc_wr_ready_o(desc_wr_ready),
    .desc_wr_i      (desc_wr),
    .close_valid_i  (close_valid),
    .close_ready_o  (close_ready),
    .close_i        (close),
    .close_new_i    (close_new),
    .ack_valid_i    (ack_valid),
    .ack_ready_o    (ack_ready),
    .ack_i          (ack),
    .newq_valid_o   (newq_valid),
    .newq_ready_i   (newq_ready),
    .newq_o         (newq),
    .retxq_valid_o  (retxq_valid),
    .retxq_ready_i  (retxq_ready),
    .retxq_o        (retxq),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_slot_i  (rd_req_slot),
    .rd_info_valid_o(rd_info_valid),
    .rd_info_ready_i(rd_info_ready),
    .rd_info_o      (rd_info),
    .rd_flit_valid_o(rd_flit_valid),
    .rd_flit_ready_i(rd_flit_ready),
    .rd_flit_o      (rd_flit),
    .chg_valid_o    (chg_valid),
    .chg_stream_o   (chg_stream),
    .mark_valid_o   (mark_valid),
    .mark_tick_o    (mark_tick),
    .seq_rd_valid_i (seq_rd_valid),
    .seq_rd_ready_o (seq_rd_ready),
    .seq_rd_stream_i(seq_rd_stream),
    .seq_rd_tick_i  (seq_rd_tick),
    .seq_rd_busy_i  (seq_rd_busy),
    .seq_rsp_valid_o(seq_rsp_valid),
    .seq_rsp_seq_o  (seq_rsp_seq),
    .rnr_valid_i    (rnr_valid),
    .rnr_i          (rnr),
    .pair_i         (pair),
    .restarting_i   (restarting),
    .stream_clear_valid_i(stream_clear_valid),
    .stream_clear_stream_i(stream_clear_stream),
    .restart_valid_i(send_restart_valid),
    .restart_ready_o(send_restart_ready),
    .restart_peer_i (send_restart_peer),
    .restart_done_o (send_restart_done),
    .skip_valid_o   (skip_valid),
    .skip_ready_i   (skip_ready),
    .skip_o         (skip),
    .free_slots_o   (free_slots),
    .close_gate_o   (close_gate),
    .win_stream_i   (win_stream),
    .win_keep_i     (win_keep),
    .win_open_o     (win_open),
    .timeout_o      (send_timeout),
    .paused_expiry_o(send_paused_expiry),
    .fail_drop_o    (send_fail_drop),
    .stream_fail_o  (send_stream_fail),
    .ep_silent_o    (send_ep_silent),
    .ecc_cor_o      (send_ecc_cor),
    .ecc_unc_o      (send_ecc_unc),
    .err_valid_o    (send_err_valid),
    .err_rec_o      (send_err_rec),
    .err_lost_o     (send_err_lost),
    .inject_i       (inject),
    .inject_done_o  (send_inject_done)
  );

  // transmit credit pins, registered
  logic [NUM_VC-1:0] port_tx_credit;

  thr_pin_reg #(
    .WIDTH(NUM_VC)
  ) u_tx_credit_port (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .pin_i (link_tx_credit_i),
    .pin_o (port_tx_credit)
  );

  // scheduler, framer and control packets
  thr_tx u_tx (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .init_done_i     (init_done_q),
    .cfg_i           (cfg),
    .pair_i          (pair),
    .restarting_i    (restarting),
    .newq_valid_i    (newq_valid),
    .newq_ready_o    (newq_ready),
    .newq_i          (newq),
    .retxq_valid_i   (retxq_valid),
    .retxq_ready_o   (retxq_ready),
    .retxq_i         (retxq),
    .rd_req_valid_o  (rd_req_valid),
    .rd_req_ready_i  (rd_req_ready),
    .rd_req_slot_o   (rd_req_slot),
    .rd_info_valid_i (rd_info_valid),
    .rd_info_ready_o (rd_info_ready),
    .rd_info_i       (rd_info),
    .rd_flit_valid_i (rd_flit_valid),
    .rd_flit_ready_o (rd_flit_ready),
    .rd_flit_i       (rd_flit),
    .pb_ack_i        (pb_ack),
    .ctrl_valid_i    (ctrl_valid),
    .ctrl_ready_o    (ctrl_ready),
    .ctrl_i          (ctrl),
    .tc_newest_i     (tc_newest),
    .tc_ack_due_i    (tc_ack_due),
    .tc_ack_clear_o  (tc_ack_clear),
    .tc_acked_valid_i(tc_acked_valid),
    .tc_acked_ep_i   (tc_acked_ep),
    .tc_acked_tick_i (tc_acked_tick),
    .skip_valid_i    (skip_valid),
    .skip_ready_o    (skip_ready),
    .skip_i          (skip),
    .rs_tx_valid_i   (rs_tx_valid),
    .rs_tx_ready_o   (rs_tx_ready),
    .rs_tx_i         (rs_tx),
    .chg_valid_i     (chg_valid),
    .chg_stream_i    (chg_stream),
    .mark_valid_i    (mark_valid),
    .mark_tick_i     (mark_tick),
    .seq_rd_valid_o  (seq_rd_valid),
    .seq_rd_ready_i  (seq_rd_ready),
    .seq_rd_stream_o (seq_rd_stream),
    .seq_rd_tick_o   (seq_rd_tick),
    .seq_rd_busy_o   (seq_rd_busy),
    .seq_rsp_valid_i (seq_rsp_valid),
    .seq_rsp_seq_i   (seq_rsp_seq),
    .link_tx_valid_o (link_tx_valid_o),
    .link_tx_vc_o    (link_tx_vc_o),
    .link_tx_last_o  (link_tx_last_o),
    .link_tx_flit_o  (link_tx_flit_o),
    .link_tx_credit_i(port_tx_credit),
    .vc0_credits_o   (vc0_credits),
    .vc1_credits_o   (vc1_credits),
    .data_sent_o     (data_sent),
    .retx_sent_o     (retx_sent),
    .ctrl_sent_o     (ctrl_sent),
    .flit_sent_o     (flit_sent),
    .sack_sent_o     (sack_sent),
    .nak_sent_o      (nak_sent),
    .tclose_sent_o   (tclose_sent),
    .rnr_sent_o      (rnr_sent),
    .skip_sent_o     (skip_sent),
    .ack_carried_valid_o(ack_carried_valid),
    .ack_carried_peer_o (ack_carried_peer),
    .ack_carried_core_o (ack_carried_core),
    .ack_carried_seq_o  (ack_carried_seq)
  );

  // pair handshakes and restarts
  thr_resync u_resync (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_i         (init_done_q),
    .cfg_i               (cfg),
    .resync_req_valid_i  (resync_req_valid),
    .resync_req_peer_i   (resync_req_peer),
    .rs_rx_valid_i       (rs_rx_valid),
    .rs_rx_i             (rs_rx),
    .rs_tx_valid_o       (rs_tx_valid),
    .rs_tx_ready_i       (rs_tx_ready),
    .rs_tx_o             (rs_tx),
    .send_restart_valid_o(send_restart_valid),
    .send_restart_ready_i(send_restart_ready),
    .send_restart_peer_o (send_restart_peer),
    .send_restart_done_i (send_restart_done),
    .rx_restart_valid_o  (rx_restart_valid),
    .rx_restart_ready_i  (rx_restart_ready),
    .rx_restart_peer_o   (rx_restart_peer),
    .rx_restart_done_i   (rx_restart_done),
    .pair_o              (pair),
    .restarting_o        (restarting),
    .restarted_o         (pair_restarted)
  );

  // parser, receive contexts and tick tracker
  thr_rx u_rx (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .init_done_i       (init_done_q),
    .init_done_o       (rx_init_done),
    .cfg_i             (cfg),
    .cur_tick_i        (cur_tick),
    .pair_i            (pair),
    .restarting_i      (restarting),
    .tick_seen_i       (tick_seen),
    .link_rx_valid_i   (link_rx_valid_i),
    .link_rx_vc_i      (link_rx_vc_i),
    .link_rx_last_i    (link_rx_last_i),
    .link_rx_flit_i    (link_rx_flit_i),
    .link_rx_credit_o  (link_rx_credit_o),
    .ack_valid_o       (ack_valid),
    .ack_ready_i       (ack_ready),
    .ack_o             (ack),
    .rnr_valid_o       (rnr_valid),
    .rnr_o             (rnr),
    .rs_rx_valid_o     (rs_rx_valid),
    .rs_rx_o           (rs_rx),
    .restart_valid_i   (rx_restart_valid),
    .restart_ready_o   (rx_restart_ready),
    .restart_peer_i    (rx_restart_peer),
    .restart_done_o    (rx_restart_done),
    .pb_ack_o          (pb_ack),
    .ack_carried_valid_i(ack_carried_valid),
    .ack_carried_peer_i (ack_carried_peer),
    .ack_carried_core_i (ack_carried_core),
    .ack_carried_seq_i  (ack_carried_seq),
    .ctrl_valid_o      (ctrl_valid),
    .ctrl_ready_i      (ctrl_ready),
    .ctrl_o            (ctrl),
    .tc_newest_o       (tc_newest),
    .tc_ack_due_o      (tc_ack_due),
    .tc_ack_clear_i    (tc_ack_clear),
    .tc_acked_valid_o  (tc_acked_valid),
    .tc_acked_ep_o     (tc_acked_ep),
    .tc_acked_tick_o   (tc_acked_tick),
    .adm_valid_o       (adm_valid),
    .adm_ready_i       (adm_ready),
    .adm_o             (adm),
    .adm_rsp_valid_i   (adm_rsp_valid),
    .adm_rsp_i         (adm_rsp),
    .ev_valid_o        (rx_ev_valid),
    .ev_ready_i        (rx_ev_ready),
    .ev_o              (rx_ev),
    .rob_low_i         (rob_low),
    .rel_tick_i        (rel_tick),
    .closed_o          (closed),
    .closed_error_o    (closed_error),
    .skip_flag_o       (skip_flag),
    .pkt_rcvd_o        (pkt_rcvd),
    .flit_rcvd_o       (flit_rcvd),
    .rx_drop_valid_o   (rx_drop_valid),
    .rx_drop_cause_o   (rx_drop_cause),
    .rx_accepted_o     (rx_accepted),
    .sack_rcvd_o       (sack_rcvd),
    .nak_rcvd_o        (nak_rcvd),
    .tclose_rcvd_o     (tclose_rcvd),
    .rnr_rcvd_o        (rnr_rcvd),
    .skip_rcvd_o       (skip_rcvd),
    .peer_fail_o       (peer_fail),
    .rx_peer_failed_o  (rx_peer_failed),
    .ecc_cor_o         (rx_ecc_cor),
    .ecc_unc_o         (rx_ecc_unc),
    .parser_err_valid_o(parser_err_valid),
    .parser_err_rec_o  (parser_err_rec),
    .rx_err_valid_o    (rx_err_valid),
    .rx_err_rec_o      (rx_err_rec),
    .inject_i          (inject),
    .inject_done_o     (rx_inject_done)
  );

  // event-time reorder buffer and delivery
  thr_reorder u_reorder (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .init_done_i    (init_done_q),
    .init_done_d_i  (init_done),
    .init_done_o    (reorder_init_done),
    .cfg_i          (cfg),
    .cur_tick_i     (cur_tick),
    .tick_seen_i    (tick_seen),
    .adm_valid_i    (adm_valid),
    .adm_ready_o    (adm_ready),
    .adm_i          (adm),
    .adm_rsp_valid_o(adm_rsp_valid),
    .adm_rsp_o      (adm_rsp),
    .ev_valid_i     (rx_ev_valid),
    .ev_ready_o     (rx_ev_ready),
    .ev_i           (rx_ev),
    .closed_i       (closed),
    .closed_error_i (closed_error),
    .skip_flag_i    (skip_flag),
    .rel_tick_o     (rel_tick),
    .rob_low_o      (rob_low),
    .rob_free_o     (rob_free),
    .m_axis_tvalid_o(m_axis_tvalid_o),
    .m_axis_tready_i(m_axis_tready_i),
    .m_axis_tdata_o (m_axis_tdata_o),
    .m_axis_tkeep_o (m_axis_tkeep_o),
    .m_axis_tlast_o (m_axis_tlast_o),
    .m_axis_tuser_o (m_axis_tuser_o),
    .delivered_o    (delivered),
    .late_event_o   (late_event),
    .tick_released_o(tick_released),
    .tick_error_o   (tick_error),
    .ecc_cor_o      (rob_ecc_cor),
    .ecc_unc_o      (rob_ecc_unc),
    .err_valid_o    (rob_err_valid),
    .err_rec_o      (rob_err_rec),
    .inject_i       (inject),
    .inject_done_o  (rob_inject_done)
  );

  // status
  assign status.init_done    = init_done_q;
  assign status.tick_seen    = tick_seen;
  assign status.cur_tick     = cur_tick;
  assign status.release_tick = rel_tick;
  assign status.vc0_credits  = vc0_credits;
  assign status.vc1_credits  = vc1_credits;
  assign status.free_slots   = free_slots;
  assign status.rob_free     = rob_free;
  always_comb begin
    for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
      status.pair_up[peer] = pair[peer].up;
    end
  end

  // interrupt sources
  logic [NUM_INT-1:0] int_set;

  always_comb begin
    int_set                   = '0;
    int_set[INT_CORE_FLAG]    = |core_drop_valid;
    int_set[INT_STREAM_FAIL]  = send_stream_fail;
    int_set[INT_PEER_FAIL]    = peer_fail;
    int_set[INT_ECC_UNCORR]   = mcast_ecc_unc || send_ecc_unc || rx_ecc_unc || rob_ecc_unc;
    int_set[INT_ECC_CORR]     = mcast_ecc_cor || send_ecc_cor || rx_ecc_cor || rob_ecc_cor;
    int_set[INT_TICK_ERROR]   = tick_error;
  end

  // error log sources
  logic [NUM_ERR_SRC-1:0]         err_valid;
  thr_err_rec_t [NUM_ERR_SRC-1:0] err_rec;
  // a unit counts the reports it had to drop itself
  logic [NUM_ERR_SRC-1:0][ERR_LOST_W-1:0] err_lost;

  always_comb begin
    err_lost = '0;
    err_lost[ESRC_SEND] = send_err_lost;
    err_lost[ESRC_MCAST] = mcast_err_lost;
  end

  always_comb begin
    err_valid               = '0;
    err_rec                 = '0;
    err_valid[ESRC_MCAST]   = mcast_err_valid;
    err_rec[ESRC_MCAST]     = mcast_err_rec;
    err_valid[ESRC_PARSER]  = parser_err_valid;
    err_rec[ESRC_PARSER]    = parser_err_rec;
    err_valid[ESRC_RX]      = rx_err_valid;
    err_rec[ESRC_RX]        = rx_err_rec;
    err_valid[ESRC_REORDER] = rob_err_valid;
    err_rec[ESRC_REORDER]   = rob_err_rec;
    err_valid[ESRC_SEND]    = send_err_valid;
    err_rec[ESRC_SEND]      = send_err_rec;
  end

  // statistics increments, the statistics add the ingress drops to STAT_EV_ACCEPTED and
  // STAT_EV_DROPPED themselves
  thr_stat_inc_t stat_inc;

  always_comb begin
    stat_inc                      = '0;
    stat_inc[STAT_EV_ACCEPTED]    = ing_accepted;
    stat_inc[STAT_COPIES]         = STAT_INC_W'(mcast_copies);
    stat_inc[STAT_EMPTY_MAP]      = STAT_INC_W'(mcast_empty_map);
    stat_inc[STAT_PKT_CLOSED]     = STAT_INC_W'(pkt_closed);
    stat_inc[STAT_DATA_SENT]      = STAT_INC_W'(data_sent || retx_sent);
    stat_inc[STAT_RETX_SENT]      = STAT_INC_W'(retx_sent);
    stat_inc[STAT_CTRL_SENT]      = STAT_INC_W'(ctrl_sent);
    stat_inc[STAT_FLITS_SENT]     = STAT_INC_W'(flit_sent);
    stat_inc[STAT_PKT_RCVD]       = STAT_INC_W'(pkt_rcvd);
    stat_inc[STAT_FLITS_RCVD]     = STAT_INC_W'(flit_rcvd);
    stat_inc[STAT_RX_CRC]         = STAT_INC_W'(rx_drop_valid && rx_drop_cause == ERR_CRC);
    stat_inc[STAT_RX_LENGTH]      = STAT_INC_W'(rx_drop_valid && rx_drop_cause == ERR_LENGTH);
    stat_inc[STAT_RX_TYPE]        = STAT_INC_W'(rx_drop_valid && rx_drop_cause == ERR_TYPE);
    stat_inc[STAT_RX_FIELD]       = STAT_INC_W'(rx_drop_valid && rx_drop_cause == ERR_FIELD);
    stat_inc[STAT_RX_DEST]        = STAT_INC_W'(rx_drop_valid && rx_drop_cause == ERR_DEST);
    stat_inc[STAT_RX_SOURCE]      = STAT_INC_W'(rx_drop_valid && rx_drop_cause == ERR_SOURCE);
    stat_inc[STAT_RX_DUPLICATE]   = STAT_INC_W'(rx_drop_valid && rx_drop_cause == ERR_DUPLICATE);
    stat_inc[STAT_RX_EPOCH]       = STAT_INC_W'(rx_drop_valid && rx_drop_cause == ERR_EPOCH);
    stat_inc[STAT_RX_OUT_WINDOW]  = STAT_INC_W'(rx_drop_valid && rx_drop_cause == ERR_OUT_WINDOW);
    stat_inc[STAT_RX_ROB_FULL]    = STAT_INC_W'(rx_drop_valid && rx_drop_cause == ERR_ROB_FULL);
    stat_inc[STAT_RX_ACCEPTED]    = STAT_INC_W'(rx_accepted);
    stat_inc[STAT_EV_DELIVERED]   = STAT_INC_W'(delivered);
    stat_inc[STAT_EV_LATE]        = STAT_INC_W'(late_event);
    stat_inc[STAT_ECC_CORRECTED]  = STAT_INC_W'(mcast_ecc_cor) + STAT_INC_W'(send_ecc_cor)
                                  + STAT_INC_W'(rx_ecc_cor) + STAT_INC_W'(rob_ecc_cor);
    stat_inc[STAT_ECC_UNCORRECT]  = STAT_INC_W'(mcast_ecc_unc) + STAT_INC_W'(send_ecc_unc)
                                  + STAT_INC_W'(rx_ecc_unc) + STAT_INC_W'(rob_ecc_unc);
    stat_inc[STAT_TIMEOUTS]       = STAT_INC_W'(send_timeout);
    stat_inc[STAT_NAK_RCVD]       = STAT_INC_W'(nak_rcvd);
    stat_inc[STAT_SACK_RCVD]      = STAT_INC_W'(sack_rcvd);
    stat_inc[STAT_NAK_SENT]       = STAT_INC_W'(nak_sent);
    stat_inc[STAT_SACK_SENT]      = STAT_INC_W'(sack_sent);
    stat_inc[STAT_TCLOSE_SENT]    = STAT_INC_W'(tclose_sent);
    stat_inc[STAT_TCLOSE_RCVD]    = STAT_INC_W'(tclose_rcvd);
    stat_inc[STAT_TICKS_RELEASED] = STAT_INC_W'(tick_released);
    stat_inc[STAT_TICK_ERRORS]    = STAT_INC_W'(tick_error);
    stat_inc[STAT_RNR_SENT]       = STAT_INC_W'(rnr_sent);
    stat_inc[STAT_RNR_RCVD]       = STAT_INC_W'(rnr_rcvd);
    stat_inc[STAT_STREAM_FAILS]   = STAT_INC_W'(send_stream_fail);
    stat_inc[STAT_RX_PEER_FAILED] = STAT_INC_W'(rx_peer_failed);
    stat_inc[STAT_SKIP_RCVD]      = STAT_INC_W'(skip_rcvd);
    stat_inc[STAT_FAIL_DROPS]     = STAT_INC_W'(send_fail_drop);
    stat_inc[STAT_SKIP_SENT]      = STAT_INC_W'(skip_sent);
    stat_inc[STAT_PAUSED_EXPIRY]  = STAT_INC_W'(send_paused_expiry);
    stat_inc[STAT_EP_SILENT]      = STAT_INC_W'(send_ep_silent);
    stat_inc[STAT_RESYNCS]        = STAT_INC_W'(pair_restarted);
  end

  // registers, error log and statistics
  // apb pins, registered
  logic                reg_psel;
  logic                reg_penable;
  logic                reg_pwrite;
  logic [APB_AW-1:0]   reg_paddr;
  logic [APB_DW-1:0]   reg_pwdata;
  logic [APB_DW/8-1:0] reg_pstrb;
  logic [2:0]          reg_pprot;
  logic [APB_DW-1:0]   reg_prdata;
  logic                reg_pready;
  logic                reg_pslverr;

  thr_apb_port u_apb_port (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .psel_i   (psel_i),
    .penable_i(penable_i),
    .pwrite_i (pwrite_i),
    .paddr_i  (paddr_i),
    .pwdata_i (pwdata_i),
    .pstrb_i  (pstrb_i),
    .pprot_i  (pprot_i),
    .prdata_o (prdata_o),
    .pready_o (pready_o),
    .pslverr_o(pslverr_o),
    .psel_o   (reg_psel),
    .penable_o(reg_penable),
    .pwrite_o (reg_pwrite),
    .paddr_o  (reg_paddr),
    .pwdata_o (reg_pwdata),
    .pstrb_o  (reg_pstrb),
    .pprot_o  (reg_pprot),
    .prdata_i (reg_prdata),
    .pready_i (reg_pready),
    .pslverr_i(reg_pslverr)
  );

  thr_regs u_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .init_done_i      (init_done_q),
    .psel_i           (reg_psel),
    .penable_i        (reg_penable),
    .pwrite_i         (reg_pwrite),
    .paddr_i          (reg_paddr),
    .pwdata_i         (reg_pwdata),
    .pstrb_i          (reg_pstrb),
    .pprot_i          (reg_pprot),
    .prdata_o         (reg_prdata),
    .pready_o         (reg_pready),
    .pslverr_o        (reg_pslverr),
    .cfg_o            (cfg),
    .police_cfg_o     (police_cfg),
    .status_i         (status),
    .tbl_req_valid_o  (tbl_req_valid),
    .tbl_req_ready_i  (tbl_req_ready),
    .tbl_req_write_o  (tbl_req_write),
    .tbl_req_addr_o   (tbl_req_addr),
    .tbl_req_data_o   (tbl_req_data),
    .tbl_rsp_valid_i  (tbl_rsp_valid),
    .tbl_rsp_data_i   (tbl_rsp_data),
    .int_set_i        (int_set),
    .core_flag_set_i  (core_drop_valid),
    .irq_o            (irq_o),
    .err_valid_i      (err_valid),
    .err_rec_i        (err_rec),
    .err_lost_i       (err_lost),
    .stat_inc_i       (stat_inc),
    .core_drop_valid_i(core_drop_valid),
    .core_drop_cause_i(core_drop_cause),
    .inject_o         (inject),
    .inject_done_i    (inject_done),
    .stream_clear_valid_o (stream_clear_valid),
    .stream_clear_stream_o(stream_clear_stream),
    .resync_req_valid_o   (resync_req_valid),
    .resync_req_peer_o    (resync_req_peer)
  );

endmodule
