`include "thr_assert.svh"

module thr_knockout #(
    parameter  int unsigned NUM_INPUTS  = 32,
    parameter  int unsigned NUM_OUTPUTS = 4,
    localparam int unsigned INDEX_W     = $clog2(NUM_INPUTS),
    localparam int unsigned LIMIT_W     = $clog2(NUM_OUTPUTS + 1)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [ NUM_INPUTS-1:0]              request_i,
    input  logic [    LIMIT_W-1:0]              limit_i,
    output logic [ NUM_INPUTS-1:0]              grant_o,
    output logic [    LIMIT_W-1:0]              grant_count_o,
    output logic [    LIMIT_W-1:0]              owed_o,
    output logic [NUM_OUTPUTS-1:0]              win_valid_o,
    output logic [NUM_OUTPUTS-1:0][INDEX_W-1:0] win_index_o
);

  localparam int unsigned FirstSections = NUM_OUTPUTS / 2;
  localparam int unsigned LastSections = NUM_OUTPUTS - FirstSections;
  localparam int unsigned CountW = $clog2(NUM_INPUTS + 1);

  // The first active line at or after the offset of its set, wrapping, as a one-hot. The lines
  // from the offset on are searched as the lower half of a doubled vector, so that no line is
  // rotated and the offset reaches the search as a registered mask.
  function automatic logic [NUM_INPUTS-1:0] first_line(input logic [NUM_INPUTS-1:0] active,
                                                       input logic [NUM_INPUTS-1:0] from);
    logic [2*NUM_INPUTS-1:0] doubled;
    logic [2*NUM_INPUTS-1:0] below;
    doubled = {active, active & from};
    below   = doubled << 1;
    for (int span = 1; span < 2 * NUM_INPUTS; span *= 2) begin
      below |= below << span;
    end
    doubled &= ~below;
    return doubled[NUM_INPUTS-1:0] | doubled[2*NUM_INPUTS-1:NUM_INPUTS];
  endfunction

  function automatic logic [INDEX_W-1:0] line_index(input logic [NUM_INPUTS-1:0] onehot);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      index |= onehot[i] ? INDEX_W'(i) : '0;
    end
    return index;
  endfunction

  function automatic logic [NUM_INPUTS-1:0] lines_from(input logic [INDEX_W-1:0] offset);
    logic [NUM_INPUTS-1:0] from;
    for (int i = 0; i < NUM_INPUTS; i++) begin
      from[i] = INDEX_W'(i) >= offset;
    end
    return from;
  endfunction

  // set entering this cycle
  logic [NUM_INPUTS-1:0] busy_d, busy_q;
  logic [NUM_INPUTS-1:0] offer;
  logic [CountW-1:0] offer_count;
  logic [INDEX_W-1:0] offset_d, offset_q;
  logic [NUM_INPUTS-1:0] from_d, from_q;

  // set in the second stage
  logic [NUM_INPUTS-1:0] carry_d, carry_q;
  logic [NUM_INPUTS-1:0] carry_from_q;
  logic [INDEX_W-1:0] carry_next_d, carry_next_q;
  logic [LIMIT_W-1:0] carry_limit_d, carry_limit_q;
  logic [LIMIT_W-1:0] owed_d, owed_q;

  // section results
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] section_pick;
  logic [NUM_OUTPUTS-1:0] section_valid;
  logic [NUM_OUTPUTS-1:0][INDEX_W-1:0] section_input;
  logic [FirstSections-1:0] first_win;
  logic [LastSections-1:0] last_win;
  logic [NUM_INPUTS-1:0] first_grant, last_grant;
  logic [LIMIT_W-1:0] first_count, last_count;
  logic [NUM_OUTPUTS-1:0] win_valid_d;
  logic [NUM_OUTPUTS-1:0][INDEX_W-1:0] win_index_d;

  // A register offered in one set sits out the next, while the second stage may still take it.
  // Its line keeps its place in the set after next, which uses the offset of its own set.
  assign offer = request_i & ~busy_q;
  assign offer_count = CountW'($countones(offer));
  assign grant_count_o = (offer_count < CountW'(limit_i)) ? LIMIT_W'(offer_count) : limit_i;

  // One section per output, the first half in this cycle and the rest on the registered losers
  // in the next. Each section takes the first active line of those left by the one before.
  always_comb begin
    logic [NUM_INPUTS-1:0] active;
    active = offer;
    for (int s = 0; s < NUM_OUTPUTS; s++) begin
      if (s == FirstSections) begin
        carry_d = active;
        active  = carry_q;
      end
      section_pick[s]  = first_line(active, s < FirstSections ? from_q : carry_from_q);
      section_valid[s] = |active;
      section_input[s] = line_index(section_pick[s]);
      active &= ~section_pick[s];
    end
  end

  // first stage, limited by the queue
  always_comb begin
    first_grant  = '0;
    first_count  = '0;
    carry_next_d = offset_q;
    for (int s = 0; s < FirstSections; s++) begin
      first_win[s] = section_valid[s] && (LIMIT_W'(s) < limit_i);
      if (first_win[s]) begin
        first_grant |= section_pick[s];
        first_count  = LIMIT_W'(s + 1);
        carry_next_d = section_input[s] + 1'b1;
      end
    end
    carry_limit_d = (limit_i > LIMIT_W'(FirstSections)) ? limit_i - LIMIT_W'(FirstSections) : '0;
    busy_d = offer & ~first_grant;
    owed_d = grant_count_o - first_count;
  end

  // second stage, which also sets the offset for the set after next
  always_comb begin
    last_grant = '0;
    last_count = '0;
    offset_d   = carry_next_q;
    for (int s = 0; s < LastSections; s++) begin
      last_win[s] = section_valid[FirstSections+s] && (LIMIT_W'(s) < carry_limit_q);
      if (last_win[s]) begin
        last_grant |= section_pick[FirstSections+s];
        last_count = LIMIT_W'(s + 1);
        offset_d   = section_input[FirstSections+s] + 1'b1;
      end
    end
  end

  assign from_d  = lines_from(offset_d);
  assign grant_o = first_grant | last_grant;
  assign owed_o  = owed_q;

  // winners in queue order: the second stage finishes an older set
  always_comb begin
    win_valid_d = '0;
    win_index_d = '0;
    for (int s = 0; s < LastSections; s++) begin
      win_valid_d[s] = last_win[s];
      win_index_d[s] = section_input[FirstSections+s];
    end
    for (int s = 0; s < FirstSections; s++) begin
      if (first_win[s]) begin
        win_valid_d[32'(last_count)+s] = 1'b1;
        win_index_d[32'(last_count)+s] = section_input[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      from_q <= '1;
      busy_q <= '0;
      carry_q <= '0;
      carry_from_q <= '1;
      carry_next_q <= '0;
      carry_limit_q <= '0;
      owed_q <= '0;
      win_valid_o <= '0;
    end else begin
      offset_q <= offset_d;
      from_q <= from_d;
      busy_q <= busy_d;
      carry_q <= carry_d;
      carry_from_q <= from_q;
      carry_next_q <= carry_next_d;
      carry_limit_q <= carry_limit_d;
      owed_q <= owed_d;
      win_valid_o <= win_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    win_index_o <= win_index_d;
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  if (NUM_INPUTS < 2 || (1 << INDEX_W) != NUM_INPUTS) begin : gen_size_check
    $error("thr_knockout: NUM_INPUTS must be a power of two");
  end
  if (NUM_OUTPUTS < 2) begin : gen_outputs_check
    $error("thr_knockout: NUM_OUTPUTS must be at least two");
  end

  `THR_ASSERT(grant_requested, (grant_o & ~request_i) == '0)
  `THR_ASSERT(mask_follows_offset, from_q == lines_from(offset_q))
  `THR_ASSERT(grant_count_ones, $countones(first_grant) == 32'(first_count))
  `THR_ASSERT(second_stage_owed, last_count == owed_q)
  `THR_ASSERT(second_stage_busy, carry_q != '0 |-> busy_q != '0)
  `THR_ASSERT(stages_disjoint, (first_grant & last_grant) == '0)
  `THR_ASSERT(limit_in_range, 32'(limit_i) <= NUM_OUTPUTS)
  `THR_ASSERT(winners_packed, ((win_valid_o + 1'b1) & win_valid_o) == '0)
  `THR_ASSERT(carry_sits_out, (carry_q & ~busy_q) == '0)
  `THR_ASSERT(owed_within_carry, 32'(owed_q) <= $countones(carry_q) && carry_limit_q >= owed_q)
  `THR_ASSERT_KNOWN(request_known, request_i)
  `THR_COVER(all_outputs_busy,
             grant_count_o == LIMIT_W'(NUM_OUTPUTS) && offer_count > CountW'(NUM_OUTPUTS))
  `THR_COVER(limited_by_queue, limit_i < LIMIT_W'(NUM_OUTPUTS) && offer_count > CountW'(limit_i))
  `THR_COVER(sits_out, (request_i & busy_q) != '0)
  // verilator lint_on SYNCASYNCNET

endmodule
