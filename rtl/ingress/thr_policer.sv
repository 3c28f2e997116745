`include "thr_assert.svh"

module thr_policer
  import thr_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  thr_police_cfg_t cfg_i,
    input  logic            take_i,
    output logic            conform_o
);

  localparam int unsigned FracWidth = 16;
  localparam int unsigned PeakWidth = $bits(cfg_i.peak_depth) + FracWidth;
  localparam int unsigned SustainedWidth = $bits(cfg_i.burst) + FracWidth;
  localparam logic [FracWidth-1:0] NoFraction = '0;

  logic [PeakWidth-1:0] peak_level, peak_keep_d, peak_keep_q, peak_take_d, peak_take_q;
  logic [SustainedWidth-1:0] sustained_level;
  logic [SustainedWidth-1:0] sustained_keep_d, sustained_keep_q, sustained_take_d, sustained_take_q;
  logic took_q;
  logic [$bits(cfg_i.peak_rate)-1:0] peak_rate_q;
  logic [$bits(cfg_i.sustained_rate)-1:0] sustained_rate_q;
  logic [PeakWidth-1:0] peak_cap;
  logic [SustainedWidth-1:0] sustained_cap;
  logic peak_conform, sustained_conform;

  assign peak_cap = {cfg_i.peak_depth, NoFraction};
  assign sustained_cap = {cfg_i.burst, NoFraction};

  // Both next levels, with and without the take, are registered, and the take picks one in the
  // next cycle. This keeps take_i, which comes from the event ports, off the adders.
  assign peak_level = took_q ? peak_take_q : peak_keep_q;
  assign sustained_level = took_q ? sustained_take_q : sustained_keep_q;

  // one whole token in each bucket
  assign peak_conform = peak_level[PeakWidth-1:FracWidth] != '0;
  assign sustained_conform = sustained_level[SustainedWidth-1:FracWidth] != '0;
  assign conform_o = !cfg_i.enable || (peak_conform && sustained_conform);

  // take, refill, then cap
  // The next levels are formed from both registered levels and chosen by the registered take
  // only at the end, so the take's fan-out is not ahead of the adders. A take subtracts one
  // token by adding the rate with ones above the fraction, and its result is used only when
  // the bucket held a token. The rates are registered, so a new rate counts from the cycle
  // after it is written, which keeps the settings port off the adders.
  function automatic logic [PeakWidth-1:0] peak_next(input logic [PeakWidth-1:0] level,
                                                     input logic [PeakWidth:0] rate,
                                                     input logic [PeakWidth-1:0] cap);
    logic [PeakWidth:0] sum;
    sum = {1'b0, level} + rate;
    return (sum > {1'b0, cap}) ? cap : sum[PeakWidth-1:0];
  endfunction

  function automatic logic [SustainedWidth-1:0] sustained_next(
      input logic [SustainedWidth-1:0] level, input logic [SustainedWidth:0] rate,
      input logic [SustainedWidth-1:0] cap);
    logic [SustainedWidth:0] sum;
    sum = {1'b0, level} + rate;
    return (sum > {1'b0, cap}) ? cap : sum[SustainedWidth-1:0];
  endfunction

  always_comb begin
    logic [PeakWidth:0] peak_keep_rate, peak_take_rate;
    logic [SustainedWidth:0] sustained_keep_rate, sustained_take_rate;

    peak_keep_rate = (PeakWidth + 1)'(peak_rate_q);
    peak_take_rate = {{(PeakWidth + 1 - FracWidth) {1'b1}}, FracWidth'(peak_rate_q)};
    sustained_keep_rate = (SustainedWidth + 1)'(sustained_rate_q);
    sustained_take_rate = {{(SustainedWidth + 1 - FracWidth) {1'b1}}, FracWidth'(sustained_rate_q)};

    // written as and-or so that synthesis does not share the adders behind a mux
    peak_keep_d = ({PeakWidth{took_q}} & peak_next(peak_take_q, peak_keep_rate, peak_cap)) |
        ({PeakWidth{!took_q}} & peak_next(peak_keep_q, peak_keep_rate, peak_cap));
    peak_take_d = ({PeakWidth{took_q}} & peak_next(peak_take_q, peak_take_rate, peak_cap)) |
        ({PeakWidth{!took_q}} & peak_next(peak_keep_q, peak_take_rate, peak_cap));
    sustained_keep_d = ({SustainedWidth{took_q}} &
                        sustained_next(sustained_take_q, sustained_keep_rate, sustained_cap)) |
        ({SustainedWidth{!took_q}} &
         sustained_next(sustained_keep_q, sustained_keep_rate, sustained_cap));
    sustained_take_d = ({SustainedWidth{took_q}} &
                        sustained_next(sustained_take_q, sustained_take_rate, sustained_cap)) |
        ({SustainedWidth{!took_q}} &
         sustained_next(sustained_keep_q, sustained_take_rate, sustained_cap));

    if (!cfg_i.enable) begin
      peak_keep_d = peak_cap;
      peak_take_d = peak_cap;
      sustained_keep_d = sustained_cap;
      sustained_take_d = sustained_cap;
    end
  end

  // Both buckets leave reset at the largest level and are cut to their caps in the first cycle,
  // so they start full whatever the settings.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_keep_q <= '1;
      peak_take_q <= '1;
      sustained_keep_q <= '1;
      sustained_take_q <= '1;
      took_q <= 1'b0;
      peak_rate_q <= '0;
      sustained_rate_q <= '0;
    end else begin
      peak_keep_q <= peak_keep_d;
      peak_take_q <= peak_take_d;
      sustained_keep_q <= sustained_keep_d;
      sustained_take_q <= sustained_take_d;
      took_q <= take_i;
      peak_rate_q <= cfg_i.peak_rate;
      sustained_rate_q <= cfg_i.sustained_rate;
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(take_conforming, take_i |-> conform_o)
  `THR_ASSERT_PAST(peak_capped, 1, peak_level <= {$past(cfg_i.peak_depth), NoFraction})
  `THR_ASSERT_PAST(sustained_capped, 1, sustained_level <= {$past(cfg_i.burst), NoFraction})
  `THR_ASSERT_KNOWN(take_known, take_i)
  `THR_COVER(peak_empty, cfg_i.enable && !peak_conform)
  `THR_COVER(sustained_empty, cfg_i.enable && !sustained_conform)
  // verilator lint_on SYNCASYNCNET

endmodule
