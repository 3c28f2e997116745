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

  localparam int unsigned NumNodes = 2 * NUM_INPUTS;
  localparam int unsigned FirstSections = NUM_OUTPUTS / 2;
  localparam int unsigned LastSections = NUM_OUTPUTS - FirstSections;
  localparam int unsigned CountW = $clog2(NUM_INPUTS + 1);

  // set entering this cycle
  logic [NUM_INPUTS-1:0] busy_d, busy_q;
  logic [NUM_INPUTS-1:0] offer;
  logic [CountW-1:0] offer_count;
  logic [INDEX_W-1:0] offset_d, offset_q;
  logic [NUM_INPUTS-1:0][INDEX_W-1:0] first_input;
  logic [NUM_INPUTS-1:0] first_request;

  // set in the second stage
  logic [NUM_INPUTS-1:0] carry_d, carry_q;
  logic [INDEX_W-1:0] carry_offset_q;
  logic [INDEX_W-1:0] carry_next_d, carry_next_q;
  logic [LIMIT_W-1:0] carry_limit_d, carry_limit_q;
  logic [LIMIT_W-1:0] owed_d, owed_q;
  logic [NUM_INPUTS-1:0][INDEX_W-1:0] last_input;

  // section results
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

  always_comb begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      first_input[i]   = offset_q + INDEX_W'(i);
      first_request[i] = offer[first_input[i]];
      last_input[i]    = carry_offset_q + INDEX_W'(i);
    end
  end

  // One section per output, the first half in this cycle and the rest on the registered losers
  // in the next. Each 2x2 contention element passes its left input when that is active.
  for (genvar s = 0; s < NUM_OUTPUTS; s++) begin : gen_section
    logic [NUM_INPUTS-1:0] line_active;
    logic [NUM_INPUTS-1:0][INDEX_W-1:0] line_input;
    logic [NumNodes-1:1] node_valid;
    logic [NumNodes-1:1][INDEX_W-1:0] node_input;

    if (s == 0) begin : gen_first
      assign line_active = first_request;
    end else if (s == FirstSections) begin : gen_carried
      assign line_active = carry_q;
    end else begin : gen_next
      assign line_active = gen_section[s-1].gen_losers.line_loser;
    end

    if (s < FirstSections) begin : gen_early
      assign line_input = first_input;
    end else begin : gen_late
      assign line_input = last_input;
    end

    always_comb begin
      for (int i = 0; i < NUM_INPUTS; i++) begin
        node_valid[NUM_INPUTS+i] = line_active[i];
        node_input[NUM_INPUTS+i] = line_input[i];
      end
      for (int n = NUM_INPUTS - 1; n >= 1; n--) begin
        node_valid[n] = node_valid[2*n] || node_valid[2*n+1];
        node_input[n] = node_valid[2*n] ? node_input[2*n] : node_input[2*n+1];
      end
    end

    assign section_valid[s] = node_valid[1];
    assign section_input[s] = node_input[1];

    // The winner's line is found by a prefix OR beside the tree, which is shallower than
    // comparing the winning index against every line.
    if (s < NUM_OUTPUTS - 1) begin : gen_losers
      logic [NUM_INPUTS-1:0] line_loser;
      logic [NUM_INPUTS-1:0] line_ahead;

      always_comb begin
        logic [NUM_INPUTS-1:0] level;
        line_ahead = line_active;
        for (int d = 1; d < NUM_INPUTS; d = 2 * d) begin
          level = line_ahead;
          for (int i = d; i < NUM_INPUTS; i++) begin
            line_ahead[i] = level[i] || level[i-d];
          end
        end
        line_loser[0] = 1'b0;
        for (int i = 1; i < NUM_INPUTS; i++) begin
          line_loser[i] = line_active[i] && line_ahead[i-1];
        end
      end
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
        first_grant[section_input[s]] = 1'b1;
        first_count = LIMIT_W'(s + 1);
        carry_next_d = section_input[s] + 1'b1;
      end
    end
    carry_limit_d = (limit_i > LIMIT_W'(FirstSections)) ? limit_i - LIMIT_W'(FirstSections) : '0;
    carry_d = gen_section[FirstSections-1].gen_losers.line_loser;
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
        last_grant[section_input[FirstSections+s]] = 1'b1;
        last_count = LIMIT_W'(s + 1);
        offset_d = section_input[FirstSections+s] + 1'b1;
      end
    end
  end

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
      busy_q <= '0;
      carry_q <= '0;
      carry_offset_q <= '0;
      carry_next_q <= '0;
      carry_limit_q <= '0;
      owed_q <= '0;
      win_valid_o <= '0;
    end else begin
      offset_q <= offset_d;
      busy_q <= busy_d;
      carry_q <= carry_d;
      carry_offset_q <= offset_q;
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
  `THR_ASSERT(grant_count_ones, $countones(first_grant) == 32'(first_count))
  `THR_ASSERT(second_stage_owed, last_count == owed_q)
  `THR_ASSERT(second_stage_busy, carry_q != '0 |-> busy_q != '0)
  `THR_ASSERT(stages_disjoint, (first_grant & last_grant) == '0)
  `THR_ASSERT(limit_in_range, 32'(limit_i) <= NUM_OUTPUTS)
  `THR_ASSERT(winners_packed, ((win_valid_o + 1'b1) & win_valid_o) == '0)
  `THR_ASSERT_KNOWN(request_known, request_i)
  `THR_COVER(all_outputs_busy,
             grant_count_o == LIMIT_W'(NUM_OUTPUTS) && offer_count > CountW'(NUM_OUTPUTS))
  `THR_COVER(limited_by_queue, limit_i < LIMIT_W'(NUM_OUTPUTS) && offer_count > CountW'(limit_i))
  `THR_COVER(sits_out, (request_i & busy_q) != '0)
  // verilator lint_on SYNCASYNCNET

endmodule
