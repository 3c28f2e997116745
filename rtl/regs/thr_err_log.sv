`include "thr_assert.svh"

module thr_err_log
  import thr_pkg::*;
#(
    parameter int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1),
    parameter int unsigned LOG_OVF_W   = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // reports
    input logic         [NUM_ERR_SRC-1:0] err_valid_i,
    input thr_err_rec_t [NUM_ERR_SRC-1:0] err_rec_i,
    input logic         [NUM_ERR_SRC-1:0][ERR_LOST_W-1:0] err_lost_i,

    // software side
    input  logic                           pop_i,
    input  logic                           clear_overflow_i,
    output thr_err_rec_t                   head_o,
    output logic         [LOG_COUNT_W-1:0] count_o,
    output logic         [  LOG_OVF_W-1:0] overflow_o,

    // interrupt sources
    output logic logged_o,
    output logic lost_o
);

  localparam int unsigned RecW = $bits(thr_err_rec_t);
  localparam int unsigned SrcCountW = $clog2(NUM_ERR_SRC * (1 << ERR_LOST_W) + 1);
  // The sum is wide enough for a full count plus every source's losses of one cycle, also
  // when the count is built narrower than the loss count.
  localparam int unsigned OvfSumW = (LOG_OVF_W > SrcCountW ? LOG_OVF_W : SrcCountW) + 1;
  localparam logic [LOG_OVF_W-1:0] OvfMax = '1;
  localparam logic [OvfSumW-1:0] OvfSumMax = OvfSumW'(OvfMax);

  logic                         push_valid;
  logic                         push_ready;
  thr_err_rec_t                 push_rec;
  logic                         pop_valid;
  logic         [     RecW-1:0] pop_data;
  logic         [SrcCountW-1:0] reports;
  logic         [SrcCountW-1:0] lost;
  logic         [  OvfSumW-1:0] overflow_sum;
  logic         [LOG_OVF_W-1:0] overflow_d;
  logic         [LOG_OVF_W-1:0] overflow_q;

  // lowest source wins
  always_comb begin
    push_rec = '0;
    for (int src = NUM_ERR_SRC - 1; src >= 0; src--) begin
      if (err_valid_i[src]) begin
        push_rec = err_rec_i[src];
      end
    end
  end

  assign push_valid = |err_valid_i;

  thr_fifo #(
      .WIDTH(RecW),
      .DEPTH(LOG_DEPTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_rec),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_i),
      .pop_data_o  (pop_data),
      .count_o     (count_o)
  );

  assign head_o = pop_valid ? thr_err_rec_t'(pop_data) : '0;

  // overflow count, a loss in the clearing cycle counts after the clear
  always_comb begin
    reports = '0;
    for (int src = 0; src < NUM_ERR_SRC; src++) begin
      reports = reports + SrcCountW'(err_valid_i[src]) + SrcCountW'(err_lost_i[src]);
    end
  end

  assign lost = (push_valid && push_ready) ? reports - 1'b1 : reports;
  assign overflow_sum = (clear_overflow_i ? '0 : OvfSumW'(overflow_q)) + OvfSumW'(lost);
  assign overflow_d = (overflow_sum > OvfSumMax) ? OvfMax : overflow_sum[LOG_OVF_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= '0;
    end else begin
      overflow_q <= overflow_d;
    end
  end

  assign overflow_o = overflow_q;
  assign logged_o = push_valid && push_ready;
  assign lost_o = lost != '0;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(log_never_overflows, count_o <= LOG_COUNT_W'(LOG_DEPTH))
  `THR_ASSERT(log_full_refuses, push_valid && count_o == LOG_COUNT_W'(LOG_DEPTH) |-> !push_ready)
  `THR_ASSERT_PAST(overflow_saturates, 1,
                   $past(overflow_q == OvfMax && !clear_overflow_i) |-> overflow_q == OvfMax)
  `THR_ASSERT_PAST(overflow_counts_losses, 1,
                   $past(!clear_overflow_i && overflow_q != OvfMax) |-> overflow_q == $past(overflow_q)
                   + LOG_OVF_W'($past(lost)) || overflow_q == OvfMax)
  `THR_ASSERT(empty_head_zero, !pop_valid |-> head_o == '0)
  `THR_ASSERT_KNOWN(err_valid_known, err_valid_i)
  `THR_COVER(log_full_report, push_valid && !push_ready)
  `THR_COVER(log_several_sources, reports > SrcCountW'(1))
  `THR_COVER(report_and_pop_when_full, push_valid && pop_i && !push_ready)
  `THR_COVER(loss_while_clearing, clear_overflow_i && lost != '0)
  // verilator lint_on SYNCASYNCNET

endmodule
