`include "thr_assert.svh"

// Free, age, sweep and eviction candidates, each found a cycle or two ahead
// of the lane decisions that use them.
module thr_asm_pick
  import thr_pkg::*;
  import thr_asm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [OPEN_ASM-1:0]               open_i,
    input logic [OPEN_ASM-1:0]               closing_i,
    input logic [OPEN_ASM-1:0][   AGE_W-1:0] age_i,
    input logic [OPEN_ASM-1:0][STREAM_W-1:0] stream_i,

    // send-side gate and window query
    input  thr_close_gate_t                close_gate_i,
    output logic            [STREAM_W-1:0] win_stream_o,
    output logic                           win_keep_o,
    input  logic                           win_open_i,

    // decisions of the current cycle
    input logic slot_take_i,
    input logic age_close_i,
    input logic sweep_close_i,

    output logic [OPEN_ASM-1:0] free_entries_o,
    output logic [OPEN_ASM-1:0] free_pick_o,
    output logic [ ENTRY_W-1:0] free_index_o,
    output logic                free_ready_o,

    output logic                age_live_o,
    output logic [OPEN_ASM-1:0] age_candidate_o,
    output logic [OPEN_ASM-1:0] age_pick_o,
    output logic [ ENTRY_W-1:0] age_index_o,
    output logic [OPEN_ASM-1:0] sweep_pick_o,
    output logic [ ENTRY_W-1:0] sweep_index_o,
    output logic [OPEN_ASM-1:0] oldest_o
);

  logic [OPEN_ASM-1:0] expired;
  logic [OPEN_ASM-1:0] expiring;

  always_comb begin
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      expired[entry]  = open_i[entry] && age_i[entry] >= AGE_W'(ASM_AGE_LIMIT);
      expiring[entry] = open_i[entry] && age_i[entry] >= AGE_W'(ASM_AGE_LIMIT - 1);
    end
  end

  assign free_entries_o = ~open_i & ~closing_i;

  // free and sweep candidates
  // The two lowest entries of each set are found a cycle ahead, and the one taken in that cycle
  // is skipped, which keeps the priority searches out of the lane decisions. An entry freed in
  // that cycle is offered one cycle later, and an entry opened in it is swept a cycle later.
  localparam int unsigned Searches = 2;
  localparam int unsigned FreeSearch = 0;
  localparam int unsigned SweepSearch = 1;

  logic [Searches-1:0][OPEN_ASM-1:0] search_set;
  logic [Searches-1:0][OPEN_ASM-1:0] search_pick;
  logic [Searches-1:0]               search_take;
  logic [Searches-1:0][OPEN_ASM-1:0] first;
  logic [Searches-1:0][OPEN_ASM-1:0] second;
  logic [Searches-1:0][ ENTRY_W-1:0] first_index;
  logic [Searches-1:0][ ENTRY_W-1:0] second_index;
  logic [Searches-1:0]               first_taken;
  logic [Searches-1:0]               second_taken;

  assign search_set[FreeSearch]   = free_entries_o;
  assign search_pick[FreeSearch]  = free_pick_o;
  assign search_take[FreeSearch]  = slot_take_i;
  assign search_set[SweepSearch]  = open_i;
  assign search_pick[SweepSearch] = sweep_pick_o;
  assign search_take[SweepSearch] = sweep_close_i;

  for (genvar search = 0; search < Searches; search++) begin : g_search
    logic [OPEN_ASM-1:0] first_next;
    logic [OPEN_ASM-1:0] second_next;
    logic [OPEN_ASM-1:0] first_q;
    logic [OPEN_ASM-1:0] second_q;
    logic [ ENTRY_W-1:0] first_index_q;
    logic [ ENTRY_W-1:0] second_index_q;
    logic                first_taken_q;
    logic                second_taken_q;

    assign first_next  = lowest_entry(search_set[search]);
    assign second_next = lowest_entry(search_set[search] & ~first_next);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        first_q <= '0;
        second_q <= '0;
        first_index_q <= '0;
        second_index_q <= '0;
        first_taken_q <= 1'b0;
        second_taken_q <= 1'b0;
      end else begin
        first_q <= first_next;
        second_q <= second_next;
        first_index_q <= entry_index(first_next);
        second_index_q <= entry_index(second_next);
        first_taken_q <= search_take[search] && (|(first_next & search_pick[search]));
        second_taken_q <= search_take[search] && (|(second_next & search_pick[search]));
      end
    end

    assign first[search] = first_q;
    assign second[search] = second_q;
    assign first_index[search] = first_index_q;
    assign second_index[search] = second_index_q;
    assign first_taken[search] = first_taken_q;
    assign second_taken[search] = second_taken_q;
  end

  // free entry offer
  logic first_usable;
  logic second_usable;

  assign first_usable = (|first[FreeSearch]) && !first_taken[FreeSearch];
  assign second_usable = (|second[FreeSearch]) && !second_taken[FreeSearch];
  assign free_ready_o = first_usable || second_usable;
  assign free_pick_o = first_usable ? first[FreeSearch] : second_usable ? second[FreeSearch] : '0;
  assign free_index_o = first_usable ? first_index[FreeSearch] : second_index[FreeSearch];

  // sweep offer
  assign sweep_pick_o = open_i & (!first_taken[SweepSearch] ? first[SweepSearch] :
                                  second_taken[SweepSearch] ? '0 : second[SweepSearch]);
  assign sweep_index_o = first_taken[SweepSearch] ? second_index[SweepSearch] :
                                                    first_index[SweepSearch];

  // age candidate
  // One entry at a time is offered for an age close. It is chosen a cycle ahead, and its stream
  // goes to the send side then, so the window answer and the pause bit of its endpoint arrive
  // with it. The candidate stays until it closes or is refused for its own stream. A refused
  // entry is deferred so the others get their turn, and the deferred set is cleared when nothing
  // else is past its age.
  thr_close_gate_t                gate_q;
  logic            [OPEN_ASM-1:0] age_cand_q;
  logic            [ ENTRY_W-1:0] age_cand_index_q;
  logic            [STREAM_W-1:0] age_cand_stream_q;
  logic                           age_cand_paused_q;
  logic            [OPEN_ASM-1:0] deferred_q;
  logic            [OPEN_ASM-1:0] deferred_d;
  logic            [OPEN_ASM-1:0] age_search;
  logic            [OPEN_ASM-1:0] age_next;
  logic            [STREAM_W-1:0] age_next_stream;
  logic                           stream_refused;
  logic                           gate_open;
  logic                           age_keep;

  always_comb begin
    age_search = expiring & ~deferred_q & ~age_cand_q;
    age_next = lowest_entry(age_search);
    age_next_stream = '0;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      age_next_stream |= age_next[entry] ? stream_i[entry] : '0;
    end
  end

  assign stream_refused = (|(age_cand_q & expired)) && (age_cand_paused_q || !win_open_i);
  assign gate_open = gate_q.below_mark && !gate_q.slots_low;
  assign age_live_o = gate_open && !stream_refused;
  assign age_candidate_o = age_cand_q;
  assign age_pick_o = age_live_o ? open_i & age_cand_q : '0;
  assign age_index_o = age_cand_index_q;
  assign age_keep = (|(age_cand_q & open_i)) && !age_close_i && !stream_refused;
  // The keep flag is late, so the send side gets the next stream and the flag apart and keeps the
  // candidate's stream itself.
  assign win_stream_o = age_next_stream;
  assign win_keep_o = age_keep;

  always_comb begin
    deferred_d = (deferred_q | (stream_refused ? age_cand_q : '0)) & open_i;
    if (age_search == '0) begin
      deferred_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_q <= '0;
      age_cand_q <= '0;
      age_cand_index_q <= '0;
      age_cand_stream_q <= '0;
      age_cand_paused_q <= 1'b0;
      deferred_q <= '0;
    end else begin
      gate_q <= close_gate_i;
      age_cand_q <= age_keep ? age_cand_q : age_next;
      age_cand_index_q <= age_keep ? age_cand_index_q : entry_index(age_next);
      age_cand_stream_q <= age_keep ? age_cand_stream_q : age_next_stream;
      age_cand_paused_q <= age_keep ? gate_q.paused[age_cand_stream_q[EP_W-1:0]] :
                                      gate_q.paused[age_next_stream[EP_W-1:0]];
      deferred_q <= deferred_d;
    end
  end

  // oldest open entry for eviction
  // Pairwise compares in two registered halves, the lower entry winning a
  // tie, so the pick is two cycles behind. Entries opened since are younger.
  localparam int unsigned Finalists = 8;
  localparam int unsigned FirstRounds = $clog2(OPEN_ASM / Finalists);

  logic [Finalists-1:0][    AGE_W:0] finalist_key_q;
  logic [Finalists-1:0][ENTRY_W-1:0] finalist_index_q;
  logic [Finalists-1:0][    AGE_W:0] finalist_key;
  logic [Finalists-1:0][ENTRY_W-1:0] finalist_index;
  logic [ OPEN_ASM-1:0]              oldest_d;
  logic [ OPEN_ASM-1:0]              oldest_q;

  always_comb begin
    logic [OPEN_ASM-1:0][AGE_W:0] key;
    logic [OPEN_ASM-1:0][ENTRY_W-1:0] index;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      key[entry]   = {open_i[entry], open_i[entry] ? age_i[entry] : AGE_W'(0)};
      index[entry] = ENTRY_W'(entry);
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
    logic [Finalists-1:0][AGE_W:0] key;
    logic [Finalists-1:0][ENTRY_W-1:0] index;
    key   = finalist_key_q;
    index = finalist_index_q;
    for (int unsigned round = 0; round < ENTRY_W - FirstRounds; round++) begin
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
    oldest_d[index[0]] = key[0][AGE_W];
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

  assign oldest_o = oldest_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(age_pick_expired, (age_pick_o & ~expired) == '0)
  `THR_ASSERT(age_index_matches, age_pick_o == '0 || entry_index(age_pick_o) == age_index_o)
  `THR_ASSERT(sweep_index_matches, sweep_pick_o == '0 || entry_index(sweep_pick_o) == sweep_index_o)
  // verilator lint_on SYNCASYNCNET

endmodule
