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
    output logic [NUM_OUTPUTS-1:0]              win_valid_o,
    output logic [NUM_OUTPUTS-1:0][INDEX_W-1:0] win_index_o
);

  localparam int unsigned CountW = $clog2(NUM_INPUTS + 1);

  // Counts are kept as thermometer codes saturated at the number of outputs, where bit k is set
  // when the count exceeds k. Two of them add in one level of and-or gates.
  typedef logic [NUM_OUTPUTS-1:0] level_t;

  function automatic level_t level_add(input level_t a, input level_t b);
    level_t sum;
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      sum[k] = a[k] | b[k];
      for (int j = 0; j < k; j++) begin
        sum[k] |= a[j] & b[k-1-j];
      end
    end
    return sum;
  endfunction

  // active lines below each line, by a parallel prefix of depth log2 of the inputs
  function automatic level_t [NUM_INPUTS-1:0] levels_below(input logic [NUM_INPUTS-1:0] lines);
    level_t [NUM_INPUTS-1:0] below;
    below[0] = '0;
    for (int i = 1; i < NUM_INPUTS; i++) begin
      below[i] = level_t'(lines[i-1]);
    end
    for (int span = 1; span < NUM_INPUTS; span *= 2) begin
      for (int i = NUM_INPUTS - 1; i >= span; i--) begin
        below[i] = level_add(below[i], below[i-span]);
      end
    end
    return below;
  endfunction

  function automatic level_t to_level(input logic [LIMIT_W-1:0] count);
    level_t level;
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      level[k] = count > LIMIT_W'(k);
    end
    return level;
  endfunction

  // priority mask and the set of this cycle
  logic [NUM_INPUTS-1:0] from_d, from_q;
  logic [NUM_INPUTS-1:0] upper, lower;
  level_t [NUM_INPUTS-1:0] upper_below, lower_below;
  level_t upper_total;
  level_t limit_level;
  level_t [NUM_INPUTS-1:0] rank;
  logic [CountW-1:0] request_count;

  // winners
  logic [NUM_INPUTS-1:0] grant;
  logic [NUM_INPUTS-1:0] last;
  logic [NUM_INPUTS-1:0] above;
  logic [NUM_OUTPUTS-1:0][NUM_INPUTS-1:0] section_pick;
  logic [NUM_OUTPUTS-1:0] win_valid_d;
  logic [NUM_OUTPUTS-1:0][INDEX_W-1:0] win_index_d;

  // Line order starts at the lowest line of the mask and wraps to line 0, so the rank of a line
  // is the number of active lines ahead of it in that order. An empty mask starts at line 0 too.
  assign upper = request_i & from_q;
  assign lower = request_i & ~from_q;
  assign upper_below = levels_below(upper);
  assign lower_below = levels_below(lower);
  assign upper_total = level_add(upper_below[NUM_INPUTS-1], level_t'(upper[NUM_INPUTS-1]));
  assign limit_level = to_level(limit_i);

  always_comb begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      rank[i]  = from_q[i] ? upper_below[i] : level_add(upper_total, lower_below[i]);
      grant[i] = request_i[i] && |(limit_level & ~rank[i]);
    end
  end

  assign request_count = CountW'($countones(request_i));
  assign grant_count_o = (request_count < CountW'(limit_i)) ? LIMIT_W'(request_count) : limit_i;
  assign grant_o = grant;

  // winner k is the granted line of rank k
  always_comb begin
    for (int k = 0; k < NUM_OUTPUTS; k++) begin
      win_index_d[k] = '0;
      for (int i = 0; i < NUM_INPUTS; i++) begin
        section_pick[k][i] = grant[i] && (k == 0 || rank[i][k-1]) && !rank[i][k];
        win_index_d[k] |= section_pick[k][i] ? INDEX_W'(i) : '0;
      end
      win_valid_d[k] = |section_pick[k];
    end
  end

  // the next order starts after the last winner, which is in the lower lines if any won there
  assign last = |(grant & ~from_q) ? (grant & ~from_q) : (grant & from_q);

  always_comb begin
    above = last;
    for (int span = 1; span < NUM_INPUTS; span *= 2) begin
      above |= above >> span;
    end
    from_d = |grant ? ~above : from_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      from_q <= '1;
      win_valid_o <= '0;
    end else begin
      from_q <= from_d;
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

  `THR_ASSERT(grant_requested, (grant_o & ~request_i) == '0)
  `THR_ASSERT(grant_count_ones, $countones(grant_o) == 32'(grant_count_o))
  `THR_ASSERT(winners_counted, $countones(win_valid_d) == 32'(grant_count_o))
  `THR_ASSERT(mask_contiguous, ((~from_q + 1'b1) & ~from_q) == '0)
  `THR_ASSERT(limit_in_range, 32'(limit_i) <= NUM_OUTPUTS)
  `THR_ASSERT(winners_packed, ((win_valid_o + 1'b1) & win_valid_o) == '0)
  `THR_ASSERT_KNOWN(request_known, request_i)
  `THR_COVER(all_outputs_busy,
             grant_count_o == LIMIT_W'(NUM_OUTPUTS) && request_count > CountW'(NUM_OUTPUTS))
  `THR_COVER(limited_by_queue,
             limit_i < LIMIT_W'(NUM_OUTPUTS) && request_count > CountW'(limit_i))
  `THR_COVER(wrapped, (upper != '0) && (lower != '0) && grant_count_o > LIMIT_W'(1))
  // verilator lint_on SYNCASYNCNET

endmodule
