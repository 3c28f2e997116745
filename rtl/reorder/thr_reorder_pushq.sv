`include "thr_assert.svh"

// flop queue with several push ports, packed in port order
module thr_reorder_pushq #(
    parameter  int unsigned WIDTH           = 8,
    parameter  int unsigned DEPTH           = 8,
    parameter  int unsigned PUSHES          = 2,
    parameter  bit          REGISTERED_HEAD = 1'b0,
    localparam int unsigned CountW          = $clog2(DEPTH + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [PUSHES-1:0]            push_valid_i,
    input  logic [PUSHES-1:0][WIDTH-1:0] push_data_i,
    output logic                         pop_valid_o,
    input  logic                         pop_ready_i,
    output logic [ WIDTH-1:0]            pop_data_o,
    output logic [CountW-1:0]            count_o,
    output logic [ DEPTH-1:0]            entry_valid_o,
    output logic [ DEPTH-1:0][WIDTH-1:0] entry_data_o
);

  // depth must be a power of two, the pointers wrap
  localparam int unsigned PtrW = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [DEPTH-1:0] entry_valid_d, entry_valid_q;
  logic [PtrW-1:0] write_ptr_d, write_ptr_q;
  logic [PtrW-1:0] read_ptr_d, read_ptr_q;
  logic [CountW-1:0] count_d, count_q;
  logic [PUSHES-1:0][PtrW-1:0] slot;
  logic [CountW-1:0] pushes;
  logic pop;

  assign pop_valid_o   = count_q != '0;
  assign count_o       = count_q;
  assign entry_valid_o = entry_valid_q;
  assign entry_data_o  = mem_q;
  assign pop           = pop_valid_o && pop_ready_i;

  // slot of each push
  always_comb begin
    pushes = '0;
    for (int unsigned k = 0; k < PUSHES; k++) begin
      slot[k] = write_ptr_q + PtrW'(pushes);
      pushes  = pushes + CountW'(push_valid_i[k]);
    end
  end

  // pointers and occupancy
  always_comb begin
    entry_valid_d = entry_valid_q;
    if (pop) begin
      entry_valid_d[read_ptr_q] = 1'b0;
    end
    for (int unsigned k = 0; k < PUSHES; k++) begin
      if (push_valid_i[k]) begin
        entry_valid_d[slot[k]] = 1'b1;
      end
    end
    write_ptr_d = write_ptr_q + PtrW'(pushes);
    read_ptr_d  = read_ptr_q + PtrW'(pop);
    count_d     = count_q + pushes - CountW'(pop);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      count_q       <= '0;
    end else begin
      entry_valid_q <= entry_valid_d;
      write_ptr_q   <= write_ptr_d;
      read_ptr_q    <= read_ptr_d;
      count_q       <= count_d;
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < PUSHES; k++) begin
      if (push_valid_i[k]) begin
        mem_q[slot[k]] <= push_data_i[k];
      end
    end
  end

  // head
  // A registered head is loaded with the entry that sits at the read pointer in the next cycle,
  // so a reader starts from a flop. The pop, which comes late, only picks one of two candidates.
  if (REGISTERED_HEAD) begin : g_head_reg
    logic [WIDTH-1:0] head_q;
    logic [WIDTH-1:0] stay;
    logic [WIDTH-1:0] move;
    logic [ PtrW-1:0] next_ptr;

    always_comb begin
      next_ptr = read_ptr_q + 1'b1;
      stay     = head_q;
      move     = mem_q[next_ptr];
      for (int unsigned k = 0; k < PUSHES; k++) begin
        if (push_valid_i[k] && slot[k] == read_ptr_q) begin
          stay = push_data_i[k];
        end
        if (push_valid_i[k] && slot[k] == next_ptr) begin
          move = push_data_i[k];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q <= '0;
      end else begin
        head_q <= pop ? move : stay;
      end
    end

    assign pop_data_o = head_q;

    // verilator lint_off SYNCASYNCNET
    `THR_ASSERT(head_in_step, pop_valid_o |-> head_q == mem_q[read_ptr_q])
    // verilator lint_on SYNCASYNCNET
  end else begin : g_head_read
    assign pop_data_o = mem_q[read_ptr_q];
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(no_overflow, 32'(count_q) + 32'(pushes) <= 32'(DEPTH) + 32'(pop))
  `THR_ASSERT(count_matches_entries, $countones(entry_valid_q) == 32'(count_q))
  `THR_ASSERT_HANDSHAKE(pop_handshake, pop_valid_o, pop_ready_i, pop_data_o)
  `THR_COVER(two_pushes, $countones(push_valid_i) > 1)
  // verilator lint_on SYNCASYNCNET

endmodule
