`include "thr_assert.svh"

module thr_rx
  import thr_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              init_done_i,
  output logic                              init_done_o,
  input  thr_cfg_t                          cfg_i,
  input  logic [TICK_W-1:0]                 cur_tick_i,
  input  logic                              tick_seen_i,

  // link receive
  input  logic                              link_rx_valid_i,
  input  logic                              link_rx_vc_i,
  input  logic                              link_rx_last_i,
  input  logic [FLIT_W-1:0]                 link_rx_flit_i,
  output logic [NUM_VC-1:0]                 link_rx_credit_o,

  // acknowledgments for the send contexts
  output logic                              ack_valid_o,
  input  logic                              ack_ready_i,
  output thr_ack_in_t                       ack_o,

  // state offered to the transmit side
  output thr_pb_ack_t [NUM_ENDPOINTS-1:0]   pb_ack_o,
  output logic                              ctrl_valid_o,
  input  logic                              ctrl_ready_i,
  output thr_ctrl_item_t                    ctrl_o,
  output thr_tick_opt_t [NUM_ENDPOINTS-1:0] tc_newest_o,
  output logic [NUM_ENDPOINTS-1:0]          tc_ack_due_o,
  input  logic [NUM_ENDPOINTS-1:0]          tc_ack_clear_i,
  output logic                              tc_acked_valid_o,
  output logic [EP_W-1:0]                   tc_acked_ep_o,
  output logic [TICK_W-1:0]                 tc_acked_tick_o,

  // reorder buffer
  output logic                              adm_valid_o,
  input  logic                              adm_ready_i,
  output thr_rob_adm_t                      adm_o,
  input  logic                              adm_rsp_valid_i,
  input  thr_adm_result_e                   adm_rsp_i,
  output logic [1:0]                        ev_valid_o,
  input  logic [1:0]                        ev_ready_i,
  output thr_event_t [1:0]                  ev_o,
  input  logic                              rob_low_i,
  input  logic [TICK_W-1:0]                 rel_tick_i,
  output thr_tick_opt_t                     closed_o,

  // status
  output logic                              pkt_rcvd_o,
  output logic                              flit_rcvd_o,
  output logic                              rx_drop_valid_o,
  output thr_err_cause_e                    rx_drop_cause_o,
  output logic                              rx_accepted_o,
  output logic                              sack_rcvd_o,
  output logic                              nak_rcvd_o,
  output logic                              tclose_rcvd_o,
  output logic                              rnr_rcvd_o,
  output logic                              peer_fail_o,
  output logic                              ecc_cor_o,
  output logic                              ecc_unc_o,
  output logic                              parser_err_valid_o,
  output thr_err_rec_t                      parser_err_rec_o,
  output logic                              rx_err_valid_o,
  output thr_err_rec_t                      rx_err_rec_o
);
endmodule
