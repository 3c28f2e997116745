`include "thr_assert.svh"

module thr_rx_scan #(
    parameter  int unsigned ENTRIES = 2048,
    parameter  int unsigned GROUP   = 32,
    localparam int unsigned IndexW  = $clog2(ENTRIES)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [ENTRIES-1:0] pending_i,
    output logic               cand_valid_o,
    output logic [ IndexW-1:0] cand_o,
    input  logic               take_i
);

  localparam int unsigned Groups = ENTRIES / GROUP;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned BitW = $clog2(GROUP);

  logic [Groups-1:0] group_any_q;
  logic [GroupW-1:0] group_q;
  logic              group_valid_q;
  logic [GroupW-1:0] last_q;

  // rotating pick of the next group after the last one taken
  logic [Groups-1:0] rotated;
  logic [GroupW-1:0] offset;
  logic              found;

  assign rotated = Groups'({group_any_q, group_any_q} >> (last_q + 1'b1));

  always_comb begin
    offset = '0;
    found  = 1'b0;
    for (int index = Groups - 1; index >= 0; index--) begin
      if (rotated[index]) begin
        offset = GroupW'(index);
        found  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_any_q <= '0;
      group_q <= '0;
      group_valid_q <= 1'b0;
      last_q <= '1;
    end else begin
      for (int group = 0; group < Groups; group++) begin
        group_any_q[group] <= |pending_i[group*GROUP+:GROUP];
      end
      group_q <= last_q + 1'b1 + offset;
      group_valid_q <= found && !take_i;
      if (take_i) begin
        last_q <= group_q;
      end
    end
  end

  // lowest pending entry of the chosen group
  logic [GROUP-1:0] bits;
  logic [ BitW-1:0] low;

  assign bits = pending_i[group_q*GROUP+:GROUP];

  always_comb begin
    low = '0;
    for (int index = GROUP - 1; index >= 0; index--) begin
      if (bits[index]) begin
        low = BitW'(index);
      end
    end
  end

  assign cand_valid_o = group_valid_q && bits != '0;
  assign cand_o = {group_q, low};

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(take_only_candidate, take_i |-> cand_valid_o)
  `THR_ASSERT(candidate_pending, cand_valid_o |-> pending_i[cand_o])
  // verilator lint_on SYNCASYNCNET

endmodule
