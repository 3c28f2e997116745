`include "thr_assert.svh"

// The data RAM is single-port. Even cycles after reset write a row, odd cycles read one.
module thr_reorder_store
  import thr_pkg::*;
#(
    localparam int unsigned RowW = ROW_EVENTS * EVENT_W
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic enable_i,
    output logic init_done_o,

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
    output logic        [    FREE_W-1:0] free_count_o,
    output logic                         data_cor_o,
    output logic                         data_unc_o,
    output logic        [ROB_ROW_AW-1:0] data_err_addr_o,
    output logic                         link_cor_o,
    output logic                         link_unc_o,
    output logic        [   BLOCK_W-1:0] link_err_addr_o,
    input  thr_inject_t                  inject_i,
    output logic                         inject_done_o
);

  localparam int unsigned RowIdxW = ROB_ROW_AW - BLOCK_W;
  localparam int unsigned RowsPerBlock = BLOCK_EVENTS / ROW_EVENTS;
  localparam int unsigned TailRowsW = $clog2(RowsPerBlock + 1);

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
  always_comb begin
    last_row  = cur_block_q == last_block_q && 32'(cur_index_q) + 1 == 32'(last_rows_q);
    block_end = last_row || 32'(cur_index_q) == RowsPerBlock - 1;
    read_row  = active_q && !write_phase_q && drain_credit_i;
    read_link = read_row && cur_index_q == '0 && cur_block_q != last_block_q;
    give      = read_row && block_end;
  end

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
    end else begin
      read_wait_q  <= read_row;
      read_last_q  <= read_row && last_row;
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
      end else if (read_row) begin
        if (last_row) begin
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
      .give_block_i  (cur_block_q),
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

  assign init_done_o   = data_init_done && link_init_done;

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

`ifndef SYNTHESIS
  // Shadow of block ownership for the checks, simulation only: a block is taken only while not
  // owned and given back only while owned.
  logic [ROB_BLOCKS-1:0] owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      if (write_row && need_block) begin
        owned_q[take_block] <= 1'b1;
      end
      if (give) begin
        owned_q[cur_block_q] <= 1'b0;
      end
    end
  end

  `THR_ASSERT(block_taken_once, write_row && need_block |-> !owned_q[take_block])
  `THR_ASSERT(block_given_once, give |-> owned_q[cur_block_q])
  `THR_ASSERT(owned_plus_free, 32'($countones(owned_q)) + 32'(free_count_o) == ROB_BLOCKS)
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
