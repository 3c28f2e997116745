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

  function automatic logic [BitW-1:0] lowest_entry(input logic [GROUP-1:0] entries);
    logic [BitW-1:0] index;
    index = '0;
    for (int position = GROUP - 1; position >= 0; position--) begin
      if (entries[position]) index = BitW'(position);
    end
    return index;
  endfunction

  // entries after the one taken last, every entry after the last one
  function automatic logic [GROUP-1:0] entries_after(input logic [BitW-1:0] taken);
    logic [GROUP-1:0] mask;
    for (int position = 0; position < GROUP; position++) begin
      mask[position] = BitW'(position) > taken || taken == BitW'(GROUP - 1);
    end
    return mask;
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

  // last entry taken from each group
  // A take is registered and written one cycle later, which keeps take_i off the enables of
  // the whole table. The cycle after a take offers nothing, so the pending write is applied
  // here in time for the next offer.
  logic [Groups-1:0][BitW-1:0] last_q;
  logic [Groups-1:0][BitW-1:0] last;
  logic                        taken_q;
  logic [  GroupW-1:0]         taken_group_q;
  logic [    BitW-1:0]         taken_entry_q;
  logic [   GROUP-1:0]         after_last_q;
  logic [    BitW-1:0]         entry;

  always_comb begin
    last = last_q;
    if (taken_q) last[taken_group_q] = taken_entry_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_any_q <= '0;
      group_q <= '0;
      group_valid_q <= 1'b0;
      start_q <= '0;
      from_start_q <= '1;
      last_q <= {Groups{BitW'(GROUP - 1)}};
      taken_q <= 1'b0;
      taken_group_q <= '0;
      taken_entry_q <= '0;
      after_last_q <= '1;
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

      taken_q <= take_i;
      taken_group_q <= group_q;
      taken_entry_q <= entry;
      last_q <= last;
      after_last_q <= entries_after(last[next_group]);
    end
  end

  // first pending entry of the chosen group after the one taken last
  logic [GROUP-1:0] bits;
  logic [GROUP-1:0] bits_after;

  assign bits = pending_i[group_q*GROUP+:GROUP];
  assign bits_after = bits & after_last_q;
  assign entry = bits_after != '0 ? lowest_entry(bits_after) : lowest_entry(bits);

  assign cand_valid_o = group_valid_q && bits != '0;
  assign cand_o = {group_q, entry};

  // A group was chosen, but its bits may have cleared since. This comes straight from a flop,
  // for users that only need to know whether a candidate is likely.
  assign group_valid_o = group_valid_q;

  // checks
`ifndef SYNTHESIS
  // entries that lie after the last take and before the candidate, in rotation
  function automatic logic [GROUP-1:0] entries_skipped(input logic [BitW-1:0] taken,
                                                       input logic [BitW-1:0] picked);
    logic [GROUP-1:0] mask;
    for (int position = 0; position < GROUP; position++) begin
      mask[position] = BitW'(BitW'(position) - taken - 1'b1) < BitW'(picked - taken - 1'b1);
    end
    return mask;
  endfunction
`endif

  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(take_only_candidate, take_i |-> cand_valid_o)
  `THR_ASSERT(candidate_in_group, cand_valid_o |-> group_valid_o)
  `THR_ASSERT(candidate_pending, cand_valid_o |-> pending_i[cand_o])
  `THR_ASSERT(mask_from_start, from_start_q == ~((Groups'(1) << start_q) - 1'b1))
  `THR_ASSERT(mask_after_last, after_last_q == entries_after(last_q[group_q]))
  `THR_ASSERT(candidate_first_after_last,
              cand_valid_o |-> (bits & entries_skipped(last_q[group_q], entry)) == '0)
  `THR_ASSERT_PAST(no_offer_after_take, 1, $past(take_i) |-> !cand_valid_o)

  for (genvar group = 0; group < Groups; group++) begin : g_last_check
    `THR_ASSERT_PAST(last_moves_on_take, 2,
                     last_q[group] == ($past(take_i, 2) && $past(group_q, 2) == GroupW'(group) ?
                                       $past(entry, 2) : $past(last_q[group])))
  end
  // verilator lint_on SYNCASYNCNET

endmodule
