`include "thr_assert.svh"

module thr_regs
  import thr_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            init_done_i,

  // apb4 slave
  input  logic                            psel_i,
  input  logic                            penable_i,
  input  logic                            pwrite_i,
  input  logic [APB_AW-1:0]               paddr_i,
  input  logic [APB_DW-1:0]               pwdata_i,
  input  logic [APB_DW/8-1:0]             pstrb_i,
  input  logic [2:0]                      pprot_i,
  output logic [APB_DW-1:0]               prdata_o,
  output logic                            pready_o,
  output logic                            pslverr_o,

  // settings and status
  output thr_cfg_t                        cfg_o,
  output thr_police_cfg_t [NUM_CORES-1:0] police_cfg_o,
  input  thr_status_t                     status_i,

  // multicast table access
  output logic                            tbl_req_valid_o,
  input  logic                            tbl_req_ready_i,
  output logic                            tbl_req_write_o,
  output logic [MCAST_AW-1:0]             tbl_req_addr_o,
  output logic [NUM_ENDPOINTS-1:0]        tbl_req_data_o,
  input  logic                            tbl_rsp_valid_i,
  input  logic [NUM_ENDPOINTS-1:0]        tbl_rsp_data_i,

  // interrupt sources and flags
  input  logic [NUM_INT-1:0]              int_set_i,
  input  logic [NUM_CORES-1:0]            core_flag_set_i,
  output logic                            irq_o,

  // error log and statistics
  input  logic [NUM_ERR_SRC-1:0]          err_valid_i,
  input  thr_err_rec_t [NUM_ERR_SRC-1:0]  err_rec_i,
  input  thr_stat_inc_t                   stat_inc_i,
  input  logic [NUM_CORES-1:0]            core_drop_valid_i,
  input  thr_drop_cause_e [NUM_CORES-1:0] core_drop_cause_i
);
endmodule
