module rob_free_props
  import thr_pkg::*;
#(
    parameter int unsigned STACK_DEPTH = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // the store's side, free within its rules
    input logic               take_i,
    input logic               give_i,
    input logic [BLOCK_W-1:0] give_block_i,
    input logic               bin_link_i,
    input logic [BLOCK_W-1:0] bin_link_addr_i,
    input logic [BLOCK_W-1:0] bin_link_data_i,
    input logic               drain_read_i,
    input logic [BLOCK_W-1:0] drain_read_addr_i
);

  localparam int unsigned StackW = $clog2(STACK_DEPTH + 1);

  // refill states of thr_reorder_free, a type local to it
  localparam logic [1:0] RefillList = 2'd1;

  logic write_phase_q;
  logic take_ready;
  logic [BLOCK_W-1:0] take_block;
  logic list_landing;
  logic [STACK_DEPTH-1:0][BLOCK_W-1:0] stack;
  logic [StackW-1:0] stack_count;
  logic [FREE_W-1:0] fresh;
  logic link_rd_req;
  logic [BLOCK_W-1:0] link_rd_addr;
  logic [BLOCK_W-1:0] link_rd_data;
  logic link_wr_req;
  logic [BLOCK_W-1:0] link_wr_addr;
  logic [BLOCK_W-1:0] link_wr_data;
  logic [FREE_W-1:0] free_count;

  thr_reorder_free #(
      .STACK_DEPTH(STACK_DEPTH)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .write_phase_i (write_phase_q),
      .take_i        (take_i),
      .take_ready_o  (take_ready),
      .take_block_o  (take_block),
      .give_i        (give_i),
      .give_block_i  (give_block_i),
      .list_drop_i   (1'b0),
      .list_landing_o(list_landing),
      .stack_o       (stack),
      .stack_count_o (stack_count),
      .fresh_o       (fresh),
      .query_block_i ('0),
      .query_listed_o(),
      .link_rd_req_o (link_rd_req),
      .link_rd_addr_o(link_rd_addr),
      .link_rd_data_i(link_rd_data),
      .link_wr_req_o (link_wr_req),
      .link_wr_addr_o(link_wr_addr),
      .link_wr_data_o(link_wr_data),
      .free_count_o  (free_count)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // write and read cycles alternate from reset, as in the store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_phase_q <= 1'b1;
    end else begin
      write_phase_q <= !write_phase_q;
    end
  end

  // ghost free bit of every block, and the place of each free-list block from the list head
  logic [ROB_BLOCKS-1:0] free_q;
  logic [BLOCK_W-1:0] place_q[ROB_BLOCKS];
  logic [ROB_BLOCKS-1:0] in_stack;
  logic [ROB_BLOCKS-1:0] in_fresh;
  logic [ROB_BLOCKS-1:0] in_list;
  logic take;
  logic give_to_list;
  logic list_pop;

  assign take = take_i && take_ready;
  assign give_to_list = give_i && !dut.give_to_stack;
  assign list_pop = dut.refill_q == RefillList;

  always_comb begin
    in_stack = '0;
    for (int i = 0; i < STACK_DEPTH; i++) begin
      if (i < 32'(stack_count)) in_stack[stack[i]] = 1'b1;
    end
    for (int k = 0; k < ROB_BLOCKS; k++) begin
      in_fresh[k] = k >= 32'(fresh);
    end
    in_list = free_q & ~in_stack & ~in_fresh;
  end

  // The store takes a block only in a write cycle when one is ready, gives back only a block
  // it holds, in a read cycle, and links only blocks it holds, in write cycles. The drain reads
  // links in read cycles.
  always_comb begin
    if (take_i) assume (take_ready);
    if (give_i) begin
      assume (!write_phase_q);
      assume (32'(give_block_i) < ROB_BLOCKS && !free_q[give_block_i]);
    end
    if (bin_link_i) begin
      assume (write_phase_q);
      assume (32'(bin_link_addr_i) < ROB_BLOCKS && !free_q[bin_link_addr_i]);
      assume (!(take && take_block == bin_link_addr_i));
    end
    if (drain_read_i) assume (!write_phase_q);
  end

  // link RAM with one read and one write port, shared as the store shares it
  logic [BLOCK_W-1:0] link_q[ROB_BLOCKS];
  logic [BLOCK_W-1:0] read_q;
  logic ram_write;
  logic [BLOCK_W-1:0] ram_write_addr;
  logic [BLOCK_W-1:0] ram_write_data;
  logic ram_read;
  logic [BLOCK_W-1:0] ram_read_addr;

  assign ram_write = write_phase_q ? bin_link_i : link_wr_req;
  assign ram_write_addr = write_phase_q ? bin_link_addr_i : link_wr_addr;
  assign ram_write_data = write_phase_q ? bin_link_data_i : link_wr_data;
  assign ram_read = write_phase_q ? link_rd_req : drain_read_i;
  assign ram_read_addr = write_phase_q ? link_rd_addr : drain_read_addr_i;
  assign link_rd_data = read_q;

  always_ff @(posedge clk_i) begin
    if (ram_write) link_q[ram_write_addr] <= ram_write_data;
    if (ram_read) read_q <= link_q[ram_read_addr];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      for (int k = 0; k < ROB_BLOCKS; k++) place_q[k] <= '0;
    end else begin
      for (int k = 0; k < ROB_BLOCKS; k++) begin
        if (in_list[k]) begin
          place_q[k] <= place_q[k] - BLOCK_W'(list_pop) + BLOCK_W'(give_to_list);
        end
        if (take && take_block == BLOCK_W'(k)) begin
          free_q[k] <= 1'b0;
        end
        if (give_i && give_block_i == BLOCK_W'(k)) begin
          free_q[k] <= 1'b1;
          place_q[k] <= '0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && started) begin
      // a block taken is free and comes from the stack
      if (take) assert (32'(take_block) < ROB_BLOCKS && free_q[take_block] && in_stack[take_block]);

      // the stack and the blocks above the fresh counter are free and apart
      for (int k = 0; k < ROB_BLOCKS; k++) begin
        if (in_stack[k] || in_fresh[k]) assert (free_q[k]);
        assert (!(in_stack[k] && in_fresh[k]));
      end
      for (int i = 0; i < STACK_DEPTH; i++) begin
        if (i < 32'(stack_count)) assert (32'(stack[i]) < ROB_BLOCKS);
        for (int j = i + 1; j < STACK_DEPTH; j++) begin
          if (j < 32'(stack_count)) assert (stack[i] != stack[j]);
        end
      end

      // the list holds every other free block once, head at place zero, each link one place on
      assert (32'($countones(in_list)) == 32'(dut.list_count_q));
      if (dut.list_count_q != '0) begin
        assert (32'(dut.list_head_q) < ROB_BLOCKS);
        assert (in_list[dut.list_head_q] && place_q[dut.list_head_q] == '0);
      end
      for (int k = 0; k < ROB_BLOCKS; k++) begin
        if (in_list[k]) begin
          assert (32'(place_q[k]) < 32'(dut.list_count_q));
          if (32'(place_q[k]) + 1 < 32'(dut.list_count_q)) begin
            assert (32'(link_q[k]) < ROB_BLOCKS);
            assert (in_list[link_q[k]] && place_q[link_q[k]] == place_q[k] + 1'b1);
          end
        end
        for (int m = k + 1; m < ROB_BLOCKS; m++) begin
          if (in_list[k] && in_list[m]) assert (place_q[k] != place_q[m]);
        end
      end

      // the free count is the number of free blocks
      assert (32'(free_count) == 32'($countones(free_q)));
    end
  end

  // refill in flight and ranges, for induction
  always_comb begin
    if (rst_ni && started) begin
      assert (32'(stack_count) <= STACK_DEPTH);
      assert (32'(fresh) <= ROB_BLOCKS);
      assert (dut.refill_q != 2'd3);
      if (dut.refill_q != '0) begin
        assert (!write_phase_q);
        assert (32'(stack_count) < STACK_DEPTH);
      end
      if (list_pop) begin
        assert (dut.list_count_q != '0);
        assert (read_q == link_q[dut.list_head_q]);
      end
      if (dut.refill_q == 2'd2) assert (32'(fresh) < ROB_BLOCKS);
    end
  end

  // the cases the proof must reach
  always_comb begin
    if (rst_ni && started) begin
      cover (give_to_list && list_pop);
      cover (list_pop && dut.list_count_q > FREE_W'(1));
      cover (dut.list_count_q == FREE_W'(3));
      cover (take && dut.refill_d == RefillList);
    end
  end

endmodule
