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
    output logic               group_valid_o,
    input  logic               take_i
);

  localparam int unsigned Groups = ENTRIES / GROUP;
  localparam int unsigned GroupW = $clog2(Groups);
  localparam int unsigned BitW = $clog2(GROUP);

  function automatic logic [GroupW-1:0] lowest_group(input logic [Groups-1:0] groups);
    logic [GroupW-1:0] index;
    index = '0;
    for (int group = Groups - 1; group >= 0; group--) begin
      if (groups[group]) index = GroupW'(group);
    end
    return index;
  endfunction

  logic [Groups-1:0] group_any_q;
  logic [GroupW-1:0] group_q;
  logic              group_valid_q;
  logic [GroupW-1:0] start_q;
  logic [Groups-1:0] from_start_q;

  // rotating pick of the next group after the last one taken
  // The groups at or after the start are masked by a register and searched beside the whole
  // set, which keeps the shift and the adds of a rotation out of the path into group_q.
  logic [Groups-1:0] upper;
  logic [GroupW-1:0] next_group;
  logic              found;

  assign upper = group_any_q & from_start_q;
  assign found = group_any_q != '0;

  always_comb begin
    if (upper != '0) next_group = lowest_group(upper);
    else if (found) next_group = lowest_group(group_any_q);
    else next_group = start_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_any_q <= '0;
      group_q <= '0;
      group_valid_q <= 1'b0;
      start_q <= '0;
      from_start_q <= '1;
    end else begin
      for (int group = 0; group < Groups; group++) begin
        group_any_q[group] <= |pending_i[group*GROUP+:GROUP];
      end
      group_q <= next_group;
      group_valid_q <= found && !take_i;
      if (take_i) begin
        start_q <= group_q + 1'b1;
        for (int group = 0; group < Groups; group++) begin
          from_start_q[group] <= GroupW'(group) > group_q ||
              group_q == GroupW'(Groups - 1);
        end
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

  // A group was chosen, but its bits may have cleared since. This comes straight from a flop,
  // for users that only need to know whether a candidate is likely.
  assign group_valid_o = group_valid_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(take_only_candidate, take_i |-> cand_valid_o)
  `THR_ASSERT(candidate_in_group, cand_valid_o |-> group_valid_o)
  `THR_ASSERT(candidate_pending, cand_valid_o |-> pending_i[cand_o])
  `THR_ASSERT(mask_from_start, from_start_q == ~((Groups'(1) << start_q) - 1'b1))
  // verilator lint_on SYNCASYNCNET

endmodule
