`include "thr_assert.svh"

// Two banks written and read alternately, so that two entries can enter and
// two can leave per cycle. Lane 0 is the older entry on both sides.
module thr_lane_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned BANK_DEPTH = 2,
    localparam int unsigned BankCountWidth = $clog2(BANK_DEPTH + 1),
    localparam int unsigned CountWidth = $clog2(2 * BANK_DEPTH + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [           1:0]            push_valid_i,
    output logic [           1:0]            push_ready_o,
    input  logic [           1:0][WIDTH-1:0] push_data_i,
    output logic [           1:0]            pop_valid_o,
    input  logic [           1:0]            pop_ready_i,
    output logic [           1:0][WIDTH-1:0] pop_data_o,
    output logic [CountWidth-1:0]            count_o
);

  logic write_bank_q;
  logic read_bank_q;
  logic push_first;
  logic push_second;
  logic pop_first;
  logic pop_second;

  logic [1:0] bank_push_valid;
  logic [1:0] bank_push_ready;
  logic [1:0][WIDTH-1:0] bank_push_data;
  logic [1:0] bank_pop_valid;
  logic [1:0] bank_pop_ready;
  logic [1:0][WIDTH-1:0] bank_pop_data;
  logic [1:0][BankCountWidth-1:0] bank_count;

  // the bank written next never holds more entries than the other one
  assign push_ready_o[0] = bank_push_ready[write_bank_q];
  assign push_ready_o[1] = bank_push_ready[write_bank_q] && bank_push_ready[!write_bank_q];
  assign push_first = push_valid_i[0] && push_ready_o[0];
  assign push_second = push_valid_i[1] && push_ready_o[1] && push_first;

  assign pop_valid_o[0] = bank_pop_valid[read_bank_q];
  assign pop_valid_o[1] = bank_pop_valid[!read_bank_q] && pop_valid_o[0];
  assign pop_data_o[0] = bank_pop_data[read_bank_q];
  assign pop_data_o[1] = bank_pop_data[!read_bank_q];
  assign pop_first = bank_pop_valid[read_bank_q] && pop_ready_i[0];
  assign pop_second = bank_pop_valid[!read_bank_q] && pop_ready_i[1] && pop_first;

  assign count_o = CountWidth'(bank_count[0]) + CountWidth'(bank_count[1]);

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      if (bank == 32'(write_bank_q)) begin
        bank_push_valid[bank] = push_first;
        bank_push_data[bank]  = push_data_i[0];
      end else begin
        bank_push_valid[bank] = push_second;
        bank_push_data[bank]  = push_data_i[1];
      end
      bank_pop_ready[bank] = (bank == 32'(read_bank_q)) ? pop_first : pop_second;
    end
  end

  // bank pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_bank_q <= 1'b0;
      read_bank_q  <= 1'b0;
    end else begin
      write_bank_q <= write_bank_q ^ (push_first ^ push_second);
      read_bank_q  <= read_bank_q ^ (pop_first ^ pop_second);
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    thr_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(bank_push_valid[bank]),
        .push_ready_o(bank_push_ready[bank]),
        .push_data_i (bank_push_data[bank]),
        .pop_valid_o (bank_pop_valid[bank]),
        .pop_ready_i (bank_pop_ready[bank]),
        .pop_data_o  (bank_pop_data[bank]),
        .count_o     (bank_count[bank])
    );
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(push_lanes_ordered, push_valid_i[1] |-> push_valid_i[0])
  `THR_ASSERT(pop_lanes_ordered, pop_ready_i[1] && pop_valid_o[1] |-> pop_ready_i[0])
  `THR_ASSERT(
      banks_balanced,
      (bank_count[write_bank_q] == bank_count[!write_bank_q]) || (bank_count[write_bank_q] + 1'b1 == bank_count[!write_bank_q]))
  `THR_ASSERT(head_bank_leads, !bank_pop_valid[read_bank_q] |-> !bank_pop_valid[!read_bank_q])
  `THR_ASSERT_HANDSHAKE(pop_lane0, pop_valid_o[0], pop_ready_i[0], pop_data_o[0])
  `THR_COVER(two_in_two_out, push_second && pop_second)
  // verilator lint_on SYNCASYNCNET

endmodule
