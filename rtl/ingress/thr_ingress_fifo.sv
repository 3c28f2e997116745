`include "thr_assert.svh"

module thr_ingress_fifo
  import thr_pkg::*;
#(
    parameter  int unsigned NUM_BANKS  = 4,
    parameter  int unsigned BANK_DEPTH = 16,
    localparam int unsigned NUM_LANES  = 2,
    localparam int unsigned COUNT_W    = $clog2(NUM_BANKS * BANK_DEPTH + 1),
    localparam int unsigned PUSH_W     = $clog2(NUM_BANKS + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic           [NUM_BANKS-1:0] push_valid_i,
    input  thr_ing_entry_t [NUM_BANKS-1:0] push_entry_i,
    output logic           [NUM_LANES-1:0] pop_valid_o,
    input  logic           [NUM_LANES-1:0] pop_ready_i,
    output thr_ing_entry_t [NUM_LANES-1:0] pop_entry_o,
    output logic           [  COUNT_W-1:0] count_o
);

  localparam int unsigned BankW = $clog2(NUM_BANKS);
  localparam int unsigned PtrW = $clog2(BANK_DEPTH);
  localparam int unsigned Capacity = NUM_BANKS * BANK_DEPTH;

  logic [NUM_BANKS-1:0][PtrW:0] write_ptr_d, write_ptr_q;
  logic [NUM_BANKS-1:0][PtrW:0] read_ptr_d, read_ptr_q;
  logic [BankW-1:0] write_bank_d, write_bank_q;
  logic [BankW-1:0] read_bank_d, read_bank_q;
  logic [COUNT_W-1:0] count_d, count_q;
  logic [NUM_BANKS-1:0] bank_empty, bank_full;
  logic [NUM_BANKS-1:0] bank_write, bank_read;
  thr_ing_entry_t [NUM_BANKS-1:0] bank_entry;
  thr_ing_entry_t [NUM_BANKS-1:0] bank_head;
  logic [PUSH_W-1:0] push_count;
  logic [NUM_LANES-1:0] lane_pop;
  logic [1:0] pop_count;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank_state
    assign bank_empty[b] = write_ptr_q[b] == read_ptr_q[b];
    assign bank_full[b]  = write_ptr_q[b] == {~read_ptr_q[b][PtrW], read_ptr_q[b][PtrW-1:0]};
  end

  // shifter, lane j goes to bank write_bank_q + j
  always_comb begin
    push_count = '0;
    for (int j = 0; j < NUM_BANKS; j++) begin
      if (push_valid_i[j]) begin
        push_count = PUSH_W'(j + 1);
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [BankW-1:0] lane;
      lane = BankW'(b) - write_bank_q;
      bank_write[b] = push_valid_i[lane];
      bank_entry[b] = push_entry_i[lane];
    end
  end

  // two oldest entries
  always_comb begin
    for (int j = 0; j < NUM_LANES; j++) begin
      logic [BankW-1:0] bank;
      bank = read_bank_q + BankW'(j);
      pop_entry_o[j] = bank_head[bank];
    end
    pop_valid_o[0] = !bank_empty[read_bank_q];
    pop_valid_o[1] = pop_valid_o[0] && !bank_empty[read_bank_q+1'b1];
    lane_pop = pop_valid_o & pop_ready_i;
    pop_count = 2'(lane_pop[0]) + 2'(lane_pop[1]);

    bank_read = '0;
    for (int j = 0; j < NUM_LANES; j++) begin
      bank_read[read_bank_q+BankW'(j)] = lane_pop[j];
    end
  end

  // pointers
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      write_ptr_d[b] = write_ptr_q[b] + (PtrW + 1)'(bank_write[b]);
      read_ptr_d[b]  = read_ptr_q[b] + (PtrW + 1)'(bank_read[b]);
    end
    write_bank_d = write_bank_q + BankW'(push_count);
    read_bank_d = read_bank_q + BankW'(pop_count);
    count_d = count_q + COUNT_W'(push_count) - COUNT_W'(pop_count);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      write_bank_q <= '0;
      read_bank_q <= '0;
      count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      write_bank_q <= write_bank_d;
      read_bank_q <= read_bank_d;
      count_q <= count_d;
    end
  end

  // Every cycle may write all banks and read two, so each bank is a flop array of its own,
  // BANK_DEPTH entries deep and well under the RAM size.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : gen_bank
    thr_ing_entry_t mem_q[BANK_DEPTH];

    always_ff @(posedge clk_i) begin
      if (bank_write[b]) begin
        mem_q[write_ptr_q[b][PtrW-1:0]] <= bank_entry[b];
      end
    end

    assign bank_head[b] = mem_q[read_ptr_q[b][PtrW-1:0]];
  end

  assign count_o = count_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(push_packed, ((push_valid_i + 1'b1) & push_valid_i) == '0)
  `THR_ASSERT(no_overflow, 32'(count_q) + 32'(push_count) <= Capacity)
  `THR_ASSERT(no_bank_overflow, (bank_write & bank_full & ~bank_read) == '0)
  `THR_ASSERT(ready_order, pop_ready_i[1] |-> pop_ready_i[0])
  `THR_ASSERT(lane_order, pop_valid_o[1] |-> pop_valid_o[0])
  `THR_ASSERT(count_matches, (count_q == '0) == (&bank_empty))
  `THR_ASSERT_PAST(lane0_hold, 1, $past(pop_valid_o[0] && !pop_ready_i[0])
                   |-> pop_valid_o[0] && pop_entry_o[0] == $past(pop_entry_o[0]))
  `THR_ASSERT_PAST(lane1_hold, 1, $past(pop_valid_o[1] && !pop_ready_i[0])
                   |-> pop_valid_o[1] && pop_entry_o[1] == $past(pop_entry_o[1]))
  `THR_ASSERT_KNOWN(entry0_known, pop_valid_o[0] ? pop_entry_o[0] : '0)
  `THR_ASSERT_KNOWN(entry1_known, pop_valid_o[1] ? pop_entry_o[1] : '0)
`ifndef SYNTHESIS
  // Reference queue with its head at slot zero, pushed in lane order. The banks must act as
  // this one queue.
  thr_ing_entry_t shadow_q[Capacity];

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Capacity; i++) begin
      int source;
      int lane;
      source = i + int'(pop_count);
      lane   = i + int'(pop_count) - int'(count_q);
      if (source < int'(count_q)) begin
        shadow_q[i] <= shadow_q[source];
      end else if (lane >= 0 && lane < NUM_BANKS && push_valid_i[lane]) begin
        shadow_q[i] <= push_entry_i[lane];
      end
    end
  end

  `THR_ASSERT(lane0_is_oldest, pop_valid_o[0] |-> pop_entry_o[0] == shadow_q[0])
  `THR_ASSERT(lane1_is_second, pop_valid_o[1] |-> pop_entry_o[1] == shadow_q[1])
  `THR_ASSERT(lanes_follow_count,
              pop_valid_o == {count_q > COUNT_W'(1), count_q != '0})
`endif
  `THR_COVER(queue_full, count_q == COUNT_W'(Capacity))
  `THR_COVER(two_out, lane_pop == 2'b11)
  // verilator lint_on SYNCASYNCNET

endmodule
