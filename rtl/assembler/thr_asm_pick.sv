`include "thr_assert.svh"

// Free, age, sweep and eviction candidates, each found a cycle or two ahead
// of the lane decisions that use them.
module thr_asm_pick
  import thr_pkg::*;
  import thr_asm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [OPEN_ASM-1:0]            open_i,
    input logic [OPEN_ASM-1:0]            closing_i,
    input logic [OPEN_ASM-1:0][AGE_W-1:0] age_i,
    input logic                           age_hold_i,

    // decisions of the current cycle
    input logic slot_take_i,
    input logic age_close_i,
    input logic sweep_close_i,

    output logic [OPEN_ASM-1:0] free_entries_o,
    output logic [OPEN_ASM-1:0] expired_o,
    output logic [OPEN_ASM-1:0] free_pick_o,
    output logic [ ENTRY_W-1:0] free_index_o,
    output logic                free_ready_o,

    output logic [       1:0]               age_live_o,
    output logic [       1:0][OPEN_ASM-1:0] age_candidate_o,
    output logic [OPEN_ASM-1:0]             age_pick_o,
    output logic [ ENTRY_W-1:0]             age_index_o,
    output logic [OPEN_ASM-1:0]             sweep_pick_o,
    output logic [ ENTRY_W-1:0]             sweep_index_o,
    output logic [OPEN_ASM-1:0]             oldest_o
);

  logic [OPEN_ASM-1:0] expiring;

  always_comb begin
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      expired_o[entry] = open_i[entry] && age_i[entry] >= AGE_W'(ASM_AGE_LIMIT);
      expiring[entry]  = open_i[entry] && age_i[entry] >= AGE_W'(ASM_AGE_LIMIT - 1);
    end
  end

  assign free_entries_o = ~open_i & ~closing_i;

  // free entry candidates
  // The two lowest free entries are found a cycle ahead. An entry freed in
  // that cycle is offered one cycle later, and the one taken in it is
  // skipped, which keeps the priority search out of the lane decisions.
  logic [OPEN_ASM-1:0] candidate_first;
  logic [OPEN_ASM-1:0] candidate_second;
  logic [OPEN_ASM-1:0] candidate_first_q;
  logic [OPEN_ASM-1:0] candidate_second_q;
  logic [ ENTRY_W-1:0] candidate_first_index_q;
  logic [ ENTRY_W-1:0] candidate_second_index_q;
  logic                first_taken_q;
  logic                second_taken_q;
  logic                first_usable;
  logic                second_usable;

  assign candidate_first = lowest_entry(free_entries_o);
  assign candidate_second = lowest_entry(free_entries_o & ~candidate_first);

  assign first_usable = (|candidate_first_q) && !first_taken_q;
  assign second_usable = (|candidate_second_q) && !second_taken_q;
  assign free_ready_o = first_usable || second_usable;
  assign free_pick_o = first_usable ? candidate_first_q : second_usable ? candidate_second_q : '0;
  assign free_index_o = first_usable ? candidate_first_index_q : candidate_second_index_q;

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
      first_taken_q <= slot_take_i && (|(candidate_first & free_pick_o));
      second_taken_q <= slot_take_i && (|(candidate_second & free_pick_o));
    end
  end

  // age and sweep candidates
  // The two lowest entries past their age in the next cycle, and the two lowest open ones, are
  // found a cycle ahead, like the free candidates, and the one closed in that cycle is skipped.
  // A candidate closed for another reason leaves a cycle without that close, and an entry opened
  // in that cycle is swept a cycle later.
  logic [OPEN_ASM-1:0] age_first;
  logic [OPEN_ASM-1:0] age_second;
  logic [OPEN_ASM-1:0] sweep_first;
  logic [OPEN_ASM-1:0] sweep_second;
  logic [OPEN_ASM-1:0] age_first_q;
  logic [OPEN_ASM-1:0] age_second_q;
  logic [OPEN_ASM-1:0] sweep_first_q;
  logic [OPEN_ASM-1:0] sweep_second_q;
  logic [ ENTRY_W-1:0] age_first_index_q;
  logic [ ENTRY_W-1:0] age_second_index_q;
  logic [ ENTRY_W-1:0] sweep_first_index_q;
  logic [ ENTRY_W-1:0] sweep_second_index_q;
  logic                age_first_taken_q;
  logic                age_second_taken_q;
  logic                sweep_first_taken_q;
  logic                sweep_second_taken_q;

  assign age_first = lowest_entry(expiring);
  assign age_second = lowest_entry(expiring & ~age_first);
  assign sweep_first = lowest_entry(open_i);
  assign sweep_second = lowest_entry(open_i & ~sweep_first);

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

  assign age_pick_o = age_hold_q ? '0 :
                      open_i & (!age_first_taken_q ? age_first_q :
                                age_second_taken_q ? '0 : age_second_q);
  assign sweep_pick_o = open_i & (!sweep_first_taken_q ? sweep_first_q :
                                  sweep_second_taken_q ? '0 : sweep_second_q);
  assign age_index_o = age_first_taken_q ? age_second_index_q : age_first_index_q;
  assign sweep_index_o = sweep_first_taken_q ? sweep_second_index_q : sweep_first_index_q;
  assign age_live_o[0] = !age_hold_q && !age_first_taken_q;
  assign age_live_o[1] = !age_hold_q && age_first_taken_q && !age_second_taken_q;
  assign age_candidate_o = {age_second_q, age_first_q};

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
      age_first_taken_q <= age_close_i && (|(age_first & age_pick_o));
      age_second_taken_q <= age_close_i && (|(age_second & age_pick_o));
      sweep_first_taken_q <= sweep_close_i && (|(sweep_first & sweep_pick_o));
      sweep_second_taken_q <= sweep_close_i && (|(sweep_second & sweep_pick_o));
    end
  end

  // oldest open entry for eviction
  // Pairwise compares in two registered halves, the lower entry winning a
  // tie, so the pick is two cycles behind. Entries opened since are younger.
  localparam int unsigned Finalists = 8;
  localparam int unsigned FirstRounds = $clog2(OPEN_ASM / Finalists);

  logic [Finalists-1:0][  AGE_W:0] finalist_key_q;
  logic [Finalists-1:0][ENTRY_W-1:0] finalist_index_q;
  logic [Finalists-1:0][  AGE_W:0] finalist_key;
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
  `THR_ASSERT(age_pick_expired, (age_pick_o & ~expired_o) == '0)
  `THR_ASSERT(age_index_matches, age_pick_o == '0 || entry_index(age_pick_o) == age_index_o)
  `THR_ASSERT(sweep_index_matches,
              sweep_pick_o == '0 || entry_index(sweep_pick_o) == sweep_index_o)
  // verilator lint_on SYNCASYNCNET

endmodule
