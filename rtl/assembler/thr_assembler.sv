`include "thr_assert.svh"

module thr_assembler
  import thr_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // no setting applies to the assembler
    input thr_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic      [1:0] in_valid_i,
    output logic      [1:0] in_ready_o,
    input  thr_copy_t [1:0] in_copy_i,

    // slot free list
    input  logic              slot_valid_i,
    input  logic [SLOT_W-1:0] slot_id_i,
    output logic              slot_take_o,
    input  logic              age_hold_i,

    // retransmit buffer writes
    output logic         row_wr_valid_o,
    input  logic         row_wr_ready_i,
    output thr_row_wr_t  row_wr_o,
    output logic         desc_wr_valid_o,
    input  logic         desc_wr_ready_i,
    output thr_desc_wr_t desc_wr_o,

    // close queue to the send contexts
    output logic       close_valid_o,
    input  logic       close_ready_i,
    output thr_close_t close_o,

    output logic pkt_closed_o
);

  localparam int unsigned EntryWidth = $clog2(OPEN_ASM);
  localparam int unsigned RowEvents = ROW_W / EVENT_W;
  localparam int unsigned PosWidth = $clog2(RowEvents);
  localparam int unsigned Staged = RowEvents - 1;
  localparam int unsigned AgeWidth = $clog2(ASM_AGE_LIMIT + 1);
  localparam int unsigned CloseBankDepth = OPEN_ASM / 2 + 2;
  localparam int unsigned CloseSlots = 2 * CloseBankDepth;
  localparam int unsigned CloseCountWidth = $clog2(CloseSlots + 1);
  localparam int unsigned RowQueueDepth = 8;
  localparam int unsigned RowCountWidth = $clog2(RowQueueDepth + 1);
  localparam int unsigned DescQueueDepth = 4;
  localparam int unsigned DescCountWidth = $clog2(DescQueueDepth + 1);
  localparam int unsigned DoneQueueDepth = 8;
  localparam int unsigned DoneCountWidth = $clog2(DoneQueueDepth + 1);
  // Row and descriptor tags are compared as signed distances. Fewer than
  // OPEN_ASM * ROWS_PER_SLOT rows can be written while a close waits, so ten
  // bits do not wrap.
  localparam int unsigned TagWidth = 10;
  localparam logic [CRC_W-1:0] CrcInit = '1;
  localparam int unsigned WindowSlots = 4;
  localparam int unsigned WindowCountWidth = $clog2(WindowSlots + 1);

  // close queue item, an entry index or a tick marker
  typedef struct packed {
    logic              marker;
    logic [TICK_W-1:0] value;
  } close_item_t;

  // packet waiting until its rows and descriptor are accepted
  typedef struct packed {
    thr_close_t          close;
    logic [TagWidth-1:0] row_tag;
    logic [TagWidth-1:0] desc_tag;
  } done_item_t;

  localparam int unsigned CloseItemWidth = $bits(close_item_t);
  localparam int unsigned DoneItemWidth = $bits(done_item_t);
  localparam int unsigned RowWriteWidth = $bits(thr_row_wr_t);
  localparam int unsigned DescWriteWidth = $bits(thr_desc_wr_t);

  // The prefix is built by doubling spans of ORs, because the usual x & -x
  // becomes a carry chain of 64 cells in synthesis.
  function automatic logic [OPEN_ASM-1:0] lowest_entry(input logic [OPEN_ASM-1:0] entries);
    logic [OPEN_ASM-1:0] below;
    below = entries << 1;
    for (int unsigned span = 1; span < OPEN_ASM; span *= 2) begin
      below |= below << span;
    end
    return entries & ~below;
  endfunction

  function automatic logic [EntryWidth-1:0] entry_index(input logic [OPEN_ASM-1:0] onehot);
    logic [EntryWidth-1:0] index;
    index = '0;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      index |= onehot[entry] ? EntryWidth'(entry) : '0;
    end
    return index;
  endfunction

  function automatic logic tag_passed(input logic [TagWidth-1:0] done,
                                      input logic [TagWidth-1:0] tag);
    logic [TagWidth-1:0] distance;
    distance = done - tag;
    return !distance[TagWidth-1];
  endfunction

  // open assemblers
  // The staging rows are flops (64 x 192 bits, above the 4,096-bit rule)
  // because two appends per cycle can write two different entries, which no
  // RAM macro allows.
  logic [ OPEN_ASM-1:0]              open_q;
  logic [ OPEN_ASM-1:0]              closing_q;
  logic [ STREAM_W-1:0]              stream_q  [OPEN_ASM];
  logic [   SLOT_W-1:0]              slot_q    [OPEN_ASM];
  logic [NEVENTS_W-1:0]              count_q   [OPEN_ASM];
  logic [ AgeWidth-1:0]              age_q     [OPEN_ASM];
  logic [   TICK_W-1:0]              tick_q    [OPEN_ASM];
  logic [   Staged-1:0][EVENT_W-1:0] staging_q [OPEN_ASM];
  logic [    CRC_W-1:0]              crc_q     [OPEN_ASM];
  logic                              run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // input window
  // The lanes decide on the two oldest copies held here, so that the search
  // starts from flops. Ready depends on the fill level only.
  thr_copy_t [     WindowSlots-1:0] window_q;
  logic      [WindowCountWidth-1:0] window_count_q;
  logic      [                 1:0] head_valid;
  logic      [                 1:0] accept;
  logic      [                 1:0] consumed;

  assign head_valid[0] = window_count_q != '0;
  assign head_valid[1] = window_count_q > WindowCountWidth'(1);
  assign in_ready_o[0] = run_q && in_valid_i[0] && window_count_q < WindowCountWidth'(WindowSlots);
  assign in_ready_o[1] = run_q && in_valid_i[1] &&
                         window_count_q < WindowCountWidth'(WindowSlots - 1);
  assign accept = in_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
    end else begin
      window_count_q <= window_count_q - WindowCountWidth'(consumed[0]) -
                        WindowCountWidth'(consumed[1]) + WindowCountWidth'(accept[0]) +
                        WindowCountWidth'(accept[1]);
    end
  end

  // The next window is formed for each possible number of copies consumed,
  // so that the late lane decisions only drive the last mux.
  thr_copy_t [2:0][WindowSlots-1:0] window_next;

  always_comb begin
    for (int unsigned used = 0; used < 3; used++) begin
      for (int unsigned slot = 0; slot < WindowSlots; slot++) begin
        logic [WindowCountWidth:0] source;
        logic [WindowCountWidth:0] arrival;
        source  = (WindowCountWidth + 1)'(slot + used);
        arrival = source - (WindowCountWidth + 1)'(window_count_q);
        if (source < (WindowCountWidth + 1)'(window_count_q)) begin
          window_next[used][slot] = window_q[source[1:0]];
        end else if (arrival < (WindowCountWidth + 1)'(2)) begin
          window_next[used][slot] = in_copy_i[arrival[0]];
        end else begin
          window_next[used][slot] = window_q[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (consumed[1]) begin
      window_q <= window_next[2];
    end else if (consumed[0]) begin
      window_q <= window_next[1];
    end else begin
      window_q <= window_next[0];
    end
  end

  // search
  thr_copy_t                               copy_a;
  thr_copy_t                               copy_b;
  logic      [         1:0][ OPEN_ASM-1:0] match;
  logic      [         1:0][NEVENTS_W-1:0] match_count;
  logic      [         1:0][NEVENTS_W-1:0] match_count_next;
  logic      [         1:0]                match_row_one;
  logic      [         1:0]                match_full_one;
  logic                                    match_row_two;
  logic                                    match_full_two;
  logic      [OPEN_ASM-1:0]                row_one;
  logic      [OPEN_ASM-1:0]                row_two;
  logic      [OPEN_ASM-1:0]                full_one;
  logic      [OPEN_ASM-1:0]                full_two;
  logic      [OPEN_ASM-1:0]                free_entries;
  logic      [OPEN_ASM-1:0]                free_pick;
  logic      [OPEN_ASM-1:0]                expired;
  logic      [OPEN_ASM-1:0]                expiring;
  logic      [OPEN_ASM-1:0]                age_pick;
  logic      [OPEN_ASM-1:0]                sweep_pick;
  logic      [OPEN_ASM-1:0]                oldest_q;

  assign copy_a = window_q[0];
  assign copy_b = window_q[1];

  // registered stream match
  localparam int unsigned Sources = WindowSlots + 2;

  logic [Sources-1:0][STREAM_W-1:0]               source_stream;
  logic [Sources-1:0][OPEN_ASM-1:0]               source_match;
  logic [Sources-1:0]                             source_opened;
  logic [        2:0][         1:0][OPEN_ASM-1:0] match_next;
  logic [        1:0][OPEN_ASM-1:0]               match_q;

  // Whether one or two more appends write a row or fill the packet is known per entry
  // from its count, so the lane decisions select flags instead of comparing a selected count.
  always_comb begin
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      full_one[entry] = count_q[entry] == NEVENTS_W'(MAX_EVENTS - 1);
      full_two[entry] = count_q[entry] == NEVENTS_W'(MAX_EVENTS - 2);
      row_one[entry]  = count_q[entry][PosWidth-1:0] == PosWidth'(RowEvents - 1) || full_one[entry];
      row_two[entry]  = count_q[entry][PosWidth-1:0] == PosWidth'(RowEvents - 2) || full_two[entry];
    end
    match = match_q;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      match_count[lane] = '0;
      match_count_next[lane] = '0;
      match_row_one[lane] = 1'b0;
      match_full_one[lane] = 1'b0;
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        match_count[lane] |= match[lane][entry] ? count_q[entry] : '0;
        match_count_next[lane] |= match[lane][entry] ? count_q[entry] + 1'b1 : '0;
        match_row_one[lane] |= match[lane][entry] && row_one[entry];
        match_full_one[lane] |= match[lane][entry] && full_one[entry];
      end
    end
    match_row_two  = |(match[0] & row_two);
    match_full_two = |(match[0] & full_two);
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      expired[entry]  = open_q[entry] && age_q[entry] >= AgeWidth'(ASM_AGE_LIMIT);
      expiring[entry] = open_q[entry] && age_q[entry] >= AgeWidth'(ASM_AGE_LIMIT - 1);
    end
  end

  assign free_entries = ~open_q & ~closing_q;

  // free entry candidates
  // The two lowest free entries are found a cycle ahead. An entry freed in
  // that cycle is offered one cycle later, and the one taken in it is
  // skipped, which keeps the priority search out of the lane decisions.
  logic [  OPEN_ASM-1:0] candidate_first;
  logic [  OPEN_ASM-1:0] candidate_second;
  logic [  OPEN_ASM-1:0] candidate_first_q;
  logic [  OPEN_ASM-1:0] candidate_second_q;
  logic [EntryWidth-1:0] candidate_first_index_q;
  logic [EntryWidth-1:0] candidate_second_index_q;
  logic                  first_taken_q;
  logic                  second_taken_q;
  logic                  first_usable;
  logic                  second_usable;
  logic                  free_ready;
  logic [EntryWidth-1:0] free_index;

  assign candidate_first = lowest_entry(free_entries);
  assign candidate_second = lowest_entry(free_entries & ~candidate_first);

  assign first_usable = (|candidate_first_q) && !first_taken_q;
  assign second_usable = (|candidate_second_q) && !second_taken_q;
  assign free_ready = first_usable || second_usable;
  assign free_pick = first_usable ? candidate_first_q : second_usable ? candidate_second_q : '0;
  assign free_index = first_usable ? candidate_first_index_q : candidate_second_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_first_q <= '0;
      candidate_second_q <= '0;
      candidate_first_index_q <= '0;
      candidate_second_index_q <= '0;
      first_taken_q <= 1'b0;
      second_taken_q <= 1'b0;
    end else begin
      candidate_first_q <= candidate_first;
      candidate_second_q <= candidate_second;
      candidate_first_index_q <= entry_index(candidate_first);
      candidate_second_index_q <= entry_index(candidate_second);
      first_taken_q <= slot_take_o && (|(candidate_first & free_pick));
      second_taken_q <= slot_take_o && (|(candidate_second & free_pick));
    end
  end

  // age and sweep candidates
  // The two lowest entries past their age in the next cycle, and the two lowest open ones, are
  // found a cycle ahead, like the free candidates, and the one closed in that cycle is skipped.
  // A candidate closed for another reason leaves a cycle without that close, and an entry opened
  // in that cycle is swept a cycle later.
  logic [  OPEN_ASM-1:0] age_first;
  logic [  OPEN_ASM-1:0] age_second;
  logic [  OPEN_ASM-1:0] sweep_first;
  logic [  OPEN_ASM-1:0] sweep_second;
  logic [  OPEN_ASM-1:0] age_first_q;
  logic [  OPEN_ASM-1:0] age_second_q;
  logic [  OPEN_ASM-1:0] sweep_first_q;
  logic [  OPEN_ASM-1:0] sweep_second_q;
  logic [EntryWidth-1:0] age_first_index_q;
  logic [EntryWidth-1:0] age_second_index_q;
  logic [EntryWidth-1:0] sweep_first_index_q;
  logic [EntryWidth-1:0] sweep_second_index_q;
  logic                  age_first_taken_q;
  logic                  age_second_taken_q;
  logic                  sweep_first_taken_q;
  logic                  sweep_second_taken_q;
  logic [EntryWidth-1:0] age_index;
  logic [EntryWidth-1:0] sweep_index;

  assign age_first = lowest_entry(expiring);
  assign age_second = lowest_entry(expiring & ~age_first);
  assign sweep_first = lowest_entry(open_q);
  assign sweep_second = lowest_entry(open_q & ~sweep_first);

  // Age closes wait while the send side holds the unsent backlog at its bound. A packet closed
  // then would not leave any sooner, and staying open lets it fill.
  logic age_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_hold_q <= 1'b0;
    end else begin
      age_hold_q <= age_hold_i;
    end
  end

  assign age_pick = age_hold_q ? '0 :
                    open_q & (!age_first_taken_q ? age_first_q :
                              age_second_taken_q ? '0 : age_second_q);
  assign sweep_pick = open_q & (!sweep_first_taken_q ? sweep_first_q :
                                sweep_second_taken_q ? '0 : sweep_second_q);
  assign age_index = age_first_taken_q ? age_second_index_q : age_first_index_q;
  assign sweep_index = sweep_first_taken_q ? sweep_second_index_q : sweep_first_index_q;

  // oldest open entry for eviction
  // Pairwise compares in two registered halves, the lower entry winning a
  // tie, so the pick is two cycles behind. Entries opened since are younger.
  localparam int unsigned Finalists = 8;
  localparam int unsigned FirstRounds = $clog2(OPEN_ASM / Finalists);

  logic [Finalists-1:0][    AgeWidth:0] finalist_key_q;
  logic [Finalists-1:0][EntryWidth-1:0] finalist_index_q;
  logic [Finalists-1:0][    AgeWidth:0] finalist_key;
  logic [Finalists-1:0][EntryWidth-1:0] finalist_index;
  logic [ OPEN_ASM-1:0]                 oldest_d;

  always_comb begin
    logic [OPEN_ASM-1:0][AgeWidth:0] key;
    logic [OPEN_ASM-1:0][EntryWidth-1:0] index;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      key[entry]   = {open_q[entry], open_q[entry] ? age_q[entry] : AgeWidth'(0)};
      index[entry] = EntryWidth'(entry);
    end
    for (int unsigned round = 0; round < FirstRounds; round++) begin
      for (int unsigned pair = 0; pair < (OPEN_ASM >> (round + 1)); pair++) begin
        if (key[2*pair+1] > key[2*pair]) begin
          key[pair]   = key[2*pair+1];
          index[pair] = index[2*pair+1];
        end else begin
          key[pair]   = key[2*pair];
          index[pair] = index[2*pair];
        end
      end
    end
    for (int unsigned finalist = 0; finalist < Finalists; finalist++) begin
      finalist_key[finalist]   = key[finalist];
      finalist_index[finalist] = index[finalist];
    end
  end

  always_comb begin
    logic [Finalists-1:0][AgeWidth:0] key;
    logic [Finalists-1:0][EntryWidth-1:0] index;
    key   = finalist_key_q;
    index = finalist_index_q;
    for (int unsigned round = 0; round < EntryWidth - FirstRounds; round++) begin
      for (int unsigned pair = 0; pair < (Finalists >> (round + 1)); pair++) begin
        if (key[2*pair+1] > key[2*pair]) begin
          key[pair]   = key[2*pair+1];
          index[pair] = index[2*pair+1];
        end else begin
          key[pair]   = key[2*pair];
          index[pair] = index[2*pair];
        end
      end
    end
    oldest_d = '0;
    oldest_d[index[0]] = key[0][AgeWidth];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finalist_key_q <= '0;
      finalist_index_q <= '0;
      oldest_q <= '0;
    end else begin
      finalist_key_q <= finalist_key;
      finalist_index_q <= finalist_index;
      oldest_q <= oldest_d;
    end
  end

  // room downstream
  logic [CloseCountWidth-1:0] close_count;
  logic [  RowCountWidth-1:0] row_count;
  logic [                1:0] y_push_valid_q;
  logic [                1:0] y_port_q;
  logic                       decide;
  logic [    RowCountWidth:0] row_budget;
  logic [       OPEN_ASM-1:0] partial;

  assign decide = run_q &&
      (CloseCountWidth + 1)'(close_count) + (CloseCountWidth + 1)'(y_push_valid_q[0]) +
      (CloseCountWidth + 1)'(y_push_valid_q[1]) + 2 <= (CloseCountWidth + 1)'(CloseSlots);

  // row writes that may still be decided this cycle, at most two
  always_comb begin
    logic [RowCountWidth+1:0] used;
    used = (RowCountWidth + 2)'(row_count) + (RowCountWidth + 2)'(y_port_q[0]) +
           (RowCountWidth + 2)'(y_port_q[1]);
    if (used >= (RowCountWidth + 2)'(RowQueueDepth)) begin
      row_budget = '0;
    end else if (used + 1 == (RowCountWidth + 2)'(RowQueueDepth)) begin
      row_budget = (RowCountWidth + 1)'(1);
    end else begin
      row_budget = (RowCountWidth + 1)'(2);
    end
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      partial[entry] = count_q[entry][PosWidth-1:0] != '0;
    end
  end

  // lane decisions
  logic                                         go_a;
  logic                                         go_b;
  logic                                         hit_a;
  logic                                         hit_b;
  logic                                         same_stream;
  logic                                         open_a;
  logic                                         open_b;
  logic                                         row_a;
  logic                                         row_b;
  logic                                         full_a;
  logic                                         full_b;
  logic                                         age_close;
  logic                                         evict;
  logic                                         sweep_close;
  logic                                         marker_done;
  logic                                         close_row;
  logic                                         hit_taken_a;
  logic                                         same_taken_b;
  logic                                         hit_taken_b;
  logic                                         free_taken_b;
  logic        [           1:0]                 append;
  logic        [           1:0][  OPEN_ASM-1:0] append_entry;
  logic        [           1:0][EntryWidth-1:0] append_index;
  logic        [           1:0][EntryWidth-1:0] match_index;
  logic        [EntryWidth-1:0]                 oldest_index;
  logic        [EntryWidth-1:0]                 close_first_index;
  logic        [           1:0][  PosWidth-1:0] append_pos;
  logic        [           1:0][ ROW_IDX_W-1:0] append_row;
  logic        [ NEVENTS_W-1:0]                 count_after_a;
  logic        [           1:0]                 push_valid;
  close_item_t [           1:0]                 push_item;
  logic        [  OPEN_ASM-1:0]                 close_set;
  logic                                         age_row;
  logic        [           1:0]                 age_live;
  logic        [           1:0]                 age_any;
  logic        [           1:0]                 age_partial;
  logic        [           1:0]                 age_hit_a;
  logic                                         age_found;
  logic                                         age_match_a;
  logic                                         sweep_row;
  logic                                         evict_row;

  assign hit_a = |match[0];
  assign match_index[0] = entry_index(match[0]);
  assign match_index[1] = entry_index(match[1]);
  assign oldest_index = entry_index(oldest_q);
  assign hit_b = |match[1];
  assign same_stream = copy_a.stream == copy_b.stream;
  assign count_after_a = match_count_next[0];

  // Reductions of the age pick are formed for both candidates from flops and chosen last, so
  // that the taken and hold flags do not sit ahead of the 64-entry ORs on the lane decisions.
  assign age_live[0] = !age_hold_q && !age_first_taken_q;
  assign age_live[1] = !age_hold_q && age_first_taken_q && !age_second_taken_q;
  assign age_any[0] = |(open_q & age_first_q);
  assign age_any[1] = |(open_q & age_second_q);
  assign age_partial[0] = |(open_q & age_first_q & partial);
  assign age_partial[1] = |(open_q & age_second_q & partial);
  assign age_hit_a[0] = |(open_q & age_first_q & match[0]);
  assign age_hit_a[1] = |(open_q & age_second_q & match[0]);
  assign age_found = |(age_live & age_any);
  assign age_row = |(age_live & age_partial);
  assign age_match_a = |(age_live & age_hit_a);
  assign sweep_row = |(sweep_pick & partial);
  assign evict_row = |(oldest_q & partial);

  always_comb begin
    logic [RowCountWidth:0] rows_taken;
    logic                   age_wanted;
    logic                   wants_row;
    wants_row = 1'b0;
    go_a = 1'b0;
    go_b = 1'b0;
    open_a = 1'b0;
    open_b = 1'b0;
    row_a = 1'b0;
    row_b = 1'b0;
    full_a = 1'b0;
    full_b = 1'b0;
    evict = 1'b0;
    sweep_close = 1'b0;
    marker_done = 1'b0;
    hit_taken_a = 1'b0;
    same_taken_b = 1'b0;
    hit_taken_b = 1'b0;
    free_taken_b = 1'b0;
    append = '0;
    append_entry = '0;
    append_index = '0;
    append_pos = '0;
    append_row = '0;

    // an entry about to be appended to is closed a cycle later instead
    age_wanted = decide && age_found && !(head_valid[0] && copy_a.marker) &&
                 !(head_valid[0] && age_match_a);
    age_close = age_wanted && (!age_row || row_budget != '0);
    rows_taken = (RowCountWidth + 1)'(age_close && age_row);

    // lane 0
    if (decide && head_valid[0] && !(age_wanted && !age_close)) begin
      if (copy_a.marker) begin
        if (|open_q) begin
          sweep_close = (|sweep_pick) && (!sweep_row || row_budget != '0);
          rows_taken  = (RowCountWidth + 1)'(sweep_close && sweep_row);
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
          append[0] = 1'b1;
          append_entry[0] = match[0];
          append_index[0] = match_index[0];
          append_pos[0] = match_count[0][PosWidth-1:0];
          append_row[0] = match_count[0][NEVENTS_W-1:PosWidth];
          full_a = match_full_one[0];
          rows_taken = rows_taken + (RowCountWidth + 1)'(wants_row);
        end
      end else if (free_ready && slot_valid_i) begin
        go_a = 1'b1;
        open_a = 1'b1;
        append[0] = 1'b1;
        append_entry[0] = free_pick;
        append_index[0] = free_index;
      end else if (!(|free_entries) && !(|closing_q) && !(|expired) &&
                   (|(oldest_q & open_q)) && (!evict_row || row_budget != '0)) begin
        evict = 1'b1;
      end
    end

    // lane 1 follows lane 0 and never opens a second assembler in one cycle
    if (go_a && head_valid[1] && !copy_a.marker && !copy_b.marker && !age_close) begin
      if (same_stream && open_a) begin
        go_b = 1'b1;
        free_taken_b = 1'b1;
        append[1] = 1'b1;
        append_entry[1] = free_pick;
        append_index[1] = free_index;
        append_pos[1] = PosWidth'(1);
      end else if (same_stream && !full_a) begin
        wants_row = match_row_two;
        if (!wants_row || rows_taken < row_budget) begin
          go_b = 1'b1;
          same_taken_b = 1'b1;
          row_b = wants_row;
          append[1] = 1'b1;
          append_entry[1] = match[0];
          append_index[1] = match_index[0];
          append_pos[1] = count_after_a[PosWidth-1:0];
          append_row[1] = count_after_a[NEVENTS_W-1:PosWidth];
          full_b = match_full_two;
        end
      end else if (!same_stream && hit_b) begin
        wants_row = match_row_one[1];
        if (!wants_row || rows_taken < row_budget) begin
          go_b = 1'b1;
          hit_taken_b = 1'b1;
          row_b = wants_row;
          append[1] = 1'b1;
          append_entry[1] = match[1];
          append_index[1] = match_index[1];
          append_pos[1] = match_count[1][PosWidth-1:0];
          append_row[1] = match_count[1][NEVENTS_W-1:PosWidth];
          full_b = match_full_one[1];
        end
      end else if (!same_stream && !open_a && free_ready && slot_valid_i) begin
        go_b = 1'b1;
        free_taken_b = 1'b1;
        open_b = 1'b1;
        append[1] = 1'b1;
        append_entry[1] = free_pick;
        append_index[1] = free_index;
      end
    end
  end

  assign consumed    = {go_b, go_a};
  assign slot_take_o = open_a || open_b;
  assign close_row   = (age_close && age_row) || (sweep_close && sweep_row) || (evict && evict_row);

  // close decisions, in the order age, lane 0, lane 1
  always_comb begin
    logic [EntryWidth-1:0] second_index;
    logic                  first_valid;
    logic                  second_valid;
    close_first_index = '0;
    second_index = '0;
    first_valid = 1'b0;
    second_valid = 1'b0;
    push_item = '0;
    if (age_close) begin
      first_valid = 1'b1;
      close_first_index = age_index;
      second_valid = full_a;
      second_index = append_index[0];
    end else if (evict) begin
      first_valid = 1'b1;
      close_first_index = oldest_index;
    end else if (sweep_close) begin
      first_valid = 1'b1;
      close_first_index = sweep_index;
    end else if (full_a) begin
      first_valid = 1'b1;
      close_first_index = append_index[0];
      second_valid = full_b;
      second_index = append_index[1];
    end else if (full_b) begin
      first_valid = 1'b1;
      close_first_index = append_index[1];
    end
    push_valid = {second_valid, first_valid || marker_done};
    push_item[0].marker = marker_done;
    push_item[0].value = marker_done ? copy_a.emit_tick : TICK_W'(close_first_index);
    push_item[1].value = TICK_W'(second_index);
  end

  // The entries closed are the same as those pushed above, but formed as one AND-OR per entry
  // from the taken branches. The queue items go to a register, while close_set ends in the
  // entry state and cannot wait for the priority mux.
  assign close_set = (age_close ? age_pick : '0) | (evict ? oldest_q : '0) |
                     (sweep_close ? sweep_pick : '0) |
                     (hit_taken_a ? match[0] & full_one : '0) |
                     (same_taken_b ? match[0] & full_two : '0) |
                     (hit_taken_b ? match[1] & full_one : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_first_q <= '0;
      age_second_q <= '0;
      sweep_first_q <= '0;
      sweep_second_q <= '0;
      age_first_index_q <= '0;
      age_second_index_q <= '0;
      sweep_first_index_q <= '0;
      sweep_second_index_q <= '0;
      age_first_taken_q <= 1'b0;
      age_second_taken_q <= 1'b0;
      sweep_first_taken_q <= 1'b0;
      sweep_second_taken_q <= 1'b0;
    end else begin
      age_first_q <= age_first;
      age_second_q <= age_second;
      sweep_first_q <= sweep_first;
      sweep_second_q <= sweep_second;
      age_first_index_q <= entry_index(age_first);
      age_second_index_q <= entry_index(age_second);
      sweep_first_index_q <= entry_index(sweep_first);
      sweep_second_index_q <= entry_index(sweep_second);
      age_first_taken_q <= age_close && (|(age_first & age_pick));
      age_second_taken_q <= age_close && (|(age_second & age_pick));
      sweep_first_taken_q <= sweep_close && (|(sweep_first & sweep_pick));
      sweep_second_taken_q <= sweep_close && (|(sweep_second & sweep_pick));
    end
  end

  // stream match, a cycle ahead
  // Every copy that can sit in lane 0 or 1 next cycle (the four window slots and the two inputs)
  // is compared with the entries now, and the result is picked by the window's own shift. An
  // entry opened in this cycle takes the compare with the opening copy, and the entries closed in
  // it are masked last, so that the late lane decisions drive only the final mux.
  always_comb begin
    for (int unsigned slot = 0; slot < WindowSlots; slot++) begin
      source_stream[slot] = window_q[slot].stream;
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      source_stream[WindowSlots+lane] = in_copy_i[lane].stream;
    end
    for (int unsigned source = 0; source < Sources; source++) begin
      source_opened[source] = (open_a && source_stream[source] == copy_a.stream) ||
                              (open_b && source_stream[source] == copy_b.stream);
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        source_match[source][entry] = free_pick[entry] ? source_opened[source] :
            open_q[entry] && stream_q[entry] == source_stream[source];
      end
    end
    for (int unsigned used = 0; used < 3; used++) begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        logic [WindowCountWidth:0] source;
        logic [WindowCountWidth:0] arrival;
        source  = (WindowCountWidth + 1)'(slot + used);
        arrival = source - (WindowCountWidth + 1)'(window_count_q);
        if (source < (WindowCountWidth + 1)'(window_count_q)) begin
          match_next[used][slot] = source_match[source[1:0]];
        end else if (arrival < (WindowCountWidth + 1)'(2)) begin
          match_next[used][slot] = source_match[WindowSlots+arrival[0]];
        end else begin
          match_next[used][slot] = source_match[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else if (consumed[1]) begin
      match_q <= match_next[2] & {2{~close_set}};
    end else if (consumed[0]) begin
      match_q <= match_next[1] & {2{~close_set}};
    end else begin
      match_q <= match_next[0] & {2{~close_set}};
    end
  end

  // row writes, in the order close, lane 0, lane 1
  logic [1:0]                 port_valid;
  logic [1:0][  OPEN_ASM-1:0] port_entry;
  logic [1:0][EntryWidth-1:0] port_index;
  logic [1:0][ ROW_IDX_W-1:0] port_row;
  logic [1:0][    PosWidth:0] port_fill;

  always_comb begin
    logic [  OPEN_ASM-1:0] entry_sel       [3];
    logic [EntryWidth-1:0] index_sel       [3];
    logic [ ROW_IDX_W-1:0] row_sel         [3];
    logic [    PosWidth:0] fill_sel        [3];
    logic [           2:0] wanted;
    logic [ NEVENTS_W-1:0] close_count_sel;
    logic [ NEVENTS_W-1:0] age_count;
    logic [ NEVENTS_W-1:0] oldest_count;
    logic [ NEVENTS_W-1:0] sweep_count;
    age_count = '0;
    oldest_count = '0;
    sweep_count = '0;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      age_count |= age_pick[entry] ? count_q[entry] : '0;
      oldest_count |= oldest_q[entry] ? count_q[entry] : '0;
      sweep_count |= sweep_pick[entry] ? count_q[entry] : '0;
    end
    wanted = {row_b, row_a, close_row};
    // Only an age, eviction or sweep close writes a row, so the close source is chosen from
    // those three alone and not behind the lane decisions.
    if (age_close) begin
      entry_sel[0] = age_pick;
      index_sel[0] = age_index;
      close_count_sel = age_count;
    end else if (evict) begin
      entry_sel[0] = oldest_q;
      index_sel[0] = oldest_index;
      close_count_sel = oldest_count;
    end else begin
      entry_sel[0] = sweep_pick;
      index_sel[0] = sweep_index;
      close_count_sel = sweep_count;
    end
    row_sel[0] = close_count_sel[NEVENTS_W-1:PosWidth];
    fill_sel[0] = {1'b0, close_count_sel[PosWidth-1:0]};
    entry_sel[1] = append_entry[0];
    index_sel[1] = append_index[0];
    row_sel[1] = append_row[0];
    fill_sel[1] = full_a ? (PosWidth + 1)'(MAX_EVENTS % RowEvents) : (PosWidth + 1)'(RowEvents);
    entry_sel[2] = append_entry[1];
    index_sel[2] = append_index[1];
    row_sel[2] = append_row[1];
    fill_sel[2] = full_b ? (PosWidth + 1)'(MAX_EVENTS % RowEvents) : (PosWidth + 1)'(RowEvents);
    port_valid = '0;
    port_entry = '0;
    port_index = '0;
    port_row = '0;
    port_fill = '0;
    for (int unsigned source = 0; source < 3; source++) begin
      if (wanted[source] && !port_valid[0]) begin
        port_valid[0] = 1'b1;
        port_entry[0] = entry_sel[source];
        port_index[0] = index_sel[source];
        port_row[0]   = row_sel[source];
        port_fill[0]  = fill_sel[source];
      end else if (wanted[source]) begin
        port_valid[1] = 1'b1;
        port_entry[1] = entry_sel[source];
        port_index[1] = index_sel[source];
        port_row[1]   = row_sel[source];
        port_fill[1]  = fill_sel[source];
      end
    end
  end

  // append stage registers
  logic        [1:0]                 y_append_q;
  logic        [1:0][  OPEN_ASM-1:0] y_entry_q;
  logic        [1:0][EntryWidth-1:0] y_index_q;
  logic        [1:0][  PosWidth-1:0] y_pos_q;
  logic        [1:0][ ROW_IDX_W-1:0] y_row_q;
  logic        [1:0][   EVENT_W-1:0] y_event_q;
  logic                              y_pair_q;
  logic        [1:0][  OPEN_ASM-1:0] y_port_entry_q;
  logic        [1:0][EntryWidth-1:0] y_port_index_q;
  logic        [1:0][ ROW_IDX_W-1:0] y_port_row_q;
  logic        [1:0][    PosWidth:0] y_port_fill_q;
  close_item_t [1:0]                 y_push_item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_append_q <= '0;
      y_port_q <= '0;
      y_push_valid_q <= '0;
    end else begin
      y_append_q <= append;
      y_port_q <= port_valid;
      y_push_valid_q <= push_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    y_entry_q <= append_entry;
    y_pos_q <= append_pos;
    y_row_q <= append_row;
    y_event_q <= {copy_b.ev, copy_a.ev};
    y_pair_q <= go_b && same_stream;
    y_port_entry_q <= port_entry;
    y_port_row_q <= port_row;
    y_port_fill_q <= port_fill;
    y_push_item_q <= push_item;
    y_index_q <= append_index;
    y_port_index_q <= port_index;
  end

  // append stage: staging writes, flit CRC and rows
  logic        [1:0][Staged-1:0][EVENT_W-1:0] y_staging;
  logic        [1:0][ CRC_W-1:0]              y_crc;
  logic        [1:0]                          y_flit;
  logic        [1:0][FLIT_W-1:0]              y_flit_data;
  logic        [1:0][ CRC_W-1:0]              y_crc_next;
  logic        [1:0][Staged-1:0][EVENT_W-1:0] y_port_staging;
  thr_row_wr_t [1:0]                          y_rows;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      y_staging[lane] = '0;
      y_crc[lane] = '0;
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        y_staging[lane] |= y_entry_q[lane][entry] ? staging_q[entry] : '0;
        y_crc[lane] |= y_entry_q[lane][entry] ? crc_q[entry] : '0;
      end
      y_flit[lane] = y_append_q[lane] && y_pos_q[lane][0];
    end
    y_flit_data[0] = {y_event_q[0], y_staging[0][{y_pos_q[0][PosWidth-1], 1'b0}]};
    y_flit_data[1] = {
      y_event_q[1], y_pair_q ? y_event_q[0] : y_staging[1][{y_pos_q[1][PosWidth-1], 1'b0}]
    };

    // events appended this cycle are not in the staging flops yet
    for (int unsigned port = 0; port < 2; port++) begin
      y_port_staging[port] = '0;
      y_rows[port].slot = '0;
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        y_port_staging[port] |= y_port_entry_q[port][entry] ? staging_q[entry] : '0;
        y_rows[port].slot |= y_port_entry_q[port][entry] ? slot_q[entry] : '0;
      end
      y_rows[port].row  = y_port_row_q[port];
      y_rows[port].data = '0;
      for (int unsigned pos = 0; pos < RowEvents; pos++) begin
        if ((PosWidth + 1)'(pos) < y_port_fill_q[port]) begin
          if (pos < Staged) begin
            y_rows[port].data[pos*EVENT_W+:EVENT_W] = y_port_staging[port][pos];
          end
          for (int unsigned lane = 0; lane < 2; lane++) begin
            if (y_append_q[lane] && y_index_q[lane] == y_port_index_q[port] &&
                y_row_q[lane] == y_port_row_q[port] && y_pos_q[lane] == PosWidth'(pos)) begin
              y_rows[port].data[pos*EVENT_W+:EVENT_W] = y_event_q[lane];
            end
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_flit_crc
    thr_crc32_step #(
        .BYTES(FLIT_BYTES)
    ) u_flit_crc (
        .crc_i (y_crc[lane]),
        .data_i(y_flit_data[lane]),
        .crc_o (y_crc_next[lane])
    );
  end

  // close stage one: read the entry
  logic                                          close_pop_valid;
  close_item_t                                   close_head;
  logic                                          c1_take;
  logic        [      OPEN_ASM-1:0]              c1_entry;
  logic        [      STREAM_W-1:0]              c1_stream;
  logic        [        SLOT_W-1:0]              c1_slot;
  logic        [     NEVENTS_W-1:0]              c1_count;
  logic        [        TICK_W-1:0]              c1_tick;
  logic        [        Staged-1:0][EVENT_W-1:0] c1_staging;
  logic        [         CRC_W-1:0]              c1_crc;
  logic                                          c1_room;
  logic        [      OPEN_ASM-1:0]              free_set;
  logic        [               1:0]              row_push_ready;
  logic        [DescCountWidth-1:0]              desc_count;
  logic        [DoneCountWidth-1:0]              done_count;
  logic                                          c2_valid_q;
  logic        [      TagWidth-1:0]              rows_pushed_q;

  always_comb begin
    c1_entry = '0;
    c1_entry[close_head.value[EntryWidth-1:0]] = close_pop_valid && !close_head.marker;
    c1_stream = '0;
    c1_slot = '0;
    c1_count = '0;
    c1_tick = '0;
    c1_staging = '0;
    c1_crc = '0;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      c1_stream |= c1_entry[entry] ? stream_q[entry] : '0;
      c1_slot |= c1_entry[entry] ? slot_q[entry] : '0;
      c1_count |= c1_entry[entry] ? count_q[entry] : '0;
      c1_tick |= c1_entry[entry] ? tick_q[entry] : '0;
      c1_staging |= c1_entry[entry] ? staging_q[entry] : '0;
      c1_crc |= c1_entry[entry] ? crc_q[entry] : '0;
    end
  end

  assign c1_room = (DoneCountWidth + 1)'(done_count) + (DoneCountWidth + 1)'(c2_valid_q) <
                   (DoneCountWidth + 1)'(DoneQueueDepth) &&
                   (DescCountWidth + 1)'(desc_count) + (DescCountWidth + 1)'(c2_valid_q) <
                   (DescCountWidth + 1)'(DescQueueDepth);
  assign c1_take = close_pop_valid && c1_room;
  assign free_set = c1_take ? c1_entry : '0;

  // entry state
  // The appends of each lane are formed per entry from the taken branches, so that the late lane
  // decisions select among counts added ahead.
  logic [ OPEN_ASM-1:0] append_one;
  logic [ OPEN_ASM-1:0] append_two;
  logic [NEVENTS_W-1:0] count_base [OPEN_ASM];

  assign append_one = (hit_taken_a ? match[0] : '0) | (open_a ? free_pick : '0);
  assign append_two = (free_taken_b ? free_pick : '0) | (same_taken_b ? match[0] : '0) |
                      (hit_taken_b ? match[1] : '0);

  always_comb begin
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      count_base[entry] = free_entries[entry] ? '0 : count_q[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      closing_q <= '0;
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        count_q[entry] <= '0;
        age_q[entry]   <= '0;
      end
    end else begin
      open_q <= (open_q | (slot_take_o ? free_pick : '0)) & ~close_set;
      closing_q <= (closing_q | close_set) & ~free_set;
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        if (append_one[entry] && append_two[entry]) begin
          count_q[entry] <= count_base[entry] + NEVENTS_W'(2);
        end else if (append_one[entry] || append_two[entry]) begin
          count_q[entry] <= count_base[entry] + NEVENTS_W'(1);
        end else begin
          count_q[entry] <= count_base[entry];
        end
        if (slot_take_o && free_pick[entry]) begin
          age_q[entry] <= AgeWidth'(1);
        end else if (open_q[entry] && age_q[entry] != AgeWidth'(ASM_AGE_LIMIT)) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      if (slot_take_o && free_pick[entry]) begin
        stream_q[entry] <= open_a ? copy_a.stream : copy_b.stream;
        tick_q[entry] <= open_a ? copy_a.emit_tick : copy_b.emit_tick;
        slot_q[entry] <= slot_id_i;
        crc_q[entry] <= CrcInit;
      end else begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (y_flit[lane] && y_entry_q[lane][entry]) begin
            crc_q[entry] <= y_crc_next[lane];
          end
        end
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (y_append_q[lane] && y_entry_q[lane][entry] &&
            y_pos_q[lane] != PosWidth'(RowEvents - 1)) begin
          staging_q[entry][y_pos_q[lane]] <= y_event_q[lane];
        end
      end
    end
  end

  // close queue
  logic        [1:0] close_push_ready;
  // verilator lint_off UNUSEDSIGNAL
  // the closer takes one item per cycle, so lane 1 of the queue output is not read
  logic        [1:0] close_pop_valid_lanes;
  close_item_t [1:0] close_heads;
  // verilator lint_on UNUSEDSIGNAL

  thr_lane_fifo #(
      .WIDTH     (CloseItemWidth),
      .BANK_DEPTH(CloseBankDepth)
  ) u_close_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(y_push_valid_q),
      .push_ready_o(close_push_ready),
      .push_data_i (y_push_item_q),
      .pop_valid_o (close_pop_valid_lanes),
      .pop_ready_i ({1'b0, c1_take}),
      .pop_data_o  (close_heads),
      .count_o     (close_count)
  );

  assign close_pop_valid = close_pop_valid_lanes[0];
  assign close_head = close_heads[0];

  // row write queue, two in and one out per cycle
  // verilator lint_off UNUSEDSIGNAL
  // rows leave one per cycle, so lane 1 of the queue output is not read
  logic        [1:0] row_pop_valid;
  thr_row_wr_t [1:0] row_heads;
  // verilator lint_on UNUSEDSIGNAL

  thr_lane_fifo #(
      .WIDTH     (RowWriteWidth),
      .BANK_DEPTH(RowQueueDepth / 2)
  ) u_row_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(y_port_q),
      .push_ready_o(row_push_ready),
      .push_data_i (y_rows),
      .pop_valid_o (row_pop_valid),
      .pop_ready_i ({1'b0, row_wr_ready_i}),
      .pop_data_o  (row_heads),
      .count_o     (row_count)
  );

  assign row_wr_valid_o = row_pop_valid[0];
  assign row_wr_o = row_heads[0];

  // close stage two: finish the CRC and write the descriptor
  logic                         c2_marker_q;
  logic         [   TICK_W-1:0] c2_tick_q;
  logic         [ STREAM_W-1:0] c2_stream_q;
  logic         [   SLOT_W-1:0] c2_slot_q;
  logic         [NEVENTS_W-1:0] c2_count_q;
  logic         [    CRC_W-1:0] c2_crc_q;
  logic         [  EVENT_W-1:0] c2_last_q;
  logic         [ TagWidth-1:0] c2_row_tag_q;
  logic         [    CRC_W-1:0] c2_crc_last;
  logic         [    CRC_W-1:0] c2_crc;
  logic         [ TagWidth-1:0] rows_done_q;
  logic         [ TagWidth-1:0] descs_pushed_q;
  logic         [ TagWidth-1:0] descs_done_q;
  logic         [ TagWidth-1:0] rows_pushed_d;
  thr_desc_wr_t                 c2_desc;
  done_item_t                   c2_done;
  logic                         c2_desc_push;
  logic                         desc_push_ready;
  logic                         done_push_ready;

  assign rows_pushed_d = rows_pushed_q + TagWidth'(y_port_q[0]) + TagWidth'(y_port_q[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_take) begin
      c2_marker_q <= close_head.marker;
      c2_tick_q <= close_head.marker ? close_head.value : c1_tick;
      c2_stream_q <= c1_stream;
      c2_slot_q <= c1_slot;
      c2_count_q <= c1_count;
      c2_crc_q <= c1_crc;
      c2_last_q <= c1_staging[{c1_count[PosWidth-1], 1'b0}];
      c2_row_tag_q <= rows_pushed_d;
    end
  end

  thr_crc32_step #(
      .BYTES(FLIT_BYTES)
  ) u_last_crc (
      .crc_i (c2_crc_q),
      .data_i({{(FLIT_W - EVENT_W) {1'b0}}, c2_last_q}),
      .crc_o (c2_crc_last)
  );

  assign c2_crc = c2_count_q[0] ? c2_crc_last : c2_crc_q;
  assign c2_desc_push = c2_valid_q && !c2_marker_q;

  always_comb begin
    c2_desc.slot = c2_slot_q;
    c2_desc.desc.nflits = NFLITS_W'((c2_count_q + 1'b1) >> 1);
    c2_desc.desc.nevents = c2_count_q;
    c2_desc.desc.crc = c2_crc;
    c2_desc.desc.emit_tick = c2_tick_q;
    c2_done.close.marker = c2_marker_q;
    c2_done.close.tick = c2_tick_q;
    c2_done.close.stream = c2_marker_q ? '0 : c2_stream_q;
    c2_done.close.slot = c2_marker_q ? '0 : c2_slot_q;
    c2_done.close.nflits = c2_marker_q ? '0 : c2_desc.desc.nflits;
    c2_done.row_tag = c2_row_tag_q;
    c2_done.desc_tag = descs_pushed_q + TagWidth'(c2_desc_push);
  end

  thr_fifo #(
      .WIDTH(DescWriteWidth),
      .DEPTH(DescQueueDepth)
  ) u_desc_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(c2_desc_push),
      .push_ready_o(desc_push_ready),
      .push_data_i (c2_desc),
      .pop_valid_o (desc_wr_valid_o),
      .pop_ready_i (desc_wr_ready_i),
      .pop_data_o  (desc_wr_o),
      .count_o     (desc_count)
  );

  // closes wait here until their rows and descriptor are accepted
  logic       done_valid;
  done_item_t done_head;

  thr_fifo #(
      .WIDTH(DoneItemWidth),
      .DEPTH(DoneQueueDepth)
  ) u_done_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(c2_valid_q),
      .push_ready_o(done_push_ready),
      .push_data_i (c2_done),
      .pop_valid_o (done_valid),
      .pop_ready_i (close_ready_i && close_valid_o),
      .pop_data_o  (done_head),
      .count_o     (done_count)
  );

  assign close_valid_o = done_valid && (done_head.close.marker || (tag_passed(
      rows_done_q, done_head.row_tag
  ) && tag_passed(
      descs_done_q, done_head.desc_tag
  )));
  assign close_o = done_head.close;
  assign pkt_closed_o = close_valid_o && close_ready_i && !close_o.marker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_pushed_q <= '0;
      rows_done_q <= '0;
      descs_pushed_q <= '0;
      descs_done_q <= '0;
    end else begin
      rows_pushed_q <= rows_pushed_d;
      rows_done_q <= rows_done_q + TagWidth'(row_wr_valid_o && row_wr_ready_i);
      descs_pushed_q <= descs_pushed_q + TagWidth'(c2_desc_push);
      descs_done_q <= descs_done_q + TagWidth'(desc_wr_valid_o && desc_wr_ready_i);
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(in_lanes_ordered, in_valid_i[1] |-> in_valid_i[0])
  `THR_ASSERT(in_ready_ordered, in_ready_o[1] |-> in_ready_o[0])
  `THR_ASSERT(ready_only_when_valid, (in_ready_o & ~in_valid_i) == '0)
  `THR_ASSERT(window_within_slots, window_count_q <= WindowCountWidth'(WindowSlots))
  `THR_ASSERT(consume_only_held, 32'(consumed[0]) + 32'(consumed[1]) <= 32'(window_count_q))
  `THR_ASSERT(consume_lanes_ordered, consumed[1] |-> consumed[0])
  `THR_ASSERT(slot_take_needs_slot, slot_take_o |-> slot_valid_i)
  `THR_ASSERT(one_entry_per_stream_a, $onehot0(match[0]))
  `THR_ASSERT(one_entry_per_stream_b, $onehot0(match[1]))
  `THR_ASSERT(open_or_closing, (open_q & closing_q) == '0)
  `THR_ASSERT(age_pick_expired, (age_pick & ~expired) == '0)
  `THR_ASSERT(age_reductions, age_found == (|age_pick) && age_row == (|(age_pick & partial)))
  `THR_ASSERT(age_match_reduction, head_valid[0] |-> age_match_a == (|(match[0] & age_pick)))
  `THR_ASSERT(age_index_matches, age_pick == '0 || entry_index(age_pick) == age_index)
  `THR_ASSERT(sweep_index_matches, sweep_pick == '0 || entry_index(sweep_pick) == sweep_index)
  `THR_ASSERT(
      appends_per_entry,
      append_one == (append[0] ? append_entry[0] : '0) && append_two == (append[1] ? append_entry[1] : '0))
  `THR_ASSERT(pair_same_entry,
              (append[1] && append_entry[1] == append_entry[0]) == (go_b && same_stream))
  `THR_ASSERT(close_only_open, (close_set & ~open_q) == '0)
  `THR_ASSERT(free_only_closing, (free_set & ~closing_q) == '0)
  `THR_ASSERT(close_queue_room, y_push_valid_q[1] |-> close_push_ready[1])
  `THR_ASSERT(close_queue_room_single, y_push_valid_q[0] |-> close_push_ready[0])
  `THR_ASSERT(row_queue_room, y_port_q[0] |-> row_push_ready[0])
  `THR_ASSERT(row_queue_room_pair, y_port_q[1] |-> row_push_ready[1])
  `THR_ASSERT(rows_within_budget, 32'(port_valid[0]) + 32'(port_valid[1]) <= 32'(row_budget))
  `THR_ASSERT(age_close_without_append,
              age_close |-> (append_entry[0] & age_pick) == '0 || !append[0])
  `THR_ASSERT(desc_queue_room, c2_desc_push |-> desc_push_ready)
  `THR_ASSERT(done_queue_room, c2_valid_q |-> done_push_ready)
  `THR_ASSERT(append_same_tick_a, append[0] && hit_a |-> copy_a.emit_tick == tick_q[entry_index(
                                  match[0])])
  `THR_ASSERT(append_same_tick_b,
              append[1] && !open_b && !open_a |-> copy_b.emit_tick == tick_q[entry_index(
              append_entry[1])])
  `THR_ASSERT(append_only_open, append[0] && !open_a |-> |(append_entry[0] & open_q))
  `THR_ASSERT_HANDSHAKE(row_wr, row_wr_valid_o, row_wr_ready_i, row_wr_o)
  `THR_ASSERT_HANDSHAKE(desc_wr, desc_wr_valid_o, desc_wr_ready_i, desc_wr_o)
  `THR_ASSERT_HANDSHAKE(close, close_valid_o, close_ready_i, close_o)
  `THR_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `THR_ASSERT_KNOWN(row_ready_known, row_wr_ready_i)
  `THR_ASSERT_KNOWN(close_valid_known, close_valid_o)
  `THR_COVER(pair_to_one_stream, go_b && same_stream)
  `THR_COVER(evicted, evict)
  `THR_COVER(aged_out, age_close)
  `THR_COVER(stalled_on_slots, head_valid[0] && !hit_a && !copy_a.marker && !slot_valid_i)

`ifndef SYNTHESIS
  // Bookkeeping for the invariants only: a slot is held by one assembler at a
  // time, and every appended event is in an entry or in a closed packet.
  logic        [NUM_SLOTS-1:0] slot_owned_q;
  int unsigned                 appended_q;
  int unsigned                 closed_events_q;
  int unsigned                 held_events;

  always_comb begin
    held_events = 0;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      held_events += (open_q[entry] || closing_q[entry]) ? 32'(count_q[entry]) : 0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_owned_q <= '0;
      appended_q <= 0;
      closed_events_q <= 0;
    end else begin
      if (slot_take_o) begin
        slot_owned_q[slot_id_i] <= 1'b1;
      end
      if (c1_take && !close_head.marker) begin
        slot_owned_q[c1_slot] <= 1'b0;
        closed_events_q <= closed_events_q + 32'(c1_count);
      end
      appended_q <= appended_q + 32'(append[0]) + 32'(append[1]);
    end
  end

  // the registered match against the compare it stands for
  logic [1:0][OPEN_ASM-1:0] match_direct;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        match_direct[lane][entry] = open_q[entry] && stream_q[entry] == window_q[lane].stream;
      end
    end
  end

  // a lane without a copy holds unknown data in four states
  `THR_ASSERT(match_current_a, head_valid[0] |-> match_q[0] == match_direct[0])
  `THR_ASSERT(match_current_b, head_valid[1] |-> match_q[1] == match_direct[1])
  `THR_ASSERT(slot_not_shared, slot_take_o |-> !slot_owned_q[slot_id_i])
  `THR_ASSERT(events_conserved, appended_q == closed_events_q + held_events)
  `THR_ASSERT(closed_not_empty, c1_take && !close_head.marker |-> c1_count != '0)
  `THR_ASSERT(count_in_range, c1_count <= NEVENTS_W'(MAX_EVENTS))
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
