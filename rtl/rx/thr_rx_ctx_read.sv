`include "thr_assert.svh"

module thr_rx_ctx_read
  import thr_pkg::*;
  import thr_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input thr_pair_t [NUM_ENDPOINTS-1:0] pair_i,

    // granted operation
    input  logic       issue_valid_i,
    input  thr_rx_op_t issue_op_i,
    output logic       issue_stall_o,

    // S2 register
    input  logic        r2_stall_i,
    output logic        r2_valid_o,
    output thr_rx_op_t  r2_op_o,
    output thr_rx_ctx_t r2_ctx_o,
    output logic        r2_stale_o,
    output logic        r2_forward_o,

    // S4 write
    input logic                       write_valid_i,
    input logic        [RX_CTX_W-1:0] write_ctx_i,
    input thr_rx_ctx_t                write_word_i,

    // status
    output logic                       ecc_cor_o,
    output logic                       ecc_unc_o,
    output logic        [RX_CTX_W-1:0] ecc_addr_o,
    input  thr_inject_t                inject_i,
    output logic                       inject_done_o
);

  logic                       r0_valid_q;
  thr_rx_op_t                 r0_op_q;
  logic                       r1_valid_q;
  thr_rx_op_t                 r1_op_q;
  logic                       r1_held_q;
  thr_rx_ctx_t                r1_hold_q;
  logic                       r2_valid_q;
  thr_rx_op_t                 r2_op_q;
  thr_rx_ctx_t                r2_ctx_q;
  logic                       r2_stale_q;
  logic                       wb_valid_q;
  logic        [RX_CTX_W-1:0] wb_ctx_q;
  thr_rx_ctx_t                wb_word_q;
  logic                       r0_stall;
  logic                       r1_stall;

  // issue register
  // The granted operation is registered before the read, because the read address fans out to
  // every macro of the array.
  assign r0_stall = r0_valid_q && r1_stall;
  assign issue_stall_o = r0_stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r0_valid_q <= 1'b0;
      r0_op_q <= '0;
    end else if (!r0_stall) begin
      r0_valid_q <= issue_valid_i;
      r0_op_q <= issue_op_i;
    end
  end

  // stage 0: RAM read
  // The read repeats while the operation waits here, so the macro pins see only flops.
  thr_rx_ctx_t ram_rd_data;
  logic        ram_cor;
  logic        ram_unc;

  thr_ecc_ram #(
      .WORDS   (NUM_RX_CTX),
      .WIDTH   (CTX_WORD_W),
      .TWO_PORT(1)
  ) u_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(init_done_o),
      .rd_req_i   (r0_valid_q),
      .rd_addr_i  (r0_op_q.ctx),
      .rd_data_o  (ram_rd_data),
      .wr_req_i   (write_valid_i),
      .wr_addr_i  (write_ctx_i),
      .wr_data_i  (write_word_i),
      .err_cor_o  (ram_cor),
      .err_unc_o  (ram_unc),
      .err_addr_o (ecc_addr_o),
      .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_RX_CTX),
      .inj_two_i  (inject_i.two_bits),
      .inj_done_o (inject_done_o)
  );

  // stage 1: read returns, picks up writes the read missed
  // A waiting operation keeps its word in r1_hold_q, since the array is already reading for the
  // operation behind it.
  logic        s4_hits_r1;
  logic        wb_hits_r1;
  logic        ram_used;
  thr_pair_t   s1_pair;
  logic        s1_stale;
  thr_rx_ctx_t lost_word;
  thr_rx_ctx_t r1_word;
  thr_rx_ctx_t r2_load;

  assign s4_hits_r1 = write_valid_i && write_ctx_i == r1_op_q.ctx;
  assign wb_hits_r1 = wb_valid_q && wb_ctx_q == r1_op_q.ctx;
  assign r2_forward_o = write_valid_i && write_ctx_i == r2_op_q.ctx;
  assign r1_stall = r1_valid_q && r2_valid_q && r2_stall_i;

  // An uncorrectable word is replaced by a lost context as it is read, and only a read that the
  // operation uses is counted, since a waiting operation reads its word again every cycle.
  assign ram_used = r1_valid_q && !r1_held_q && !wb_hits_r1 && !s4_hits_r1;
  assign ecc_cor_o = ram_used && ram_cor;
  assign ecc_unc_o = ram_used && ram_unc;
  assign s1_pair = pair_i[r1_op_q.ctx[RX_CTX_W-1:CORE_W]];
  assign s1_stale = !s1_pair.up || r1_op_q.epoch != s1_pair.epoch;

  always_comb begin
    lost_word = '0;
    lost_word.lost = 1'b1;
  end

  always_comb begin
    if (r1_held_q) r1_word = r1_hold_q;
    else if (wb_hits_r1) r1_word = wb_word_q;
    else if (ram_unc) r1_word = lost_word;
    else r1_word = ram_rd_data;
  end

  assign r2_load = s4_hits_r1 ? write_word_i : r1_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_op_q <= '0;
      r1_held_q <= 1'b0;
      r1_hold_q <= '0;
      r2_valid_q <= 1'b0;
      r2_op_q <= '0;
      r2_ctx_q <= '0;
      r2_stale_q <= 1'b0;
    end else begin
      r1_held_q <= r1_stall;
      if (r1_stall) r1_hold_q <= r2_load;
      if (!r1_stall) begin
        r1_valid_q <= r0_valid_q;
        r1_op_q <= r0_op_q;
      end
      if (r2_stall_i) begin
        if (r2_forward_o) r2_ctx_q <= write_word_i;
      end else begin
        r2_valid_q <= r1_valid_q;
        r2_op_q <= r1_op_q;
        r2_ctx_q <= r2_load;
        r2_stale_q <= s1_stale;
      end
    end
  end

  assign r2_valid_o = r2_valid_q;
  assign r2_op_o = r2_op_q;
  assign r2_ctx_o = r2_ctx_q;
  assign r2_stale_o = r2_stale_q;

  // last write, for the read that missed it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_ctx_q   <= '0;
      wb_word_q  <= '0;
    end else begin
      wb_valid_q <= write_valid_i;
      wb_ctx_q   <= write_ctx_i;
      wb_word_q  <= write_word_i;
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(stall_only_valid, r2_stall_i |-> r2_valid_q)
  `THR_COVER(held_word_forwarded, r1_held_q && s4_hits_r1)
  `THR_COVER(issue_waits, r0_stall)
  `THR_COVER(forward_from_write, r2_valid_q && r2_forward_o)
  // verilator lint_on SYNCASYNCNET

endmodule
