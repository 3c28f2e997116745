`include "thr_assert.svh"

module thr_tx
  import thr_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             init_done_i,
  input  thr_cfg_t                         cfg_i,

  // transmit queues from the send side
  input  logic                             newq_valid_i,
  output logic                             newq_ready_o,
  input  thr_txq_entry_t                   newq_i,
  input  logic                             retxq_valid_i,
  output logic                             retxq_ready_o,
  input  thr_txq_entry_t                   retxq_i,

  // packet read
  output logic                             rd_req_valid_o,
  input  logic                             rd_req_ready_i,
  output logic [SLOT_W-1:0]                rd_req_slot_o,
  input  logic                             rd_info_valid_i,
  output logic                             rd_info_ready_o,
  input  thr_pkt_info_t                    rd_info_i,
  input  logic                             rd_flit_valid_i,
  output logic                             rd_flit_ready_o,
  input  logic [FLIT_W-1:0]                rd_flit_i,

  // receive side state for control packets
  input  thr_pb_ack_t [NUM_ENDPOINTS-1:0]  pb_ack_i,
  input  logic                             ctrl_valid_i,
  output logic                             ctrl_ready_o,
  input  thr_ctrl_item_t                   ctrl_i,
  input  thr_tick_opt_t [NUM_ENDPOINTS-1:0] tc_newest_i,
  input  logic [NUM_ENDPOINTS-1:0]         tc_ack_due_i,
  output logic [NUM_ENDPOINTS-1:0]         tc_ack_clear_o,
  input  logic                             tc_acked_valid_i,
  input  logic [EP_W-1:0]                  tc_acked_ep_i,
  input  logic [TICK_W-1:0]                tc_acked_tick_i,

  // tick-close sources in the send contexts
  input  logic                             chg_valid_i,
  input  logic [STREAM_W-1:0]              chg_stream_i,
  input  logic                             mark_valid_i,
  input  logic [TICK_W-1:0]                mark_tick_i,
  output logic                             seq_rd_valid_o,
  input  logic                             seq_rd_ready_i,
  output logic [STREAM_W-1:0]              seq_rd_stream_o,
  input  logic                             seq_rsp_valid_i,
  input  logic [SEQ_W-1:0]                 seq_rsp_seq_i,

  // link transmit
  output logic                             link_tx_valid_o,
  output logic                             link_tx_vc_o,
  output logic                             link_tx_last_o,
  output logic [FLIT_W-1:0]                link_tx_flit_o,
  input  logic [NUM_VC-1:0]                link_tx_credit_i,

  // status
  output logic [CREDIT_W:0]                vc0_credits_o,
  output logic [CREDIT_W:0]                vc1_credits_o,
  output logic                             data_sent_o,
  output logic                             retx_sent_o,
  output logic                             ctrl_sent_o,
  output logic                             flit_sent_o,
  output logic                             sack_sent_o,
  output logic                             nak_sent_o,
  output logic                             tclose_sent_o,
  output logic                             rnr_sent_o,
  output logic                             err_valid_o,
  output thr_err_rec_t                     err_rec_o
);
endmodule
