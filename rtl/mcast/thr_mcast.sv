`include "thr_assert.svh"

module thr_mcast
  import thr_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       init_done_i,
  output logic                       init_done_o,
  input  thr_cfg_t                   cfg_i,

  input  logic [1:0]                 in_valid_i,
  output logic [1:0]                 in_ready_o,
  input  thr_ing_entry_t [1:0]       in_entry_i,

  output logic [1:0]                 out_valid_o,
  input  logic [1:0]                 out_ready_i,
  output thr_copy_t [1:0]            out_copy_o,

  // table access from the registers
  input  logic                       tbl_req_valid_i,
  output logic                       tbl_req_ready_o,
  input  logic                       tbl_req_write_i,
  input  logic [MCAST_AW-1:0]        tbl_req_addr_i,
  input  logic [NUM_ENDPOINTS-1:0]   tbl_req_data_i,
  output logic                       tbl_rsp_valid_o,
  output logic [NUM_ENDPOINTS-1:0]   tbl_rsp_data_o,

  output logic [1:0]                 copies_o,
  output logic [1:0]                 empty_map_o,
  output logic                       ecc_cor_o,
  output logic                       ecc_unc_o,
  output logic                       err_valid_o,
  output thr_err_rec_t               err_rec_o
);
endmodule
