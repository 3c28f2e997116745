`include "common/thr_ecc.svh"

// wraps the unit so the test can force the flip masks of both RAMs over many writes
module tb_reorder
  import thr_pkg::*;
#(
    localparam int unsigned DataCodeW = `THR_ECC_CODE_W(ROW_EVENTS * EVENT_W),
    localparam int unsigned LinkCodeW = `THR_ECC_CODE_W(BLOCK_W)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  init_done_i,
    output logic                  init_done_o,
    input  thr_cfg_t              cfg_i,
    input  logic [    TICK_W-1:0] cur_tick_i,
    input  logic                  tick_seen_i,
    input  logic                  adm_valid_i,
    output logic                  adm_ready_o,
    input  thr_rob_adm_t          adm_i,
    output logic                  adm_rsp_valid_o,
    output thr_adm_result_e       adm_rsp_o,
    input  logic [           1:0] ev_valid_i,
    output logic [           1:0] ev_ready_o,
    input  thr_event_t [     1:0] ev_i,
    input  thr_tick_opt_t         closed_i,
    input  logic                  closed_error_i,
    input  logic                  skip_flag_i,
    output logic [    TICK_W-1:0] rel_tick_o,
    output logic                  rob_low_o,
    output logic [    FREE_W-1:0] rob_free_o,
    output logic                  m_axis_tvalid_o,
    input  logic                  m_axis_tready_i,
    output logic [    FLIT_W-1:0] m_axis_tdata_o,
    output logic [FLIT_BYTES-1:0] m_axis_tkeep_o,
    output logic                  m_axis_tlast_o,
    output logic [      TICK_W:0] m_axis_tuser_o,
    output logic [           1:0] delivered_o,
    output logic                  late_event_o,
    output logic                  tick_released_o,
    output logic                  tick_error_o,
    output logic                  ecc_cor_o,
    output logic                  ecc_unc_o,
    output logic                  err_valid_o,
    output thr_err_rec_t          err_rec_o,
    input  logic                  inj_enable_i,
    input  logic [ DataCodeW-1:0] inj_mask_i,
    input  thr_inject_t           inject_i,
    output logic                  inject_done_o,
    input  logic                  link_inj_enable_i,
    input  logic [ LinkCodeW-1:0] link_inj_mask_i
);

  thr_reorder u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      // the test drives init_done_i from init_done_o one cycle late, as the top level does
      .init_done_d_i  (init_done_o),
      .init_done_o    (init_done_o),
      .cfg_i          (cfg_i),
      .cur_tick_i     (cur_tick_i),
      .tick_seen_i    (tick_seen_i),
      .adm_valid_i    (adm_valid_i),
      .adm_ready_o    (adm_ready_o),
      .adm_i          (adm_i),
      .adm_rsp_valid_o(adm_rsp_valid_o),
      .adm_rsp_o      (adm_rsp_o),
      .ev_valid_i     (ev_valid_i),
      .ev_ready_o     (ev_ready_o),
      .ev_i           (ev_i),
      .closed_i       (closed_i),
      .closed_error_i (closed_error_i),
      .skip_flag_i    (skip_flag_i),
      .rel_tick_o     (rel_tick_o),
      .rob_low_o      (rob_low_o),
      .rob_free_o     (rob_free_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .delivered_o    (delivered_o),
      .late_event_o   (late_event_o),
      .tick_released_o(tick_released_o),
      .tick_error_o   (tick_error_o),
      .ecc_cor_o      (ecc_cor_o),
      .ecc_unc_o      (ecc_unc_o),
      .err_valid_o    (err_valid_o),
      .err_rec_o      (err_rec_o),
      .inject_i       (inject_i),
      .inject_done_o  (inject_done_o)
  );

  always @(inj_enable_i or inj_mask_i) begin
    if (inj_enable_i) begin
      force u_dut.u_store.u_data_ram.flip_mask = inj_mask_i;
    end else begin
      release u_dut.u_store.u_data_ram.flip_mask;
    end
  end

  always @(link_inj_enable_i or link_inj_mask_i) begin
    if (link_inj_enable_i) begin
      force u_dut.u_store.u_link_ram.flip_mask = link_inj_mask_i;
    end else begin
      release u_dut.u_store.u_link_ram.flip_mask;
    end
  end

endmodule
