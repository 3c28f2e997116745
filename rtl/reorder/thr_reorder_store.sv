`include "thr_assert.svh"

// The data RAM is single-port. Even cycles after reset write a row, odd cycles read one.
module thr_reorder_store
  import thr_pkg::*;
#(
    localparam int unsigned RowW = ROW_EVENTS * EVENT_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    output logic init_done_o,
    input logic [BIN_W:0] rel_tick_i,

    // rows from staging
    input  logic             row_valid_i,
    output logic             row_pop_o,
    input  logic [BIN_W-1:0] row_bin_i,
    input  logic [ RowW-1:0] row_data_i,

    // drain of one released bin
    input  logic             drain_start_i,
    input  logic [BIN_W-1:0] drain_bin_i,
    input  logic             drain_mark_last_i,
    output logic             drain_has_rows_o,
    output logic             drain_idle_o,
    input  logic             drain_credit_i,
    output logic             drain_done_o,
    output logic             out_valid_o,
    output logic [ RowW-1:0] out_data_o,
    output logic             out_last_o,
    output logic             out_err_o,

    // status
    output logic        [                FREE_W-1:0] free_count_o,
    output logic                                     data_cor_o,
    output logic                                     data_unc_o,
    output logic        [            ROB_ROW_AW-1:0] data_err_addr_o,
    output logic                                     link_cor_o,
    output logic                                     link_unc_o,
    output logic        [               BLOCK_W-1:0] link_err_addr_o,
    output logic        [$clog2(BLOCK_EVENTS+1)-1:0] lost_o,
    input  thr_inject_t                              inject_i,
    output logic                                     inject_done_o
);

  localparam int unsigned RowIdxW = ROB_ROW_AW - BLOCK_W;
  localparam int unsigned RowsPerBlock = BLOCK_EVENTS / ROW_EVENTS;
  localparam int unsigned TailRowsW = $clog2(RowsPerBlock + 1);
  localparam int unsigned TagW = BIN_W + 1;
  localparam int unsigned StackDepth = 4;
  localparam int unsigned StackW = $clog2(StackDepth + 1);
  localparam int unsigned LostW = $clog2(BLOCK_EVENTS + 1);
  localparam int unsigned LeftW = $clog2(ROB_BLOCKS + 2);

  typedef enum logic [1:0] {
    SWEEP_IDLE,
    SWEEP_DROP,
    SWEEP_RUN
  } sweep_state_e;

  logic write_phase_q;
  logic data_init_done;
  logic link_init_done;

  // bin lists
  logic [NUM_BINS-1:0] nonempty_q;
  logic [NUM_BINS-1:0][BLOCK_W-1:0] head_q;
  logic [NUM_BINS-1:0][BLOCK_W-1:0] tail_q;
  logic [NUM_BINS-1:0][TailRowsW-1:0] tail_rows_q;

  // row writes
  logic need_block;
  logic write_row;
  logic [BLOCK_W-1:0] write_block;
  logic [RowIdxW-1:0] write_index;
  logic take_ready;
  logic [BLOCK_W-1:0] take_block;

  // drain
  logic active_q;
  logic [BLOCK_W-1:0] cur_block_q;
  logic [RowIdxW-1:0] cur_index_q;
  logic [BLOCK_W-1:0] last_block_q;
  logic [TailRowsW-1:0] last_rows_q;
  logic mark_last_q;
  logic [BLOCK_W-1:0] next_block_q;
  logic link_wait_q;
  logic read_wait_q;
  logic read_last_q;
  logic empty_done_q;
  logic link_bad_q;
  logic read_row;
  logic read_link;
  logic last_row;
  logic block_end;
  logic cut;
  logic drain_end;
  logic drain_give;
  logic [TagW-1:0] drain_tag_q;

  // block owners, with the low bits of the tick each block was taken for
  logic [ROB_BLOCKS-1:0] used_q;
  logic [ROB_BLOCKS-1:0][TagW-1:0] tag_q;
  logic [TagW-1:0] write_tag;

  // cut lists, marked per block the cycle after the cut
  logic cut_q;
  logic [TagW-1:0] cut_tag_q;
  logic [BLOCK_W-1:0] cut_tail_q;
  logic [TailRowsW-1:0] cut_rows_q;
  logic [ROB_BLOCKS-1:0] cut_match;
  logic [ROB_BLOCKS-1:0] orphan_q;

  // sweep that returns lost blocks
  sweep_state_e sweep_d, sweep_q;
  logic [BLOCK_W-1:0] sweep_block_q;
  logic [LeftW-1:0] orphan_left_q;
  logic rebuild_q;
  logic [LeftW-1:0] rebuild_left_q;
  logic sweep_step;
  logic orphan_hit_q;
  logic [TailRowsW-1:0] orphan_rows_q;
  logic rebuild_hit_q;
  logic orphan_give;
  logic sweep_give;
  logic orphan_next;
  logic rebuild_next;
  logic on_stack;
  logic listed;
  logic list_landing;
  logic list_bad;
  logic list_drop;
  logic [StackDepth-1:0][BLOCK_W-1:0] stack;
  logic [StackW-1:0] stack_count;
  logic [FREE_W-1:0] fresh;

  // RAM ports
  logic data_rd_req;
  logic data_wr_req;
  logic [ROB_ROW_AW-1:0] data_rd_addr;
  logic [ROB_ROW_AW-1:0] data_wr_addr;
  logic [RowW-1:0] data_rd_data;
  logic link_rd_req;
  logic [BLOCK_W-1:0] link_rd_addr;
  logic [BLOCK_W-1:0] link_rd_data;
  logic link_wr_req;
  logic [BLOCK_W-1:0] link_wr_addr;
  logic [BLOCK_W-1:0] link_wr_data;
  logic free_rd_req;
  logic [BLOCK_W-1:0] free_rd_addr;
  logic free_wr_req;
  logic [BLOCK_W-1:0] free_wr_addr;
  logic [BLOCK_W-1:0] free_wr_data;
  logic give;
  logic [BLOCK_W-1:0] give_block;

  // phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_phase_q <= 1'b1;
    end else begin
      write_phase_q <= !write_phase_q;
    end
  end

  // row writes in write cycles
  always_comb begin
    need_block  = !nonempty_q[row_bin_i] || 32'(tail_rows_q[row_bin_i]) == RowsPerBlock;
    write_row   = enable_i && write_phase_q && row_valid_i && (!need_block || take_ready);
    write_block = need_block ? take_block : tail_q[row_bin_i];
    write_index = need_block ? '0 : RowIdxW'(tail_rows_q[row_bin_i]);
  end

  assign row_pop_o = write_row;

  // drain reads in read cycles
  // A bad link ends the bin after the block that holds it, because the next block is unknown.
  always_comb begin
    last_row   = cur_block_q == last_block_q && 32'(cur_index_q) + 1 == 32'(last_rows_q);
    block_end  = last_row || 32'(cur_index_q) == RowsPerBlock - 1;
    cut        = link_bad_q && block_end;
    drain_end  = last_row || cut;
    read_row   = active_q && !write_phase_q && drain_credit_i;
    read_link  = read_row && cur_index_q == '0 && cur_block_q != last_block_q;
    drain_give = read_row && block_end;
  end

  assign give = drain_give || sweep_give;
  assign give_block = sweep_give ? sweep_block_q : cur_block_q;

  // bin list updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonempty_q  <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      tail_rows_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BINS; b++) begin
        if (write_row && row_bin_i == BIN_W'(b)) begin
          nonempty_q[b]  <= 1'b1;
          tail_q[b]      <= write_block;
          tail_rows_q[b] <= need_block ? TailRowsW'(1) : tail_rows_q[b] + TailRowsW'(1);
          if (!nonempty_q[b]) begin
            head_q[b] <= write_block;
          end
        end else if (drain_start_i && drain_bin_i == BIN_W'(b)) begin
          nonempty_q[b] <= 1'b0;
        end
      end
    end
  end

  assign drain_has_rows_o = nonempty_q[drain_bin_i];
  assign drain_idle_o = !active_q;

  // drain walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      cur_block_q  <= '0;
      cur_index_q  <= '0;
      last_block_q <= '0;
      last_rows_q  <= '0;
      mark_last_q  <= 1'b0;
      next_block_q <= '0;
      link_wait_q  <= 1'b0;
      read_wait_q  <= 1'b0;
      read_last_q  <= 1'b0;
      empty_done_q <= 1'b0;
      link_bad_q   <= 1'b0;
      drain_tag_q  <= '0;
    end else begin
      read_wait_q  <= read_row;
      read_last_q  <= read_row && drain_end;
      link_wait_q  <= read_link;
      empty_done_q <= drain_start_i && !nonempty_q[drain_bin_i];
      if (link_wait_q) begin
        next_block_q <= link_rd_data;
        if (link_unc_o) begin
          link_bad_q <= 1'b1;
        end
      end
      if (drain_start_i) begin
        active_q     <= nonempty_q[drain_bin_i];
        cur_block_q  <= head_q[drain_bin_i];
        cur_index_q  <= '0;
        last_block_q <= tail_q[drain_bin_i];
        last_rows_q  <= tail_rows_q[drain_bin_i];
        mark_last_q  <= drain_mark_last_i;
        link_bad_q   <= 1'b0;
        drain_tag_q  <= rel_tick_i;
      end else if (read_row) begin
        if (drain_end) begin
          active_q <= 1'b0;
        end else if (block_end) begin
          cur_block_q <= next_block_q;
          cur_index_q <= '0;
        end else begin
          cur_index_q <= cur_index_q + RowIdxW'(1);
        end
      end
    end
  end

  assign out_valid_o  = read_wait_q;
  assign out_data_o   = data_rd_data;
  assign out_last_o   = read_last_q && mark_last_q;
  assign out_err_o    = data_unc_o || link_bad_q;
  assign drain_done_o = read_last_q || empty_done_q;

  // data RAM
  assign data_wr_req  = write_row;
  assign data_wr_addr = {write_block, write_index};
  assign data_rd_req  = read_row;
  assign data_rd_addr = {cur_block_q, cur_index_q};

  logic data_inject_done;
  logic link_inject_done;

  thr_ecc_ram #(
      .WORDS   (ROB_ROWS),
      .WIDTH   (RowW),
      .TWO_PORT(0)
  ) u_data_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(data_init_done),
      .rd_req_i   (data_rd_req),
      .rd_addr_i  (data_rd_addr),
      .rd_data_o  (data_rd_data),
      .wr_req_i   (data_wr_req),
      .wr_addr_i  (data_wr_addr),
      .wr_data_i  (row_data_i),
      .err_cor_o  (data_cor_o),
      .err_unc_o  (data_unc_o),
      .err_addr_o (data_err_addr_o),
      .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_ROB_DATA),
      .inj_two_i  (inject_i.two_bits),
      .inj_done_o (data_inject_done)
  );

  // free list
  thr_reorder_free u_free (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .write_phase_i (write_phase_q),
      .take_i        (write_row && need_block),
      .take_ready_o  (take_ready),
      .take_block_o  (take_block),
      .give_i        (give),
      .give_block_i  (give_block),
      .list_drop_i   (list_drop),
      .list_landing_o(list_landing),
      .stack_o       (stack),
      .stack_count_o (stack_count),
      .fresh_o       (fresh),
      .query_block_i (sweep_block_q),
      .query_listed_o(listed),
      .link_rd_req_o (free_rd_req),
      .link_rd_addr_o(free_rd_addr),
      .link_rd_data_i(link_rd_data),
      .link_wr_req_o (free_wr_req),
      .link_wr_addr_o(free_wr_addr),
      .link_wr_data_o(free_wr_data),
      .free_count_o  (free_count_o)
  );

  // Link RAM sharing: the free list reads in write cycles and writes in read cycles, the drain
  // reads in read cycles and new blocks are linked in write cycles.
  always_comb begin
    if (write_phase_q) begin
      link_rd_req  = free_rd_req;
      link_rd_addr = free_rd_addr;
      link_wr_req  = write_row && need_block && nonempty_q[row_bin_i];
      link_wr_addr = tail_q[row_bin_i];
      link_wr_data = take_block;
    end else begin
      link_rd_req  = read_link;
      link_rd_addr = cur_block_q;
      link_wr_req  = free_wr_req;
      link_wr_addr = free_wr_addr;
      link_wr_data = free_wr_data;
    end
  end

  thr_ecc_ram #(
      .WORDS   (ROB_BLOCKS),
      .WIDTH   (BLOCK_W),
      .TWO_PORT(1)
  ) u_link_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(link_init_done),
      .rd_req_i   (link_rd_req),
      .rd_addr_i  (link_rd_addr),
      .rd_data_o  (link_rd_data),
      .wr_req_i   (link_wr_req),
      .wr_addr_i  (link_wr_addr),
      .wr_data_i  (link_wr_data),
      .err_cor_o  (link_cor_o),
      .err_unc_o  (link_unc_o),
      .err_addr_o (link_err_addr_o),
      .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_ROB_LINK),
      .inj_two_i  (inject_i.two_bits),
      .inj_done_o (link_inject_done)
  );

  assign inject_done_o = data_inject_done || link_inject_done;

  assign init_done_o = data_init_done && link_init_done;

  // block owners
  // A block's tag is the low seven bits of its tick, so the blocks of a bin can be told from those
  // taken for the same bin 64 ticks later.
  assign write_tag = TagW'(rel_tick_i) + TagW'(BIN_W'(row_bin_i - rel_tick_i[BIN_W-1:0]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      if (write_row && need_block) begin
        used_q[take_block] <= 1'b1;
      end
      if (give) begin
        used_q[give_block] <= 1'b0;
      end
    end
  end

  // The blocks left on a cut list are the owned blocks with its tag, which no live bin shares,
  // because the bins in the window are the 64 ticks after it. Their tags are then no longer
  // needed and hold the rows to count when the sweep returns them.
  always_comb begin
    for (int unsigned k = 0; k < ROB_BLOCKS; k++) begin
      cut_match[k] = cut_q && used_q[k] && !orphan_q[k] && tag_q[k] == cut_tag_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_row && need_block) begin
      tag_q[take_block] <= write_tag;
    end
    for (int unsigned k = 0; k < ROB_BLOCKS; k++) begin
      if (cut_match[k]) begin
        tag_q[k] <= BLOCK_W'(k) == cut_tail_q ? TagW'(cut_rows_q) : TagW'(RowsPerBlock);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_q      <= 1'b0;
      cut_tag_q  <= '0;
      cut_tail_q <= '0;
      cut_rows_q <= '0;
      orphan_q   <= '0;
    end else begin
      cut_q <= read_row && cut;
      if (read_row && cut) begin
        cut_tag_q  <= drain_tag_q;
        cut_tail_q <= last_block_q;
        cut_rows_q <= last_rows_q;
      end
      orphan_q <= orphan_q | cut_match;
      if (orphan_give) begin
        orphan_q[sweep_block_q] <= 1'b0;
      end
    end
  end

  // sweep over every block, one per read cycle
  // After a bad link in a drained list, the blocks marked as its orphans are returned. Each cut
  // restarts the count of steps, and the first step after it was judged before the marks, so 513
  // steps see every block marked. After a bad link in the free list, the list is dropped and every
  // block that is neither owned, listed, stacked nor fresh is returned. The drain goes on
  // throughout, and the sweep waits in a read cycle in which the drain gives a block back.
  assign list_bad   = list_landing && link_unc_o;
  assign list_drop  = list_bad || sweep_q == SWEEP_DROP && !write_phase_q;
  assign sweep_step = sweep_q == SWEEP_RUN && !write_phase_q && !drain_give;

  always_comb begin
    on_stack = 1'b0;
    for (int unsigned entry = 0; entry < StackDepth; entry++) begin
      if (StackW'(entry) < stack_count && stack[entry] == sweep_block_q) on_stack = 1'b1;
    end
  end

  // The block is judged in the write cycle before its step, which keeps the wide owner and tag
  // reads off the path into the free list. A block taken in that write cycle came from the stack
  // and a block that reaches the stack in the step cycle is fresh or already swept, so the
  // judgement still holds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_hit_q  <= 1'b0;
      orphan_rows_q <= '0;
      rebuild_hit_q <= 1'b0;
    end else if (write_phase_q) begin
      orphan_hit_q <= orphan_q[sweep_block_q];
      orphan_rows_q <= TailRowsW'(tag_q[sweep_block_q]);
      rebuild_hit_q <= rebuild_q && !used_q[sweep_block_q] && FREE_W'(sweep_block_q) < fresh &&
          !on_stack && !listed;
    end
  end

  assign orphan_give = sweep_step && orphan_hit_q;
  assign sweep_give = orphan_give || sweep_step && rebuild_hit_q;

  // events of a returned orphan
  assign lost_o = orphan_give ? LostW'(orphan_rows_q) * LostW'(ROW_EVENTS) : '0;

  // the orphan count or the rebuild ends with its last step
  assign orphan_next = orphan_left_q != '0 && !(sweep_step && orphan_left_q == LeftW'(1));
  assign rebuild_next = rebuild_q && !(sweep_step && rebuild_left_q == LeftW'(1));

  always_comb begin
    sweep_d = sweep_q;
    if (sweep_q == SWEEP_DROP && !write_phase_q) begin
      sweep_d = SWEEP_RUN;
    end
    if (sweep_step && !orphan_next && !rebuild_next) begin
      sweep_d = SWEEP_IDLE;
    end
    if (read_row && cut && sweep_d == SWEEP_IDLE) begin
      sweep_d = SWEEP_RUN;
    end
    if (list_bad) begin
      sweep_d = SWEEP_DROP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q <= SWEEP_IDLE;
      sweep_block_q <= '0;
      orphan_left_q <= '0;
      rebuild_q <= 1'b0;
      rebuild_left_q <= '0;
    end else begin
      sweep_q <= sweep_d;
      if (sweep_step) begin
        sweep_block_q <= sweep_block_q == BLOCK_W'(ROB_BLOCKS - 1) ? '0 : sweep_block_q + 1'b1;
        if (orphan_left_q != '0) orphan_left_q <= orphan_left_q - 1'b1;
        if (rebuild_q) rebuild_left_q <= rebuild_left_q - 1'b1;
      end
      rebuild_q <= rebuild_next;
      if (read_row && cut) begin
        orphan_left_q <= LeftW'(ROB_BLOCKS + 1);
      end
      if (list_bad) begin
        rebuild_q <= 1'b1;
        rebuild_left_q <= LeftW'(ROB_BLOCKS);
      end
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(single_port_data, !(data_rd_req && data_wr_req))
  `THR_ASSERT(no_drain_overlap, drain_start_i |-> !active_q)
  `THR_ASSERT(no_write_to_drained_bin, drain_start_i |-> !(write_row && row_bin_i == drain_bin_i))
  `THR_ASSERT(next_block_known, read_row && block_end && !last_row |-> !link_wait_q)
  `THR_ASSERT(free_list_reads_in_write_cycles, free_rd_req |-> write_phase_q)
  `THR_ASSERT(free_list_writes_in_read_cycles, free_wr_req |-> !write_phase_q)
  `THR_COVER(drain_crosses_block, read_row && block_end && !last_row)
  `THR_COVER(row_write_waits_for_block, write_phase_q && row_valid_i && need_block && !take_ready)

  `THR_ASSERT(block_taken_once, write_row && need_block |-> !used_q[take_block])
  `THR_ASSERT(block_given_once, drain_give |-> used_q[cur_block_q])
  `THR_ASSERT(one_giver, !(drain_give && sweep_give))
  `THR_ASSERT(drain_gives_no_orphan, drain_give |-> !orphan_q[cur_block_q])
  `THR_ASSERT(cuts_apart, cut_q |-> !(read_row && cut))
  `THR_ASSERT(cut_tail_owned, cut_q |-> cut_match[cut_tail_q])
  `THR_ASSERT(sweep_runs_for_work, sweep_q != SWEEP_IDLE |-> orphan_left_q != '0 || rebuild_q)
  `THR_ASSERT(orphans_returned, sweep_q == SWEEP_IDLE |-> orphan_q == '0)
  `THR_ASSERT(orphan_rows_in_range,
              orphan_give |-> orphan_rows_q != '0 && 32'(orphan_rows_q) <= RowsPerBlock)
  `THR_ASSERT(orphan_still_owned, orphan_give |-> used_q[sweep_block_q])
  `THR_ASSERT(rebuild_block_free,
              sweep_give && !orphan_give |-> !used_q[sweep_block_q] && !on_stack && !listed)
  `THR_ASSERT(owned_plus_free, sweep_q == SWEEP_IDLE |-> 32'($countones(used_q)
                               ) + 32'(free_count_o) == ROB_BLOCKS)
  `THR_ASSERT(drain_rows_in_range,
              active_q |-> last_rows_q != '0 && 32'(last_rows_q) <= RowsPerBlock)
  `THR_ASSERT(drain_index_in_last_block,
              active_q && cur_block_q == last_block_q |-> 32'(cur_index_q) < 32'(last_rows_q))
  `THR_ASSERT(link_wait_after_first_row,
              link_wait_q |-> active_q && write_phase_q && cur_index_q == RowIdxW'(1))
  `THR_COVER(drain_cut_on_link_error, read_row && cut && !last_row)
  `THR_COVER(free_list_dropped, list_bad)
  `THR_COVER(sweep_returns_block, sweep_give)
  `THR_COVER(drain_beside_sweep, read_row && sweep_q == SWEEP_RUN)
  `THR_COVER(sweep_waits_for_drain, sweep_q == SWEEP_RUN && !write_phase_q && drain_give)
  `THR_COVER(cut_while_orphans_left, read_row && cut && orphan_q != '0)
  `THR_COVER(cut_beside_rebuild, read_row && cut && rebuild_q)
  `THR_COVER(drain_gives_in_rebuild, drain_give && rebuild_q)

  for (genvar b = 0; b < NUM_BINS; b++) begin : g_bin_check
    `THR_ASSERT(tail_rows_in_range,
                nonempty_q[b] |-> tail_rows_q[b] != '0 && 32'(tail_rows_q[b]) <= RowsPerBlock)
  end

`ifndef SYNTHESIS
  // Ghost owner of every block, kept from the take, hand-over and give events. A block left
  // behind by a cut list becomes an orphan when its drain ends, and a block of a dropped free
  // list stays free, so the sweep may give back only orphans and free blocks.
  typedef enum logic [1:0] {
    GHOST_FREE,
    GHOST_BIN,
    GHOST_DRAIN,
    GHOST_ORPHAN
  } ghost_e;

  ghost_e ghost_q[ROB_BLOCKS];
  logic [ROB_BLOCKS-1:0][BIN_W-1:0] ghost_bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < ROB_BLOCKS; k++) begin
        ghost_q[k] <= GHOST_FREE;
        ghost_bin_q[k] <= '0;
      end
    end else begin
      for (int unsigned k = 0; k < ROB_BLOCKS; k++) begin
        if (read_row && drain_end && ghost_q[k] == GHOST_DRAIN) begin
          ghost_q[k] <= GHOST_ORPHAN;
        end
        if (drain_start_i && ghost_q[k] == GHOST_BIN && ghost_bin_q[k] == drain_bin_i) begin
          ghost_q[k] <= GHOST_DRAIN;
        end
        if (write_row && need_block && take_block == BLOCK_W'(k)) begin
          ghost_q[k] <= GHOST_BIN;
          ghost_bin_q[k] <= row_bin_i;
        end
        if (give && give_block == BLOCK_W'(k)) begin
          ghost_q[k] <= GHOST_FREE;
        end
      end
    end
  end

  `THR_ASSERT(ghost_take_free, write_row && need_block |-> ghost_q[take_block] == GHOST_FREE)
  `THR_ASSERT(ghost_drain_gives_own, drain_give |-> ghost_q[cur_block_q] == GHOST_DRAIN)
  `THR_ASSERT(ghost_orphan_given, orphan_give |-> ghost_q[sweep_block_q] == GHOST_ORPHAN)
  `THR_ASSERT(ghost_rebuild_gives_free,
              sweep_give && !orphan_give |-> ghost_q[sweep_block_q] == GHOST_FREE)
  logic [ROB_BLOCKS-1:0] ghost_orphan;

  always_comb begin
    for (int unsigned k = 0; k < ROB_BLOCKS; k++) begin
      ghost_orphan[k] = ghost_q[k] == GHOST_ORPHAN;
    end
  end

  // every orphan is marked from the cycle after its cut, and no other block
  `THR_ASSERT(ghost_marks, orphan_q == (cut_q ? orphan_q & ghost_orphan : ghost_orphan))
  `THR_ASSERT(ghost_swept_owner_bit,
              used_q[sweep_block_q] == (ghost_q[sweep_block_q] != GHOST_FREE))
  `THR_ASSERT(ghost_drain_owner_bit, active_q |-> used_q[cur_block_q])
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
