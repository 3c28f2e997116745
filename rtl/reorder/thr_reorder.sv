`include "thr_assert.svh"

module thr_reorder
  import thr_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 init_done_i,
  output logic                 init_done_o,
  input  thr_cfg_t             cfg_i,
  input  logic [TICK_W-1:0]    cur_tick_i,
  input  logic                 tick_seen_i,

  // admission and events from the receive contexts
  input  logic                 adm_valid_i,
  output logic                 adm_ready_o,
  input  thr_rob_adm_t         adm_i,
  output logic                 adm_rsp_valid_o,
  output thr_adm_result_e      adm_rsp_o,
  input  logic [1:0]           ev_valid_i,
  output logic [1:0]           ev_ready_o,
  input  thr_event_t [1:0]     ev_i,

  // release
  input  thr_tick_opt_t        closed_i,
  output logic [TICK_W-1:0]    rel_tick_o,
  output logic                 rob_low_o,
  output logic [FREE_W-1:0]    rob_free_o,

  // delivery stream
  output logic                 m_axis_tvalid_o,
  input  logic                 m_axis_tready_i,
  output logic [FLIT_W-1:0]    m_axis_tdata_o,
  output logic [FLIT_BYTES-1:0] m_axis_tkeep_o,
  output logic                 m_axis_tlast_o,
  output logic [TICK_W:0]      m_axis_tuser_o,

  // status
  output logic [1:0]           delivered_o,
  output logic                 late_event_o,
  output logic                 tick_released_o,
  output logic                 tick_error_o,
  output logic                 ecc_cor_o,
  output logic                 ecc_unc_o,
  output logic                 err_valid_o,
  output thr_err_rec_t         err_rec_o
);
endmodule
