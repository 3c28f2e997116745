module rob_blocks_props
  import thr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic [BIN_W:0] rel_tick_i,

    // staging and release side, free within their rules
    input logic                     row_valid_i,
    input logic [        BIN_W-1:0] row_bin_i,
    input logic [ROW_EVENTS*EVENT_W-1:0] row_data_i,
    input logic                     drain_start_i,
    input logic [        BIN_W-1:0] drain_bin_i,
    input logic                     drain_mark_last_i,
    input logic                     drain_credit_i
);

  localparam int unsigned RowW = ROW_EVENTS * EVENT_W;
  localparam int unsigned RowsPerBlock = BLOCK_EVENTS / ROW_EVENTS;
  localparam int unsigned RowIdxW = ROB_ROW_AW - BLOCK_W;
  localparam int unsigned TailRowsW = $clog2(RowsPerBlock + 1);

  // refill states of thr_reorder_free, a type local to it
  localparam logic [1:0] RefillList = 2'd1;
  localparam logic [1:0] RefillFresh = 2'd2;

  typedef enum logic [1:0] {
    OWNER_FREE,
    OWNER_BIN,
    OWNER_DRAIN
  } owner_e;

  logic row_pop;
  logic drain_has_rows;
  logic drain_idle;
  logic drain_done;
  logic out_valid;
  logic [RowW-1:0] out_data;
  logic out_last;
  logic out_err;
  logic [FREE_W-1:0] free_count;
  logic data_cor, data_unc, link_cor, link_unc;
  logic [ROB_ROW_AW-1:0] data_err_addr;
  logic [BLOCK_W-1:0] link_err_addr;
  logic [$clog2(BLOCK_EVENTS+1)-1:0] lost;
  logic inject_done;
  logic init_done;

  thr_reorder_store dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable_i),
      .init_done_o      (init_done),
      .rel_tick_i       (rel_tick_i),
      .row_valid_i      (row_valid_i),
      .row_pop_o        (row_pop),
      .row_bin_i        (row_bin_i),
      .row_data_i       (row_data_i),
      .drain_start_i    (drain_start_i),
      .drain_bin_i      (drain_bin_i),
      .drain_mark_last_i(drain_mark_last_i),
      .drain_has_rows_o (drain_has_rows),
      .drain_idle_o     (drain_idle),
      .drain_credit_i   (drain_credit_i),
      .drain_done_o     (drain_done),
      .out_valid_o      (out_valid),
      .out_data_o       (out_data),
      .out_last_o       (out_last),
      .out_err_o        (out_err),
      .free_count_o     (free_count),
      .data_cor_o       (data_cor),
      .data_unc_o       (data_unc),
      .data_err_addr_o  (data_err_addr),
      .link_cor_o       (link_cor),
      .link_unc_o       (link_unc),
      .link_err_addr_o  (link_err_addr),
      .lost_o           (lost),
      .inject_i         ('0),
      .inject_done_o    (inject_done)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // The release side hands a bin to the drain only while the drain is idle and no row of that
  // bin waits, as thr_reorder_deliver does with drain_idle_o and bin_busy_i.
  always_comb begin
    if (drain_start_i) begin
      assume (drain_idle);
      assume (!(row_valid_i && row_bin_i == drain_bin_i));
    end
  end

  // unit events
  logic take;
  logic give;
  logic [BLOCK_W-1:0] take_block;
  logic [BLOCK_W-1:0] give_block;
  logic give_to_list;
  logic list_pop;

  assign take = dut.write_row && dut.need_block;
  assign take_block = dut.take_block;
  assign give = dut.give;
  assign give_block = dut.give_block;
  assign give_to_list = give && !dut.u_free.give_to_stack;
  assign list_pop = dut.u_free.refill_q == RefillList;

  // link RAM contents, held as flops by the RAM model
  logic [BLOCK_W-1:0] link[ROB_BLOCKS];

  always_comb begin
    for (int k = 0; k < ROB_BLOCKS; k++) begin
      link[k] = dut.u_link_ram.mem_q[k];
    end
  end

  // free blocks on the stack and those never used, from the unit's own state
  logic [ROB_BLOCKS-1:0] in_stack;
  logic [ROB_BLOCKS-1:0] in_fresh;
  logic [ROB_BLOCKS-1:0] in_list;

  always_comb begin
    in_stack = '0;
    for (int i = 0; i < 4; i++) begin
      if (i < 32'(dut.u_free.stack_count_q)) in_stack[dut.u_free.stack_q[i]] = 1'b1;
    end
    for (int k = 0; k < ROB_BLOCKS; k++) begin
      in_fresh[k] = k >= 32'(dut.u_free.fresh_q);
    end
  end

  // Ghost owner of every block, driven by the take, hand-over and give events, with the
  // block's place in its list counted from the head. The free list is pushed and popped at its
  // head, so its other blocks move by one place.
  owner_e owner_q[ROB_BLOCKS];
  logic [BIN_W-1:0] owner_bin_q[ROB_BLOCKS];
  logic [BLOCK_W-1:0] place_q[ROB_BLOCKS];
  logic [BLOCK_W-1:0] take_place;

  assign take_place = dut.nonempty_q[row_bin_i] ? place_q[dut.tail_q[row_bin_i]] + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < ROB_BLOCKS; k++) begin
        owner_q[k] <= OWNER_FREE;
        owner_bin_q[k] <= '0;
        place_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < ROB_BLOCKS; k++) begin
        if (in_list[k]) begin
          place_q[k] <= place_q[k] - BLOCK_W'(list_pop) + BLOCK_W'(give_to_list);
        end
        if (drain_start_i && owner_q[k] == OWNER_BIN && owner_bin_q[k] == drain_bin_i) begin
          owner_q[k] <= OWNER_DRAIN;
        end
        if (take && take_block == BLOCK_W'(k)) begin
          owner_q[k] <= OWNER_BIN;
          owner_bin_q[k] <= row_bin_i;
          place_q[k] <= take_place;
        end
        if (give && give_block == BLOCK_W'(k)) begin
          owner_q[k] <= OWNER_FREE;
          place_q[k] <= '0;
        end
      end
    end
  end

  logic [ROB_BLOCKS-1:0] is_free;
  logic [ROB_BLOCKS-1:0] is_drain;
  logic [NUM_BINS-1:0][ROB_BLOCKS-1:0] is_bin;

  always_comb begin
    for (int k = 0; k < ROB_BLOCKS; k++) begin
      is_free[k] = owner_q[k] == OWNER_FREE;
      is_drain[k] = owner_q[k] == OWNER_DRAIN;
      for (int b = 0; b < NUM_BINS; b++) begin
        is_bin[b][k] = owner_q[k] == OWNER_BIN && owner_bin_q[k] == BIN_W'(b);
      end
    end
    in_list = is_free & ~in_stack & ~in_fresh;
  end

  // Each list holds its owner's blocks at distinct places, the head at place zero and each
  // link to the next place, so a walk from the head visits every block of the owner once.
  always_comb begin
    if (rst_ni && started) begin
      // block numbers in use name real blocks, which matters at a size other than a power of two
      for (int i = 0; i < 4; i++) begin
        if (i < 32'(dut.u_free.stack_count_q)) assert (32'(dut.u_free.stack_q[i]) < ROB_BLOCKS);
      end
      if (dut.u_free.list_count_q != '0) assert (32'(dut.u_free.list_head_q) < ROB_BLOCKS);
      for (int b = 0; b < NUM_BINS; b++) begin
        if (dut.nonempty_q[b]) begin
          assert (32'(dut.head_q[b]) < ROB_BLOCKS && 32'(dut.tail_q[b]) < ROB_BLOCKS);
        end
      end
      if (dut.active_q) begin
        assert (32'(dut.cur_block_q) < ROB_BLOCKS && 32'(dut.last_block_q) < ROB_BLOCKS);
      end
      for (int k = 0; k < ROB_BLOCKS; k++) begin
        if (in_list[k] && 32'(place_q[k]) + 1 < 32'(dut.u_free.list_count_q)) begin
          assert (32'(link[k]) < ROB_BLOCKS);
        end
        if (owner_q[k] == OWNER_BIN && BLOCK_W'(k) != dut.tail_q[owner_bin_q[k]]) begin
          assert (32'(link[k]) < ROB_BLOCKS);
        end
        if (is_drain[k] && BLOCK_W'(k) != dut.last_block_q) assert (32'(link[k]) < ROB_BLOCKS);
      end

      for (int k = 0; k < ROB_BLOCKS; k++) begin
        assert (owner_q[k] != owner_e'(2'd3));
        assert (dut.used_q[k] == !is_free[k]);
        if (in_stack[k] || in_fresh[k]) assert (is_free[k]);
        assert (!(in_stack[k] && in_fresh[k]));
      end
      for (int i = 0; i < 4; i++) begin
        for (int j = i + 1; j < 4; j++) begin
          if (j < 32'(dut.u_free.stack_count_q)) begin
            assert (dut.u_free.stack_q[i] != dut.u_free.stack_q[j]);
          end
        end
      end

      // free list
      assert (32'($countones(in_list)) == 32'(dut.u_free.list_count_q));
      if (dut.u_free.list_count_q != '0) begin
        assert (in_list[dut.u_free.list_head_q] && place_q[dut.u_free.list_head_q] == '0);
      end
      for (int k = 0; k < ROB_BLOCKS; k++) begin
        if (in_list[k]) begin
          assert (32'(place_q[k]) < 32'(dut.u_free.list_count_q));
          if (32'(place_q[k]) + 1 < 32'(dut.u_free.list_count_q)) begin
            assert (in_list[link[k]] && place_q[link[k]] == place_q[k] + 1'b1);
          end
        end
      end

      // bin lists
      for (int b = 0; b < NUM_BINS; b++) begin
        assert (dut.nonempty_q[b] == (is_bin[b] != '0));
        if (dut.nonempty_q[b]) begin
          assert (is_bin[b][dut.head_q[b]] && place_q[dut.head_q[b]] == '0);
          assert (is_bin[b][dut.tail_q[b]]);
        end
        for (int k = 0; k < ROB_BLOCKS; k++) begin
          if (is_bin[b][k]) begin
            assert (place_q[k] <= place_q[dut.tail_q[b]]);
            if (BLOCK_W'(k) != dut.tail_q[b]) begin
              assert (is_bin[b][link[k]] && place_q[link[k]] == place_q[k] + 1'b1);
            end
          end
        end
      end

      // the bin being drained, from the current block on
      assert (dut.active_q == (is_drain != '0));
      if (dut.active_q) begin
        assert (is_drain[dut.cur_block_q] && is_drain[dut.last_block_q]);
      end
      for (int k = 0; k < ROB_BLOCKS; k++) begin
        if (is_drain[k]) begin
          assert (place_q[k] >= place_q[dut.cur_block_q]);
          assert (place_q[k] <= place_q[dut.last_block_q]);
          if (BLOCK_W'(k) != dut.last_block_q) begin
            assert (is_drain[link[k]] && place_q[link[k]] == place_q[k] + 1'b1);
          end
        end
      end

      // places are distinct within each list
      for (int k = 0; k < ROB_BLOCKS; k++) begin
        for (int m = k + 1; m < ROB_BLOCKS; m++) begin
          if (place_q[k] == place_q[m]) begin
            assert (!(in_list[k] && in_list[m]));
            assert (!(is_drain[k] && is_drain[m]));
            assert (!(owner_q[k] == OWNER_BIN && owner_q[m] == OWNER_BIN &&
                      owner_bin_q[k] == owner_bin_q[m]));
          end
        end
      end

      // what the free-list proof assumes of the store
      if (take) assert (dut.write_phase_q && dut.u_free.take_ready_o);
      if (give) assert (!dut.write_phase_q);
      if (dut.write_phase_q && dut.link_wr_req) begin
        assert (!is_free[dut.link_wr_addr] && !(take && dut.link_wr_addr == take_block));
      end
      if (dut.read_link) assert (!dut.write_phase_q);

      // taken only when free, given back only from the drain
      if (take) assert (is_free[take_block] && !in_list[take_block]);
      if (give) assert (is_drain[give_block]);
      if (give) assert (dut.drain_give && give_block == dut.cur_block_q);

      // the free count is the number of free blocks
      assert (32'(free_count) == 32'($countones(is_free)));
    end
  end

  // pipeline state that the lists rely on, for induction
  always_comb begin
    if (rst_ni && started) begin
      assert (32'(dut.u_free.stack_count_q) <= 4);
      assert (32'(dut.u_free.fresh_q) <= ROB_BLOCKS);
      assert (32'(dut.u_free.list_count_q) <= ROB_BLOCKS);
      if (dut.u_free.refill_q == RefillList) begin
        assert (dut.u_free.list_count_q != '0);
        assert (dut.u_link_ram.read_q == link[dut.u_free.list_head_q]);
      end
      if (dut.u_free.refill_q == RefillFresh) begin
        assert (32'(dut.u_free.fresh_q) < ROB_BLOCKS);
      end
      assert (dut.u_free.refill_q != 2'd3);
      if (dut.u_free.refill_q != 2'd0) begin
        assert (!dut.write_phase_q);
        assert (32'(dut.u_free.stack_count_q) < 4);
      end
      for (int b = 0; b < NUM_BINS; b++) begin
        if (dut.nonempty_q[b]) begin
          assert (dut.tail_rows_q[b] != '0 && 32'(dut.tail_rows_q[b]) <= RowsPerBlock);
        end
      end
      if (dut.active_q) begin
        assert (dut.last_rows_q != '0 && 32'(dut.last_rows_q) <= RowsPerBlock);
        if (dut.cur_block_q == dut.last_block_q) begin
          assert (32'(dut.cur_index_q) < 32'(dut.last_rows_q));
        end
        if (dut.cur_index_q != '0 && dut.cur_block_q != dut.last_block_q) begin
          if (dut.link_wait_q) begin
            assert (dut.u_link_ram.read_q == link[dut.cur_block_q]);
          end else begin
            assert (dut.next_block_q == link[dut.cur_block_q]);
          end
        end
        if (dut.link_wait_q) assert (dut.write_phase_q && dut.cur_index_q == RowIdxW'(1));
      end
      assert (!dut.link_wait_q || dut.active_q);
      assert (dut.sweep_q == 2'd0);
      assert (!dut.link_bad_q);
    end
  end

  // the cases the proof must reach
  always_comb begin
    if (rst_ni && started) begin
      cover (dut.read_row && dut.block_end && !dut.last_row);
      cover (take && dut.nonempty_q[row_bin_i]);
      cover (drain_start_i && dut.nonempty_q[drain_bin_i] && dut.write_row);
      cover (free_count == '0);
      cover (give && dut.u_free.refill_q != 2'd0);
    end
  end

endmodule
