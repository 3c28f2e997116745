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
  localparam int unsigned OneToken = 1 << FracWidth;

  logic [PeakWidth-1:0] peak_level_d, peak_level_q;
  logic [SustainedWidth-1:0] sustained_level_d, sustained_level_q;
  logic [PeakWidth-1:0] peak_cap;
  logic [SustainedWidth-1:0] sustained_cap;
  logic peak_conform, sustained_conform;

  assign peak_cap = {cfg_i.peak_depth, NoFraction};
  assign sustained_cap = {cfg_i.burst, NoFraction};

  // one whole token in each bucket
  assign peak_conform = peak_level_q[PeakWidth-1:FracWidth] != '0;
  assign sustained_conform = sustained_level_q[SustainedWidth-1:FracWidth] != '0;
  assign conform_o = !cfg_i.enable || (peak_conform && sustained_conform);

  // take, refill, then cap
  // Both sums are formed before take_i settles, which arrives late from the port checks.
  always_comb begin
    logic [PeakWidth:0] peak_keep, peak_take;
    logic [SustainedWidth:0] sustained_keep, sustained_take;

    peak_keep = {1'b0, peak_level_q} + (PeakWidth + 1)'(cfg_i.peak_rate);
    peak_take = {1'b0, peak_level_q - PeakWidth'(OneToken)} + (PeakWidth + 1)'(cfg_i.peak_rate);
    sustained_keep = {1'b0, sustained_level_q} + (SustainedWidth + 1)'(cfg_i.sustained_rate);
    sustained_take = {1'b0, sustained_level_q - SustainedWidth'(OneToken)}
        + (SustainedWidth + 1)'(cfg_i.sustained_rate);

    if (take_i) begin
      peak_level_d = (peak_take > {1'b0, peak_cap}) ? peak_cap : peak_take[PeakWidth-1:0];
      sustained_level_d = (sustained_take > {1'b0, sustained_cap}) ? sustained_cap
          : sustained_take[SustainedWidth-1:0];
    end else begin
      peak_level_d = (peak_keep > {1'b0, peak_cap}) ? peak_cap : peak_keep[PeakWidth-1:0];
      sustained_level_d = (sustained_keep > {1'b0, sustained_cap}) ? sustained_cap
          : sustained_keep[SustainedWidth-1:0];
    end

    if (!cfg_i.enable) begin
      peak_level_d = peak_cap;
      sustained_level_d = sustained_cap;
    end
  end

  // Both buckets leave reset at the largest level and are cut to their caps in the first cycle,
  // so they start full whatever the settings.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_level_q <= '1;
      sustained_level_q <= '1;
    end else begin
      peak_level_q <= peak_level_d;
      sustained_level_q <= sustained_level_d;
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(take_conforming, take_i |-> conform_o)
  `THR_ASSERT(peak_capped, $past(rst_ni) |-> peak_level_q <= {$past(cfg_i.peak_depth), NoFraction})
  `THR_ASSERT(sustained_capped, $past(rst_ni) |-> sustained_level_q <= {$past(cfg_i.burst)
                                , NoFraction})
  `THR_ASSERT_KNOWN(take_known, take_i)
  `THR_COVER(peak_empty, cfg_i.enable && !peak_conform)
  `THR_COVER(sustained_empty, cfg_i.enable && !sustained_conform)
  // verilator lint_on SYNCASYNCNET

endmodule
