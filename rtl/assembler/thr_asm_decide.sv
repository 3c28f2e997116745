`include "thr_assert.svh"

// Lane decisions, closes and row writes of one cycle, from registered state.
module thr_asm_decide
  import thr_pkg::*;
  import thr_asm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,

    // lanes
    input thr_copy_t [1:0]               head_i,
    input logic      [1:0]               head_valid_i,
    input logic      [1:0][OPEN_ASM-1:0] match_i,

    // entry state and candidates
    input logic [OPEN_ASM-1:0]                open_i,
    input logic [OPEN_ASM-1:0]                closing_i,
    input logic [OPEN_ASM-1:0][NEVENTS_W-1:0] count_i,
    input logic [OPEN_ASM-1:0]                free_entries_i,
    input logic [OPEN_ASM-1:0]                free_pick_i,
    input logic [ ENTRY_W-1:0]                free_index_i,
    input logic                               free_ready_i,
    input logic                               slot_valid_i,
    input logic                               age_live_i,
    input logic [OPEN_ASM-1:0]                age_candidate_i,
    input logic [OPEN_ASM-1:0]                age_pick_i,
    input logic [ ENTRY_W-1:0]                age_index_i,
    input logic [OPEN_ASM-1:0]                sweep_pick_i,
    input logic [ ENTRY_W-1:0]                sweep_index_i,
    input logic [OPEN_ASM-1:0]                oldest_i,

    // room downstream
    input logic [CLOSE_COUNT_W-1:0] close_count_i,
    input logic [  ROW_COUNT_W-1:0] row_count_i,
    input logic [              1:0] push_pending_i,
    input logic [              1:0] port_pending_i,

    // decisions
    output logic            [         1:0]                consumed_o,
    output logic                                          slot_take_o,
    output logic                                          open_a_o,
    output logic                                          open_b_o,
    output logic                                          age_close_o,
    output logic                                          sweep_close_o,
    output logic            [         1:0]                append_o,
    output logic            [         1:0][ OPEN_ASM-1:0] append_entry_o,
    output logic            [         1:0][  ENTRY_W-1:0] append_index_o,
    output logic            [         1:0][    POS_W-1:0] append_pos_o,
    output logic            [         1:0][ROW_IDX_W-1:0] append_row_o,
    output logic            [OPEN_ASM-1:0]                append_one_o,
    output logic            [OPEN_ASM-1:0]                append_two_o,
    output logic                                          pair_o,
    output logic            [OPEN_ASM-1:0]                close_set_o,
    output logic            [         1:0]                push_valid_o,
    output thr_close_item_t [         1:0]                push_item_o,
    output logic            [         1:0]                port_valid_o,
    output logic            [         1:0][ OPEN_ASM-1:0] port_entry_o,
    output logic            [         1:0][  ENTRY_W-1:0] port_index_o,
    output logic            [         1:0][ROW_IDX_W-1:0] port_row_o,
    output logic            [         1:0][      POS_W:0] port_fill_o
);

  // verilator lint_off UNUSEDSIGNAL
  // events are written by the append stage
  thr_copy_t copy_a;
  thr_copy_t copy_b;
  // verilator lint_on UNUSEDSIGNAL

  assign copy_a = head_i[0];
  assign copy_b = head_i[1];

  // Whether one or two more appends write a row or fill the packet is known per entry
  // from its count, so the lane decisions select flags instead of comparing a selected count.
  logic [         1:0][NEVENTS_W-1:0] match_count;
  logic [         1:0][NEVENTS_W-1:0] match_count_next;
  logic [         1:0]                match_row_one;
  logic [         1:0]                match_full_one;
  logic                               match_row_two;
  logic                               match_full_two;
  logic [OPEN_ASM-1:0]                row_one;
  logic [OPEN_ASM-1:0]                row_two;
  logic [OPEN_ASM-1:0]                full_one;
  logic [OPEN_ASM-1:0]                full_two;

  always_comb begin
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      full_one[entry] = count_i[entry] == NEVENTS_W'(MAX_EVENTS - 1);
      full_two[entry] = count_i[entry] == NEVENTS_W'(MAX_EVENTS - 2);
      row_one[entry]  = count_i[entry][POS_W-1:0] == POS_W'(EVENTS_PER_ROW - 1) || full_one[entry];
      row_two[entry]  = count_i[entry][POS_W-1:0] == POS_W'(EVENTS_PER_ROW - 2) || full_two[entry];
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      match_count[lane] = '0;
      match_count_next[lane] = '0;
      match_row_one[lane] = 1'b0;
      match_full_one[lane] = 1'b0;
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        match_count[lane] |= match_i[lane][entry] ? count_i[entry] : '0;
        match_count_next[lane] |= match_i[lane][entry] ? count_i[entry] + 1'b1 : '0;
        match_row_one[lane] |= match_i[lane][entry] && row_one[entry];
        match_full_one[lane] |= match_i[lane][entry] && full_one[entry];
      end
    end
    match_row_two  = |(match_i[0] & row_two);
    match_full_two = |(match_i[0] & full_two);
  end

  // room downstream
  logic                 decide;
  logic [ROW_COUNT_W:0] row_budget;
  logic [ OPEN_ASM-1:0] partial;

  assign decide = run_i &&
      (CLOSE_COUNT_W + 1)'(close_count_i) + (CLOSE_COUNT_W + 1)'(push_pending_i[0]) +
      (CLOSE_COUNT_W + 1)'(push_pending_i[1]) + 2 <= (CLOSE_COUNT_W + 1)'(CLOSE_SLOTS);

  // row writes that may still be decided this cycle, at most two
  always_comb begin
    logic [ROW_COUNT_W+1:0] used;
    used = (ROW_COUNT_W + 2)'(row_count_i) + (ROW_COUNT_W + 2)'(port_pending_i[0]) +
           (ROW_COUNT_W + 2)'(port_pending_i[1]);
    if (used >= (ROW_COUNT_W + 2)'(ROW_QUEUE_DEPTH)) begin
      row_budget = '0;
    end else if (used + 1 == (ROW_COUNT_W + 2)'(ROW_QUEUE_DEPTH)) begin
      row_budget = (ROW_COUNT_W + 1)'(1);
    end else begin
      row_budget = (ROW_COUNT_W + 1)'(2);
    end
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      partial[entry] = count_i[entry][POS_W-1:0] != '0;
    end
  end

  // lane decisions
  logic                              go_a;
  logic                              go_b;
  logic                              hit_a;
  logic                              hit_b;
  logic                              same_stream;
  logic                              row_a;
  logic                              row_b;
  logic                              full_a;
  logic                              full_b;
  logic                              evict;
  logic                              marker_done;
  logic                              close_row;
  logic                              hit_taken_a;
  logic                              same_taken_b;
  logic                              hit_taken_b;
  logic                              free_taken_b;
  logic [          1:0][ENTRY_W-1:0] match_index;
  logic [  ENTRY_W-1:0]              oldest_index;
  logic [  ENTRY_W-1:0]              close_first_index;
  logic [NEVENTS_W-1:0]              count_after_a;
  logic                              age_row;
  logic                              age_any;
  logic                              age_partial;
  logic                              age_hit_a;
  logic                              age_hit_b;
  logic                              age_match_b;
  logic                              age_found;
  logic                              age_match_a;
  logic                              sweep_row;
  logic                              evict_row;

  assign hit_a = |match_i[0];
  assign match_index[0] = entry_index(match_i[0]);
  assign match_index[1] = entry_index(match_i[1]);
  assign oldest_index = entry_index(oldest_i);
  assign hit_b = |match_i[1];
  assign same_stream = copy_a.stream == copy_b.stream;
  assign count_after_a = match_count_next[0];

  // Reductions of the age candidate are formed from flops and gated last, so that the send-side
  // gate does not sit ahead of the 64-entry ORs on the lane decisions.
  assign age_any = |(open_i & age_candidate_i);
  assign age_partial = |(open_i & age_candidate_i & partial);
  assign age_hit_a = |(open_i & age_candidate_i & match_i[0]);
  assign age_hit_b = |(open_i & age_candidate_i & match_i[1]);
  assign age_found = age_live_i && age_any;
  assign age_row = age_live_i && age_partial;
  assign age_match_a = age_live_i && age_hit_a;
  assign age_match_b = age_live_i && age_hit_b;
  assign sweep_row = |(sweep_pick_i & partial);
  assign evict_row = |(oldest_i & partial);

  always_comb begin
    logic [ROW_COUNT_W:0] rows_taken;
    logic                 age_wanted;
    logic                 wants_row;
    wants_row = 1'b0;
    go_a = 1'b0;
    go_b = 1'b0;
    open_a_o = 1'b0;
    open_b_o = 1'b0;
    row_a = 1'b0;
    row_b = 1'b0;
    full_a = 1'b0;
    full_b = 1'b0;
    evict = 1'b0;
    sweep_close_o = 1'b0;
    marker_done = 1'b0;
    hit_taken_a = 1'b0;
    same_taken_b = 1'b0;
    hit_taken_b = 1'b0;
    free_taken_b = 1'b0;
    append_o = '0;
    append_entry_o = '0;
    append_index_o = '0;
    append_pos_o = '0;
    append_row_o = '0;

    // an entry about to be appended to is closed a cycle later instead
    age_wanted = decide && age_found && !(head_valid_i[0] && copy_a.marker) &&
                 !(head_valid_i[0] && age_match_a);
    age_close_o = age_wanted && (!age_row || row_budget != '0);
    rows_taken = (ROW_COUNT_W + 1)'(age_close_o && age_row);

    // Lane 0 still moves while an age close waits for a row, but the row budget is then empty,
    // so only appends and opens that write no row go ahead of the close.
    if (decide && head_valid_i[0]) begin
      if (copy_a.marker) begin
        if (|open_i) begin
          sweep_close_o = (|sweep_pick_i) && (!sweep_row || row_budget != '0);
          rows_taken = (ROW_COUNT_W + 1)'(sweep_close_o && sweep_row);
        end else begin
          marker_done = 1'b1;
          go_a = 1'b1;
        end
      end else if (hit_a) begin
        wants_row = match_row_one[0];
        if (!wants_row || rows_taken < row_budget) begin
          go_a = 1'b1;
          hit_taken_a = 1'b1;
          row_a = wants_row;
          append_o[0] = 1'b1;
          append_entry_o[0] = match_i[0];
          append_index_o[0] = match_index[0];
          append_pos_o[0] = match_count[0][POS_W-1:0];
          append_row_o[0] = match_count[0][NEVENTS_W-1:POS_W];
          full_a = match_full_one[0];
          rows_taken = rows_taken + (ROW_COUNT_W + 1)'(wants_row);
        end
      end else if (free_ready_i && slot_valid_i) begin
        go_a = 1'b1;
        open_a_o = 1'b1;
        append_o[0] = 1'b1;
        append_entry_o[0] = free_pick_i;
        append_index_o[0] = free_index_i;
      end else if (!(|free_entries_i) && !(|closing_i) && !age_found &&
                   (|(oldest_i & open_i)) && (!evict_row || row_budget != '0)) begin
        evict = 1'b1;
      end
    end

    // Lane 1 follows lane 0 and never opens a second assembler in one cycle. Beside an age close
    // it waits when its entry is the one closing or when it would be a third close. Deferring
    // the close instead would tie it to lane 1, which itself follows the close, and a lane 1
    // that cannot move would hold the close for ever.
    if (go_a && head_valid_i[1] && !copy_a.marker && !copy_b.marker &&
        !(age_close_o && (age_match_b || full_a))) begin
      if (same_stream && open_a_o) begin
        go_b = 1'b1;
        free_taken_b = 1'b1;
        append_o[1] = 1'b1;
        append_entry_o[1] = free_pick_i;
        append_index_o[1] = free_index_i;
        append_pos_o[1] = POS_W'(1);
      end else if (same_stream && !full_a) begin
        wants_row = match_row_two;
        if ((!wants_row || rows_taken < row_budget) && !(age_close_o && match_full_two)) begin
          go_b = 1'b1;
          same_taken_b = 1'b1;
          row_b = wants_row;
          append_o[1] = 1'b1;
          append_entry_o[1] = match_i[0];
          append_index_o[1] = match_index[0];
          append_pos_o[1] = count_after_a[POS_W-1:0];
          append_row_o[1] = count_after_a[NEVENTS_W-1:POS_W];
          full_b = match_full_two;
        end
      end else if (!same_stream && hit_b) begin
        wants_row = match_row_one[1];
        if ((!wants_row || rows_taken < row_budget) && !(age_close_o && match_full_one[1])) begin
          go_b = 1'b1;
          hit_taken_b = 1'b1;
          row_b = wants_row;
          append_o[1] = 1'b1;
          append_entry_o[1] = match_i[1];
          append_index_o[1] = match_index[1];
          append_pos_o[1] = match_count[1][POS_W-1:0];
          append_row_o[1] = match_count[1][NEVENTS_W-1:POS_W];
          full_b = match_full_one[1];
        end
      end else if (!same_stream && !open_a_o && free_ready_i && slot_valid_i) begin
        go_b = 1'b1;
        free_taken_b = 1'b1;
        open_b_o = 1'b1;
        append_o[1] = 1'b1;
        append_entry_o[1] = free_pick_i;
        append_index_o[1] = free_index_i;
      end
    end
  end

  assign consumed_o = {go_b, go_a};
  assign slot_take_o = open_a_o || open_b_o;
  assign pair_o = go_b && same_stream;
  assign close_row = (age_close_o && age_row) || (sweep_close_o && sweep_row) ||
                     (evict && evict_row);

  // The appends of each lane are formed per entry from the taken branches, so that the late lane
  // decisions select among counts added ahead.
  assign append_one_o = (hit_taken_a ? match_i[0] : '0) | (open_a_o ? free_pick_i : '0);
  assign append_two_o = (free_taken_b ? free_pick_i : '0) | (same_taken_b ? match_i[0] : '0) |
                        (hit_taken_b ? match_i[1] : '0);

  // close decisions, in the order age, lane 0, lane 1
  always_comb begin
    logic [ENTRY_W-1:0] second_index;
    logic               first_valid;
    logic               second_valid;
    close_first_index = '0;
    second_index = '0;
    first_valid = 1'b0;
    second_valid = 1'b0;
    push_item_o = '0;
    if (age_close_o) begin
      first_valid = 1'b1;
      close_first_index = age_index_i;
      second_valid = full_a || full_b;
      second_index = full_a ? append_index_o[0] : append_index_o[1];
    end else if (evict) begin
      first_valid = 1'b1;
      close_first_index = oldest_index;
    end else if (sweep_close_o) begin
      first_valid = 1'b1;
      close_first_index = sweep_index_i;
    end else if (full_a) begin
      first_valid = 1'b1;
      close_first_index = append_index_o[0];
      second_valid = full_b;
      second_index = append_index_o[1];
    end else if (full_b) begin
      first_valid = 1'b1;
      close_first_index = append_index_o[1];
    end
    push_valid_o = {second_valid, first_valid || marker_done};
    push_item_o[0].marker = marker_done;
    push_item_o[0].value = marker_done ? copy_a.emit_tick : TICK_W'(close_first_index);
    push_item_o[1].value = TICK_W'(second_index);
  end

  // The entries closed are the same as those pushed above, but formed as one AND-OR per entry
  // from the taken branches. The queue items go to a register, while close_set ends in the
  // entry state and cannot wait for the priority mux.
  assign close_set_o = (age_close_o ? age_pick_i : '0) | (evict ? oldest_i : '0) |
                       (sweep_close_o ? sweep_pick_i : '0) |
                       (hit_taken_a ? match_i[0] & full_one : '0) |
                       (same_taken_b ? match_i[0] & full_two : '0) |
                       (hit_taken_b ? match_i[1] & full_one : '0);

  // row writes, in the order close, lane 0, lane 1
  always_comb begin
    logic [ OPEN_ASM-1:0] entry_sel       [3];
    logic [  ENTRY_W-1:0] index_sel       [3];
    logic [ROW_IDX_W-1:0] row_sel         [3];
    logic [      POS_W:0] fill_sel        [3];
    logic [          2:0] wanted;
    logic [NEVENTS_W-1:0] close_count_sel;
    logic [NEVENTS_W-1:0] age_count;
    logic [NEVENTS_W-1:0] oldest_count;
    logic [NEVENTS_W-1:0] sweep_count;
    age_count = '0;
    oldest_count = '0;
    sweep_count = '0;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      age_count |= age_pick_i[entry] ? count_i[entry] : '0;
      oldest_count |= oldest_i[entry] ? count_i[entry] : '0;
      sweep_count |= sweep_pick_i[entry] ? count_i[entry] : '0;
    end
    wanted = {row_b, row_a, close_row};
    // Only an age, eviction or sweep close writes a row, so the close source is chosen from
    // those three alone and not behind the lane decisions.
    if (age_close_o) begin
      entry_sel[0] = age_pick_i;
      index_sel[0] = age_index_i;
      close_count_sel = age_count;
    end else if (evict) begin
      entry_sel[0] = oldest_i;
      index_sel[0] = oldest_index;
      close_count_sel = oldest_count;
    end else begin
      entry_sel[0] = sweep_pick_i;
      index_sel[0] = sweep_index_i;
      close_count_sel = sweep_count;
    end
    row_sel[0] = close_count_sel[NEVENTS_W-1:POS_W];
    fill_sel[0] = {1'b0, close_count_sel[POS_W-1:0]};
    entry_sel[1] = append_entry_o[0];
    index_sel[1] = append_index_o[0];
    row_sel[1] = append_row_o[0];
    fill_sel[1] = full_a ? (POS_W + 1)'(MAX_EVENTS % EVENTS_PER_ROW) : (POS_W + 1)'(EVENTS_PER_ROW);
    entry_sel[2] = append_entry_o[1];
    index_sel[2] = append_index_o[1];
    row_sel[2] = append_row_o[1];
    fill_sel[2] = full_b ? (POS_W + 1)'(MAX_EVENTS % EVENTS_PER_ROW) : (POS_W + 1)'(EVENTS_PER_ROW);
    port_valid_o = '0;
    port_entry_o = '0;
    port_index_o = '0;
    port_row_o = '0;
    port_fill_o = '0;
    for (int unsigned source = 0; source < 3; source++) begin
      if (wanted[source] && !port_valid_o[0]) begin
        port_valid_o[0] = 1'b1;
        port_entry_o[0] = entry_sel[source];
        port_index_o[0] = index_sel[source];
        port_row_o[0]   = row_sel[source];
        port_fill_o[0]  = fill_sel[source];
      end else if (wanted[source]) begin
        port_valid_o[1] = 1'b1;
        port_entry_o[1] = entry_sel[source];
        port_index_o[1] = index_sel[source];
        port_row_o[1]   = row_sel[source];
        port_fill_o[1]  = fill_sel[source];
      end
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(slot_take_needs_slot, slot_take_o |-> slot_valid_i)
  `THR_ASSERT(age_reductions, age_found == (|age_pick_i) && age_row == (|(age_pick_i & partial)))
  `THR_ASSERT(age_match_reduction, head_valid_i[0] |-> age_match_a == (|(match_i[0] & age_pick_i)))
  `THR_ASSERT(
      appends_per_entry,
      append_one_o == (append_o[0] ? append_entry_o[0] : '0) && append_two_o == (append_o[1] ? append_entry_o[1] : '0))
  `THR_ASSERT(pair_same_entry,
              (append_o[1] && append_entry_o[1] == append_entry_o[0]) == (go_b && same_stream))
  `THR_ASSERT(close_only_open, (close_set_o & ~open_i) == '0)
  `THR_ASSERT(rows_within_budget, 32'(port_valid_o[0]) + 32'(port_valid_o[1]) <= 32'(row_budget))
  `THR_ASSERT(age_close_without_append,
              age_close_o |-> (append_entry_o[0] & age_pick_i) == '0 || !append_o[0])
  `THR_ASSERT(age_close_without_append_b,
              age_close_o |-> (append_entry_o[1] & age_pick_i) == '0 || !append_o[1])
  `THR_ASSERT(closes_per_cycle, !(age_close_o && full_a && full_b))
  `THR_ASSERT(append_only_open, append_o[0] && !open_a_o |-> |(append_entry_o[0] & open_i))
  `THR_COVER(pair_to_one_stream, go_b && same_stream)
  `THR_COVER(evicted, evict)
  `THR_COVER(aged_out, age_close_o)
  `THR_COVER(aged_out_beside_two_lanes, age_close_o && go_b)
  `THR_COVER(lane_b_waits_for_age_close,
             age_close_o && go_a && head_valid_i[1] && !go_b && age_match_b)
  `THR_COVER(stalled_on_slots, head_valid_i[0] && !hit_a && !copy_a.marker && !slot_valid_i)
  // verilator lint_on SYNCASYNCNET

endmodule
