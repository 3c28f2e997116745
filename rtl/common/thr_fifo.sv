`include "thr_assert.svh"

module thr_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             push_valid_i,
    output logic                             push_ready_o,
    input  logic [                WIDTH-1:0] push_data_i,
    output logic                             pop_valid_o,
    input  logic                             pop_ready_i,
    output logic [                WIDTH-1:0] pop_data_o,
    output logic [$clog2(DEPTH + 1) - 1 : 0] count_o
);

  localparam int unsigned PtrWidth = unsigned'($clog2(DEPTH));
  localparam int unsigned CountWidth = unsigned'($clog2(DEPTH + 1));
  localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(DEPTH);

  if (DEPTH < 2) begin : g_bad_depth
    $error("thr_fifo needs a depth of at least two");
  end

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PtrWidth-1:0] write_ptr_d, write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_d, read_ptr_q;
  logic [CountWidth-1:0] count_d, count_q;
  logic push, pop;

  assign push_ready_o = count_q != Full;
  assign pop_valid_o = count_q != '0;
  assign count_o = count_q;

  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  // pointers and fill level
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d = read_ptr_q;
    count_d = count_q;
    if (push) begin
      write_ptr_d = (write_ptr_q == LastSlot) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == LastSlot) ? '0 : read_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q <= read_ptr_d;
      count_q <= count_d;
    end
  end

  // read mux as and-or, so that a depth other than a power of two has no open index
  always_comb begin
    pop_data_o = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      pop_data_o |= {WIDTH{read_ptr_q == PtrWidth'(i)}} & mem_q[i];
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[write_ptr_q] <= push_data_i;
    end
  end

  // checks
  // The checks sample rst_ni through disable iff, which Verilator reports as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(pop_handshake, pop_valid_o, pop_ready_i, pop_data_o)
  `THR_ASSERT(pointers_match_count,
              (write_ptr_q == read_ptr_q) == (count_q == '0 || count_q == Full))
  `THR_ASSERT_PAST(no_overflow, 1, $past(push_valid_i && !push_ready_o) |-> count_q <= $past(count_q))
  `THR_ASSERT(no_underflow, !pop_valid_o |-> !pop)
  `THR_ASSERT_PAST(count_up, 1, $past(push && !pop) |-> count_q == $past(count_q) + 1'b1)
  `THR_ASSERT_PAST(count_down, 1, $past(pop && !push) |-> count_q == $past(count_q) - 1'b1)
  `THR_ASSERT_KNOWN(push_valid_known, push_valid_i)
  `THR_ASSERT_KNOWN(pop_ready_known, pop_ready_i)
  `THR_COVER(full_seen, count_q == Full)
  `THR_COVER(push_pop_together, push && pop)
  `THR_COVER(push_while_full, push_valid_i && !push_ready_o)
  // verilator lint_on SYNCASYNCNET

endmodule
