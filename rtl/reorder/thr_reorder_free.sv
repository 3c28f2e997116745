`include "thr_assert.svh"

// Free blocks come from three places: a small stack in flops, the list threaded through the link
// RAM, and a counter of blocks never used since reset, which replaces building the list after
// the sweep. Blocks are taken in write cycles and returned in read cycles.
module thr_reorder_free
  import thr_pkg::*;
#(
    parameter int unsigned STACK_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic write_phase_i,

    // allocation, write cycles only
    input  logic               take_i,
    output logic               take_ready_o,
    output logic [BLOCK_W-1:0] take_block_o,

    // return, read cycles only
    input logic               give_i,
    input logic [BLOCK_W-1:0] give_block_i,

    // drop of a free list whose link was read with an uncorrectable error, read cycles only
    input  logic                                          list_drop_i,
    output logic                                          list_landing_o,
    output logic [          STACK_DEPTH-1:0][BLOCK_W-1:0] stack_o,
    output logic [$clog2(STACK_DEPTH+1)-1:0]              stack_count_o,
    output logic [               FREE_W-1:0]              fresh_o,

    // whether a block is on the list, for the sweep
    input  logic [BLOCK_W-1:0] query_block_i,
    output logic               query_listed_o,

    // link RAM, read in write cycles and written in read cycles
    output logic               link_rd_req_o,
    output logic [BLOCK_W-1:0] link_rd_addr_o,
    input  logic [BLOCK_W-1:0] link_rd_data_i,
    output logic               link_wr_req_o,
    output logic [BLOCK_W-1:0] link_wr_addr_o,
    output logic [BLOCK_W-1:0] link_wr_data_o,

    output logic [FREE_W-1:0] free_count_o
);

  localparam int unsigned StackW = $clog2(STACK_DEPTH + 1);
  localparam int unsigned StackIdxW = $clog2(STACK_DEPTH);

  typedef enum logic [1:0] {
    REFILL_NONE,
    REFILL_LIST,
    REFILL_FRESH
  } refill_e;

  logic [STACK_DEPTH-1:0][BLOCK_W-1:0] stack_q;
  logic [StackW-1:0] stack_count_d, stack_count_q;
  logic [BLOCK_W-1:0] list_head_d, list_head_q;
  logic [FREE_W-1:0] list_count_d, list_count_q;
  logic [FREE_W-1:0] fresh_d, fresh_q;
  logic [FREE_W-1:0] free_d, free_q;
  refill_e refill_d, refill_q;
  logic [ROB_BLOCKS-1:0] listed_q;
  logic take;
  logic refill_push;
  logic [BLOCK_W-1:0] refill_block;
  logic give_to_stack;
  logic [StackW-1:0] refill_slot;

  assign take_ready_o = enable_i && write_phase_i && stack_count_q != '0;
  assign take_block_o = stack_q[StackIdxW'(stack_count_q-StackW'(1))];
  assign take = take_i && take_ready_o;

  // refill decision in write cycles
  always_comb begin
    refill_d = REFILL_NONE;
    if (enable_i && write_phase_i && 32'(stack_count_q) - 32'(take) < STACK_DEPTH) begin
      if (list_count_q != '0) begin
        refill_d = REFILL_LIST;
      end else if (32'(fresh_q) < ROB_BLOCKS) begin
        refill_d = REFILL_FRESH;
      end
    end
  end

  assign link_rd_req_o  = refill_d == REFILL_LIST;
  assign link_rd_addr_o = list_head_q;

  // completion and returns in read cycles
  always_comb begin
    refill_push    = refill_q != REFILL_NONE;
    refill_block   = refill_q == REFILL_LIST ? list_head_q : BLOCK_W'(fresh_q);
    refill_slot    = stack_count_q;
    give_to_stack  = give_i && 32'(stack_count_q) + 32'(refill_push) < STACK_DEPTH;
    stack_count_d  = stack_count_q - StackW'(take) + StackW'(refill_push) + StackW'(give_to_stack);
    list_head_d    = list_head_q;
    list_count_d   = list_count_q;
    fresh_d        = fresh_q;
    link_wr_req_o  = 1'b0;
    link_wr_addr_o = give_block_i;
    link_wr_data_o = list_head_q;

    if (refill_q == REFILL_LIST) begin
      list_head_d  = link_rd_data_i;
      list_count_d = list_count_d - FREE_W'(1);
    end
    // the rest of a dropped list is found again by the store's sweep
    if (list_drop_i) begin
      list_count_d = '0;
    end
    if (refill_q == REFILL_FRESH) begin
      fresh_d = fresh_q + FREE_W'(1);
    end
    if (give_i && !give_to_stack) begin
      link_wr_req_o  = 1'b1;
      link_wr_data_o = list_head_d;
      list_head_d    = give_block_i;
      list_count_d   = list_count_d + FREE_W'(1);
    end
  end

  assign free_d = free_q - FREE_W'(take) + FREE_W'(give_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stack_count_q <= '0;
      list_head_q   <= '0;
      list_count_q  <= '0;
      fresh_q       <= '0;
      free_q        <= FREE_W'(ROB_BLOCKS);
      refill_q      <= REFILL_NONE;
    end else begin
      stack_count_q <= stack_count_d;
      list_head_q <= list_head_d;
      list_count_q <= list_count_d;
      fresh_q <= fresh_d;
      // blocks of a dropped list leave the free count until the sweep returns them
      free_q <= free_d - (list_drop_i ? list_count_q - FREE_W'(refill_q == REFILL_LIST) : '0);
      refill_q <= refill_d;
    end
  end

  // One bit per block on the list. The sweep that rebuilds a dropped list reads it, so that a
  // block given back during the rebuild is not taken for a lost one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      listed_q <= '0;
    end else begin
      if (list_drop_i) begin
        listed_q <= '0;
      end else if (refill_q == REFILL_LIST) begin
        listed_q[list_head_q] <= 1'b0;
      end
      if (link_wr_req_o) begin
        listed_q[give_block_i] <= 1'b1;
      end
    end
  end

  assign query_listed_o = listed_q[query_block_i];

  always_ff @(posedge clk_i) begin
    if (refill_push) begin
      stack_q[StackIdxW'(refill_slot)] <= refill_block;
    end
    if (give_to_stack) begin
      stack_q[StackIdxW'(refill_slot+StackW'(refill_push))] <= give_block_i;
    end
  end

  assign free_count_o = free_q;
  assign list_landing_o = refill_q == REFILL_LIST;
  assign stack_o = stack_q;
  assign stack_count_o = stack_count_q;
  assign fresh_o = fresh_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(free_count_consistent,
              32'(free_q) == 32'(list_count_q) + ROB_BLOCKS - 32'(fresh_q) + 32'(stack_count_q))
  `THR_ASSERT(drop_in_read_cycle, list_drop_i |-> !write_phase_i)
  `THR_ASSERT(take_in_write_cycle, take_i |-> write_phase_i && take_ready_o)
  `THR_ASSERT(give_in_read_cycle, give_i |-> !write_phase_i)
  `THR_ASSERT(refill_lands_in_read_cycle, refill_q != REFILL_NONE |-> !write_phase_i)
  `THR_ASSERT(no_double_give, give_i |-> 32'(free_q) < ROB_BLOCKS)
  `THR_ASSERT(stack_in_range, 32'(stack_count_q) <= STACK_DEPTH)
  `THR_ASSERT(list_in_range, 32'(list_count_q) <= ROB_BLOCKS)
  `THR_ASSERT(fresh_in_range, 32'(fresh_q) <= ROB_BLOCKS)
  `THR_ASSERT(refill_has_room,
              refill_q != REFILL_NONE |-> 32'(stack_count_q) < STACK_DEPTH && !write_phase_i)
  `THR_ASSERT(refill_from_list, refill_q == REFILL_LIST |-> list_count_q != '0)
  `THR_ASSERT(listed_count, 32'($countones(listed_q)) == 32'(list_count_q))
  `THR_ASSERT(push_not_listed, link_wr_req_o |-> !listed_q[give_block_i] || list_drop_i)
  `THR_COVER(list_push, link_wr_req_o)
  `THR_COVER(list_refill, refill_q == REFILL_LIST)
  // verilator lint_on SYNCASYNCNET

endmodule
