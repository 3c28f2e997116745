// Stand-in for thr_asm_window in the assembler packet proof: a queue of two copies that shows
// its copies in the lanes and matches them with the entries directly. The window itself is
// proved on its own, and simulation checks its registered match against the same compare.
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

    output thr_copy_t [1:0] head_o,
    output logic      [1:0] head_valid_o,
    input  logic      [1:0] consumed_i,

    input  logic [OPEN_ASM-1:0]               open_i,
    input  logic [OPEN_ASM-1:0][STREAM_W-1:0] stream_i,
    input  logic [OPEN_ASM-1:0]               free_pick_i,
    input  logic                              open_a_i,
    input  logic                              open_b_i,
    input  logic [OPEN_ASM-1:0]               close_set_i,
    output logic [         1:0][OPEN_ASM-1:0] match_o
);

  thr_copy_t [1:0] held_q;
  logic [1:0] count_q;
  logic [1:0] left;

  assign in_ready_o[0] = run_i && in_valid_i[0] && count_q < 2'd2;
  assign in_ready_o[1] = run_i && in_valid_i[1] && count_q == 2'd0;
  assign head_valid_o[0] = count_q != 2'd0;
  assign head_valid_o[1] = count_q == 2'd2;
  assign head_o = held_q;
  assign left = count_q - 2'(consumed_i[0]) - 2'(consumed_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= left + 2'(in_ready_o[0]) + 2'(in_ready_o[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (left == 2'd1) begin
      held_q[0] <= consumed_i[0] ? held_q[1] : held_q[0];
      held_q[1] <= in_copy_i[0];
    end else if (left == 2'd0) begin
      held_q <= in_copy_i;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        match_o[lane][entry] = open_i[entry] && stream_i[entry] == held_q[lane].stream;
      end
    end
  end

  logic unused;
  assign unused = ^{free_pick_i, open_a_i, open_b_i, close_set_i};

endmodule
