// two resync units whose messages are carried by the testbench
module tb_resync
  import thr_pkg::*;
(
    input logic clk_i,
    input logic [1:0] rst_ni,

    // settings per instance
    input logic [1:0]                         enable_i,
    input logic [1:0][WIRE_EP_W-1:0]          local_ep_i,
    input logic [1:0][EPOCH_W-1:0]            epoch_i,
    input logic [1:0][RESET_ID_W-1:0]         reset_id_i,
    input logic [1:0][NUM_ENDPOINTS-1:0]      mask_i,
    input logic [1:0][15:0]                   tc_resend_i,
    input logic [1:0]                         init_done_i,

    // software restart
    input logic [1:0]           resync_req_valid_i,
    input logic [1:0][EP_W-1:0] resync_req_peer_i,

    // messages
    input  logic        [1:0] rs_rx_valid_i,
    input  thr_rs_msg_t [1:0] rs_rx_i,
    output logic        [1:0] rs_tx_valid_o,
    input  logic        [1:0] rs_tx_ready_i,
    output thr_rs_msg_t [1:0] rs_tx_o,

    // restarts
    output logic [1:0]           send_restart_valid_o,
    input  logic [1:0]           send_restart_ready_i,
    output logic [1:0][EP_W-1:0] send_restart_peer_o,
    input  logic [1:0]           send_restart_done_i,
    output logic [1:0]           rx_restart_valid_o,
    input  logic [1:0]           rx_restart_ready_i,
    output logic [1:0][EP_W-1:0] rx_restart_peer_o,
    input  logic [1:0]           rx_restart_done_i,

    // pair state
    output logic [1:0][NUM_ENDPOINTS-1:0]              up_o,
    output logic [1:0][NUM_ENDPOINTS-1:0][EPOCH_W-1:0] epoch_o,
    output logic [1:0]                                 restarted_o
);

  for (genvar inst = 0; inst < 2; inst++) begin : g_inst
    thr_cfg_t                      cfg;
    thr_pair_t [NUM_ENDPOINTS-1:0] pair;

    always_comb begin
      cfg           = '0;
      cfg.enable    = enable_i[inst];
      cfg.local_ep  = local_ep_i[inst];
      cfg.epoch     = epoch_i[inst];
      cfg.reset_id  = reset_id_i[inst];
      cfg.peer_mask = mask_i[inst];
      cfg.tc_resend = tc_resend_i[inst];
    end

    thr_resync u_resync (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni[inst]),
        .init_done_i         (init_done_i[inst]),
        .cfg_i               (cfg),
        .resync_req_valid_i  (resync_req_valid_i[inst]),
        .resync_req_peer_i   (resync_req_peer_i[inst]),
        .rs_rx_valid_i       (rs_rx_valid_i[inst]),
        .rs_rx_i             (rs_rx_i[inst]),
        .rs_tx_valid_o       (rs_tx_valid_o[inst]),
        .rs_tx_ready_i       (rs_tx_ready_i[inst]),
        .rs_tx_o             (rs_tx_o[inst]),
        .send_restart_valid_o(send_restart_valid_o[inst]),
        .send_restart_ready_i(send_restart_ready_i[inst]),
        .send_restart_peer_o (send_restart_peer_o[inst]),
        .send_restart_done_i (send_restart_done_i[inst]),
        .rx_restart_valid_o  (rx_restart_valid_o[inst]),
        .rx_restart_ready_i  (rx_restart_ready_i[inst]),
        .rx_restart_peer_o   (rx_restart_peer_o[inst]),
        .rx_restart_done_i   (rx_restart_done_i[inst]),
        .pair_o              (pair),
        // verilator lint_off PINCONNECTEMPTY
        .restarting_o        (),
        // verilator lint_on PINCONNECTEMPTY
        .restarted_o         (restarted_o[inst])
    );

    for (genvar peer = 0; peer < NUM_ENDPOINTS; peer++) begin : g_peer
      assign up_o[inst][peer]    = pair[peer].up;
      assign epoch_o[inst][peer] = pair[peer].epoch;
    end
  end

endmodule
