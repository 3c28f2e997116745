`include "thr_assert.svh"

module thr_assembler
  import thr_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  thr_cfg_t            cfg_i,

  input  logic [1:0]          in_valid_i,
  output logic [1:0]          in_ready_o,
  input  thr_copy_t [1:0]     in_copy_i,

  // slot free list
  input  logic                slot_valid_i,
  input  logic [SLOT_W-1:0]   slot_id_i,
  output logic                slot_take_o,

  // retransmit buffer writes
  output logic                row_wr_valid_o,
  input  logic                row_wr_ready_i,
  output thr_row_wr_t         row_wr_o,
  output logic                desc_wr_valid_o,
  input  logic                desc_wr_ready_i,
  output thr_desc_wr_t        desc_wr_o,

  // close queue to the send contexts
  output logic                close_valid_o,
  input  logic                close_ready_i,
  output thr_close_t          close_o,

  output logic                pkt_closed_o
);
endmodule
