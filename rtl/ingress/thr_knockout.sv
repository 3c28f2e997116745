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

  localparam int unsigned NumNodes = 2 * NUM_INPUTS;

  // lines and sections
  logic [INDEX_W-1:0] offset_d, offset_q;
  logic [NUM_INPUTS-1:0][INDEX_W-1:0] line_input;
  logic [NUM_INPUTS-1:0] line_request;
  logic [NUM_OUTPUTS-1:0] section_valid;
  logic [NUM_OUTPUTS-1:0][INDEX_W-1:0] section_input;
  logic [NUM_OUTPUTS-1:0] win_valid_d;

  // Line i carries input offset_q + i, so the left-most line of every contention element, which
  // has priority, moves with the offset.
  always_comb begin
    for (int i = 0; i < NUM_INPUTS; i++) begin
      line_input[i]   = offset_q + INDEX_W'(i);
      line_request[i] = request_i[line_input[i]];
    end
  end

  // One section per output. Each 2x2 contention element passes its left input when that is
  // active and its right input otherwise. Every input that does not win the section stays active
  // on its line and contends again in the next section.
  for (genvar s = 0; s < NUM_OUTPUTS; s++) begin : gen_section
    logic [NUM_INPUTS-1:0] line_active;
    logic [NumNodes-1:1] node_valid;
    logic [NumNodes-1:1][INDEX_W-1:0] node_input;

    if (s == 0) begin : gen_first
      assign line_active = line_request;
    end else begin : gen_next
      assign line_active = gen_section[s-1].gen_losers.line_loser;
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

    // the last section has no losers to pass on
    if (s < NUM_OUTPUTS - 1) begin : gen_losers
      logic [NUM_INPUTS-1:0] line_loser;

      always_comb begin
        for (int i = 0; i < NUM_INPUTS; i++) begin
          line_loser[i] = line_active[i] && !(node_valid[1] && node_input[1] == line_input[i]);
        end
      end
    end
  end

  // outputs allowed by the queue
  always_comb begin
    grant_o = '0;
    grant_count_o = '0;
    offset_d = offset_q;
    for (int s = 0; s < NUM_OUTPUTS; s++) begin
      win_valid_d[s] = section_valid[s] && (LIMIT_W'(s) < limit_i);
      if (win_valid_d[s]) begin
        grant_o[section_input[s]] = 1'b1;
        grant_count_o = LIMIT_W'(s + 1);
        offset_d = section_input[s] + 1'b1;
      end
    end
  end

  // priority offset and winner register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      win_valid_o <= '0;
    end else begin
      offset_q <= offset_d;
      win_valid_o <= win_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    win_index_o <= section_input;
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  if (NUM_INPUTS < 2 || (1 << INDEX_W) != NUM_INPUTS) begin : gen_size_check
    $error("thr_knockout: NUM_INPUTS must be a power of two");
  end

  `THR_ASSERT(grant_requested, (grant_o & ~request_i) == '0)
  `THR_ASSERT(grant_count_exact, 32'(grant_count_o) == (($countones(request_i)
              < 32'(limit_i)) ? $countones(request_i) : 32'(limit_i)))
  `THR_ASSERT(grant_count_ones, $countones(grant_o) == 32'(grant_count_o))
  `THR_ASSERT(limit_in_range, 32'(limit_i) <= NUM_OUTPUTS)
  `THR_ASSERT(winners_packed, ((win_valid_o + 1'b1) & win_valid_o) == '0)
  `THR_ASSERT_KNOWN(request_known, request_i)
  `THR_COVER(all_outputs_busy, grant_count_o == LIMIT_W'(NUM_OUTPUTS) && $countones(request_i)
             > NUM_OUTPUTS)
  `THR_COVER(limited_by_queue, limit_i < LIMIT_W'(NUM_OUTPUTS) && $countones(request_i)
             > 32'(limit_i))
  // verilator lint_on SYNCASYNCNET

endmodule
