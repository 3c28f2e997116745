// renames the apb ports for the bus driver and flattens the structs so that the testbench
// does not depend on their layout
module tb_regs
  import thr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // apb
    input  logic                s_apb_psel,
    input  logic                s_apb_penable,
    input  logic                s_apb_pwrite,
    input  logic [  APB_AW-1:0] s_apb_paddr,
    input  logic [  APB_DW-1:0] s_apb_pwdata,
    input  logic [APB_DW/8-1:0] s_apb_pstrb,
    input  logic [         2:0] s_apb_pprot,
    output logic [  APB_DW-1:0] s_apb_prdata,
    output logic                s_apb_pready,
    output logic                s_apb_pslverr,

    // settings
    output logic                           cfg_enable_o,
    output logic [    WIRE_EP_W-1:0]       cfg_local_ep_o,
    output logic [      EPOCH_W-1:0]       cfg_epoch_o,
    output logic [   RESET_ID_W-1:0]       cfg_reset_id_o,
    output logic [    NUM_CORES-1:0]       cfg_core_enable_o,
    output logic [NUM_ENDPOINTS-1:0]       cfg_sub_mask_o,
    output logic [NUM_ENDPOINTS-1:0]       cfg_peer_mask_o,
    output logic [             15:0]       cfg_base_timeout_o,
    output logic [              3:0]       cfg_ack_count_o,
    output logic [              7:0]       cfg_ack_age_o,
    output logic [             15:0]       cfg_nak_holdoff_o,
    output logic [             15:0]       cfg_tc_resend_o,
    output logic [             23:0]       cfg_tick_timeout_o,
    output logic [       FREE_W-1:0]       cfg_rnr_threshold_o,
    output logic [      PAUSE_W-1:0]       cfg_rnr_pause_o,
    output logic [       FREE_W-1:0]       cfg_rob_reserve_o,
    output logic [             23:0]       cfg_silence_timeout_o,
    output logic [              9:0]       cfg_low_mark_o,
    output logic [    NUM_CORES-1:0]       police_enable_o,
    output logic [    NUM_CORES-1:0][ 7:0] police_peak_depth_o,
    output logic [    NUM_CORES-1:0][11:0] police_burst_o,
    output logic [    NUM_CORES-1:0][15:0] police_peak_rate_o,
    output logic [    NUM_CORES-1:0][15:0] police_sustained_rate_o,

    // status
    input logic                     status_init_done_i,
    input logic                     status_tick_seen_i,
    input logic [       TICK_W-1:0] status_cur_tick_i,
    input logic [       TICK_W-1:0] status_release_tick_i,
    input logic [       CREDIT_W:0] status_vc0_credits_i,
    input logic [       CREDIT_W:0] status_vc1_credits_i,
    input logic [         SLOT_W:0] status_free_slots_i,
    input logic [       FREE_W-1:0] status_rob_free_i,
    input logic [NUM_ENDPOINTS-1:0] status_pair_up_i,

    // table
    output logic                     tbl_req_valid_o,
    input  logic                     tbl_req_ready_i,
    output logic                     tbl_req_write_o,
    output logic [     MCAST_AW-1:0] tbl_req_addr_o,
    output logic [NUM_ENDPOINTS-1:0] tbl_req_data_o,
    input  logic                     tbl_rsp_valid_i,
    input  logic [NUM_ENDPOINTS-1:0] tbl_rsp_data_i,

    // interrupts, log and statistics
    input  logic [    NUM_INT-1:0]                 int_set_i,
    input  logic [  NUM_CORES-1:0]                 core_flag_set_i,
    output logic                                   irq_o,
    input  logic [NUM_ERR_SRC-1:0]                 err_valid_i,
    input  logic [NUM_ERR_SRC-1:0][ERR_LOST_W-1:0] err_lost_i,
    input  logic [NUM_ERR_SRC-1:0][           4:0] err_cause_i,
    input  logic [NUM_ERR_SRC-1:0][  LOG_ID_W-1:0] err_id_i,
    input  logic [NUM_ERR_SRC-1:0][    TICK_W-1:0] err_tick_i,
    input  logic [  NUM_STATS-1:0][STAT_INC_W-1:0] stat_inc_i,
    input  logic [  NUM_CORES-1:0]                 core_drop_valid_i,
    input  logic [  NUM_CORES-1:0][           1:0] core_drop_cause_i,

    // error injection
    output logic       inject_armed_o,
    output logic [3:0] inject_mem_o,
    output logic       inject_two_o,
    input  logic       inject_done_i,

    // software requests
    output logic                stream_clear_valid_o,
    output logic [STREAM_W-1:0] stream_clear_stream_o,
    output logic                resync_req_valid_o,
    output logic [    EP_W-1:0] resync_req_peer_o
);

  thr_cfg_t                          cfg;
  thr_police_cfg_t [  NUM_CORES-1:0] police_cfg;
  thr_status_t                       status;
  thr_err_rec_t    [NUM_ERR_SRC-1:0] err_rec;
  thr_drop_cause_e [  NUM_CORES-1:0] drop_cause;
  thr_inject_t                       inject;

  always_comb begin
    for (int src = 0; src < NUM_ERR_SRC; src++) begin
      err_rec[src].cause = thr_err_cause_e'(err_cause_i[src]);
      err_rec[src].id    = err_id_i[src];
      err_rec[src].tick  = err_tick_i[src];
    end
    for (int core = 0; core < NUM_CORES; core++) begin
      drop_cause[core]              = thr_drop_cause_e'(core_drop_cause_i[core]);
      police_enable_o[core]         = police_cfg[core].enable;
      police_peak_depth_o[core]     = police_cfg[core].peak_depth;
      police_burst_o[core]          = police_cfg[core].burst;
      police_peak_rate_o[core]      = police_cfg[core].peak_rate;
      police_sustained_rate_o[core] = police_cfg[core].sustained_rate;
    end
  end

  assign status.init_done    = status_init_done_i;
  assign status.tick_seen    = status_tick_seen_i;
  assign status.cur_tick     = status_cur_tick_i;
  assign status.release_tick = status_release_tick_i;
  assign status.vc0_credits  = status_vc0_credits_i;
  assign status.vc1_credits  = status_vc1_credits_i;
  assign status.free_slots   = status_free_slots_i;
  assign status.rob_free     = status_rob_free_i;
  assign status.pair_up      = status_pair_up_i;

  assign inject_armed_o      = inject.armed;
  assign inject_mem_o        = inject.mem;
  assign inject_two_o        = inject.two_bits;

  assign cfg_enable_o        = cfg.enable;
  assign cfg_local_ep_o      = cfg.local_ep;
  assign cfg_epoch_o         = cfg.epoch;
  assign cfg_reset_id_o      = cfg.reset_id;
  assign cfg_core_enable_o   = cfg.core_enable;
  assign cfg_sub_mask_o      = cfg.sub_mask;
  assign cfg_peer_mask_o     = cfg.peer_mask;
  assign cfg_base_timeout_o  = cfg.base_timeout;
  assign cfg_ack_count_o     = cfg.ack_count;
  assign cfg_ack_age_o       = cfg.ack_age;
  assign cfg_nak_holdoff_o   = cfg.nak_holdoff;
  assign cfg_tc_resend_o     = cfg.tc_resend;
  assign cfg_tick_timeout_o  = cfg.tick_timeout;
  assign cfg_rnr_threshold_o = cfg.rnr_threshold;
  assign cfg_rnr_pause_o     = cfg.rnr_pause;
  assign cfg_rob_reserve_o   = cfg.rob_reserve;
  assign cfg_silence_timeout_o = cfg.silence_timeout;
  assign cfg_low_mark_o      = cfg.low_mark;

  thr_regs u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_i          (init_done_i),
      .psel_i               (s_apb_psel),
      .penable_i            (s_apb_penable),
      .pwrite_i             (s_apb_pwrite),
      .paddr_i              (s_apb_paddr),
      .pwdata_i             (s_apb_pwdata),
      .pstrb_i              (s_apb_pstrb),
      .pprot_i              (s_apb_pprot),
      .prdata_o             (s_apb_prdata),
      .pready_o             (s_apb_pready),
      .pslverr_o            (s_apb_pslverr),
      .cfg_o                (cfg),
      .police_cfg_o         (police_cfg),
      .status_i             (status),
      .tbl_req_valid_o      (tbl_req_valid_o),
      .tbl_req_ready_i      (tbl_req_ready_i),
      .tbl_req_write_o      (tbl_req_write_o),
      .tbl_req_addr_o       (tbl_req_addr_o),
      .tbl_req_data_o       (tbl_req_data_o),
      .tbl_rsp_valid_i      (tbl_rsp_valid_i),
      .tbl_rsp_data_i       (tbl_rsp_data_i),
      .int_set_i            (int_set_i),
      .core_flag_set_i      (core_flag_set_i),
      .irq_o                (irq_o),
      .err_valid_i          (err_valid_i),
      .err_rec_i            (err_rec),
      .err_lost_i           (err_lost_i),
      .stat_inc_i           (stat_inc_i),
      .core_drop_valid_i    (core_drop_valid_i),
      .core_drop_cause_i    (drop_cause),
      .inject_o             (inject),
      .inject_done_i        (inject_done_i),
      .stream_clear_valid_o (stream_clear_valid_o),
      .stream_clear_stream_o(stream_clear_stream_o),
      .resync_req_valid_o   (resync_req_valid_o),
      .resync_req_peer_o    (resync_req_peer_o)
  );

endmodule
