`include "thr_assert.svh"

module thr_send
  import thr_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic                init_done_i,
  output logic                init_done_o,
  input  thr_cfg_t            cfg_i,

  // slot free list and writes from the assembler
  output logic                slot_valid_o,
  output logic [SLOT_W-1:0]   slot_id_o,
  input  logic                slot_take_i,
  input  logic                row_wr_valid_i,
  output logic                row_wr_ready_o,
  input  thr_row_wr_t         row_wr_i,
  input  logic                desc_wr_valid_i,
  output logic                desc_wr_ready_o,
  input  thr_desc_wr_t        desc_wr_i,

  // close queue
  input  logic                close_valid_i,
  output logic                close_ready_o,
  input  thr_close_t          close_i,

  // acknowledgments from the receive side
  input  logic                ack_valid_i,
  output logic                ack_ready_o,
  input  thr_ack_in_t         ack_i,

  // transmit queues
  output logic                newq_valid_o,
  input  logic                newq_ready_i,
  output thr_txq_entry_t      newq_o,
  output logic                retxq_valid_o,
  input  logic                retxq_ready_i,
  output thr_txq_entry_t      retxq_o,

  // packet read for the framer
  input  logic                rd_req_valid_i,
  output logic                rd_req_ready_o,
  input  logic [SLOT_W-1:0]   rd_req_slot_i,
  output logic                rd_info_valid_o,
  input  logic                rd_info_ready_i,
  output thr_pkt_info_t       rd_info_o,
  output logic                rd_flit_valid_o,
  input  logic                rd_flit_ready_i,
  output logic [FLIT_W-1:0]   rd_flit_o,

  // tick-close support
  output logic                chg_valid_o,
  output logic [STREAM_W-1:0] chg_stream_o,
  output logic                mark_valid_o,
  output logic [TICK_W-1:0]   mark_tick_o,
  input  logic                seq_rd_valid_i,
  output logic                seq_rd_ready_o,
  input  logic [STREAM_W-1:0] seq_rd_stream_i,
  output logic                seq_rsp_valid_o,
  output logic [SEQ_W-1:0]    seq_rsp_seq_o,

  // status
  output logic [SLOT_W:0]     free_slots_o,
  output logic                timeout_o,
  output logic                stream_fail_o,
  output logic                ecc_cor_o,
  output logic                ecc_unc_o,
  output logic                err_valid_o,
  output thr_err_rec_t        err_rec_o
);
endmodule
