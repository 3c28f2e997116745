`include "thr_assert.svh"

// The lanes decide on the two oldest copies held here, so that the search
// starts from flops. Ready depends on the fill level only.
module thr_asm_window
  import thr_pkg::*;
  import thr_asm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic run_i,

    input  logic      [1:0] in_valid_i,
    output logic      [1:0] in_ready_o,
    input  thr_copy_t [1:0] in_copy_i,

    // lanes of the decide stage
    output thr_copy_t [1:0] head_o,
    output logic      [1:0] head_valid_o,
    input  logic      [1:0] consumed_i,

    // entry state for the match a cycle ahead
    input  logic [OPEN_ASM-1:0]               open_i,
    input  logic [OPEN_ASM-1:0][STREAM_W-1:0] stream_i,
    input  logic [OPEN_ASM-1:0]               free_pick_i,
    input  logic                              open_a_i,
    input  logic                              open_b_i,
    input  logic [OPEN_ASM-1:0]               close_set_i,
    output logic [         1:0][OPEN_ASM-1:0] match_o
);

  thr_copy_t [  WINDOW_SLOTS-1:0] window_q;
  logic      [WINDOW_COUNT_W-1:0] window_count_q;
  logic      [               1:0] accept;

  assign head_valid_o[0] = window_count_q != '0;
  assign head_valid_o[1] = window_count_q > WINDOW_COUNT_W'(1);
  assign in_ready_o[0] = run_i && in_valid_i[0] && window_count_q < WINDOW_COUNT_W'(WINDOW_SLOTS);
  assign in_ready_o[1] = run_i && in_valid_i[1] &&
                         window_count_q < WINDOW_COUNT_W'(WINDOW_SLOTS - 1);
  assign accept = in_ready_o;
  assign head_o = window_q[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_count_q <= '0;
    end else begin
      window_count_q <= window_count_q - WINDOW_COUNT_W'(consumed_i[0]) -
                        WINDOW_COUNT_W'(consumed_i[1]) + WINDOW_COUNT_W'(accept[0]) +
                        WINDOW_COUNT_W'(accept[1]);
    end
  end

  // The next window is formed for each possible number of copies consumed,
  // so that the late lane decisions only drive the last mux.
  thr_copy_t [2:0][WINDOW_SLOTS-1:0] window_next;

  always_comb begin
    for (int unsigned used = 0; used < 3; used++) begin
      for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
        logic [WINDOW_COUNT_W:0] source;
        logic [WINDOW_COUNT_W:0] arrival;
        source  = (WINDOW_COUNT_W + 1)'(slot + used);
        arrival = source - (WINDOW_COUNT_W + 1)'(window_count_q);
        if (source < (WINDOW_COUNT_W + 1)'(window_count_q)) begin
          window_next[used][slot] = window_q[source[1:0]];
        end else if (arrival < (WINDOW_COUNT_W + 1)'(2)) begin
          window_next[used][slot] = in_copy_i[arrival[0]];
        end else begin
          window_next[used][slot] = window_q[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (consumed_i[1]) begin
      window_q <= window_next[2];
    end else if (consumed_i[0]) begin
      window_q <= window_next[1];
    end else begin
      window_q <= window_next[0];
    end
  end

  // stream match, a cycle ahead
  // Every copy that can sit in lane 0 or 1 next cycle (the four window slots and the two inputs)
  // is compared with the entries now, and the result is picked by the window's own shift. An
  // entry opened in this cycle takes the compare with the opening copy, and the entries closed in
  // it are masked last, so that the late lane decisions drive only the final mux.
  localparam int unsigned Sources = WINDOW_SLOTS + 2;

  logic [Sources-1:0][STREAM_W-1:0]               source_stream;
  logic [Sources-1:0][OPEN_ASM-1:0]               source_match;
  logic [Sources-1:0]                             source_opened;
  logic [        2:0][         1:0][OPEN_ASM-1:0] match_next;
  logic [        1:0][OPEN_ASM-1:0]               match_q;

  always_comb begin
    for (int unsigned slot = 0; slot < WINDOW_SLOTS; slot++) begin
      source_stream[slot] = window_q[slot].stream;
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      source_stream[WINDOW_SLOTS+lane] = in_copy_i[lane].stream;
    end
    for (int unsigned source = 0; source < Sources; source++) begin
      source_opened[source] = (open_a_i && source_stream[source] == window_q[0].stream) ||
                              (open_b_i && source_stream[source] == window_q[1].stream);
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        source_match[source][entry] = free_pick_i[entry] ? source_opened[source] :
            open_i[entry] && stream_i[entry] == source_stream[source];
      end
    end
    for (int unsigned used = 0; used < 3; used++) begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        logic [WINDOW_COUNT_W:0] source;
        logic [WINDOW_COUNT_W:0] arrival;
        source  = (WINDOW_COUNT_W + 1)'(slot + used);
        arrival = source - (WINDOW_COUNT_W + 1)'(window_count_q);
        if (source < (WINDOW_COUNT_W + 1)'(window_count_q)) begin
          match_next[used][slot] = source_match[source[1:0]];
        end else if (arrival < (WINDOW_COUNT_W + 1)'(2)) begin
          match_next[used][slot] = source_match[WINDOW_SLOTS+arrival[0]];
        end else begin
          match_next[used][slot] = source_match[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= '0;
    end else if (consumed_i[1]) begin
      match_q <= match_next[2] & {2{~close_set_i}};
    end else if (consumed_i[0]) begin
      match_q <= match_next[1] & {2{~close_set_i}};
    end else begin
      match_q <= match_next[0] & {2{~close_set_i}};
    end
  end

  assign match_o = match_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(in_lanes_ordered, in_valid_i[1] |-> in_valid_i[0])
  `THR_ASSERT(in_ready_ordered, in_ready_o[1] |-> in_ready_o[0])
  `THR_ASSERT(ready_only_when_valid, (in_ready_o & ~in_valid_i) == '0)
  `THR_ASSERT(window_within_slots, window_count_q <= WINDOW_COUNT_W'(WINDOW_SLOTS))
  `THR_ASSERT(consume_only_held, 32'(consumed_i[0]) + 32'(consumed_i[1]) <= 32'(window_count_q))
  `THR_ASSERT(consume_lanes_ordered, consumed_i[1] |-> consumed_i[0])
  `THR_ASSERT(one_entry_per_stream_a, $onehot0(match_q[0]))
  `THR_ASSERT(one_entry_per_stream_b, $onehot0(match_q[1]))
  `THR_ASSERT_KNOWN(in_valid_known, in_valid_i)

`ifndef SYNTHESIS
  // the registered match against the compare it stands for
  logic [1:0][OPEN_ASM-1:0] match_direct;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        match_direct[lane][entry] = open_i[entry] && stream_i[entry] == window_q[lane].stream;
      end
    end
  end

  // a lane without a copy holds unknown data in four states
  `THR_ASSERT(match_current_a, head_valid_o[0] |-> match_q[0] == match_direct[0])
  `THR_ASSERT(match_current_b, head_valid_o[1] |-> match_q[1] == match_direct[1])

  // Reference queue with its head at slot zero, filled in lane order. The lanes must show its
  // two oldest copies.
  thr_copy_t shadow_q[WINDOW_SLOTS];

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < WINDOW_SLOTS; slot++) begin
      int source;
      int lane;
      source = slot + int'(consumed_i[0]) + int'(consumed_i[1]);
      lane   = source - int'(window_count_q);
      if (source < int'(window_count_q)) begin
        shadow_q[slot] <= shadow_q[source];
      end else if (lane >= 0 && lane < 2 && accept[lane]) begin
        shadow_q[slot] <= in_copy_i[lane];
      end
    end
  end

  `THR_ASSERT(lane_a_is_oldest, head_valid_o[0] |-> head_o[0] == shadow_q[0])
  `THR_ASSERT(lane_b_is_second, head_valid_o[1] |-> head_o[1] == shadow_q[1])
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
