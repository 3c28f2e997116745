`include "thr_assert.svh"

module thr_timer_wheel
  import thr_pkg::*;
  import thr_send_pkg::*;
#(
    parameter int unsigned STREAMS = NUM_STREAMS,
    parameter int unsigned MAX_LAG = 64,
    localparam int unsigned SW = $clog2(STREAMS)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              enable_i,
    output logic              init_done_o,
    output logic [TIME_W-1:0] now_o,

    // drop every stream on the wheel, for a rebuild
    input logic flush_i,

    // insertion at a check time
    input  logic              ins_valid_i,
    output logic              ins_ready_o,
    output logic              ins_space_o,
    input  logic [    SW-1:0] ins_stream_i,
    input  logic [TIME_W-1:0] ins_time_i,

    // streams whose slot the cursor has passed
    output logic          due_valid_o,
    input  logic          due_ready_i,
    output logic [SW-1:0] due_stream_o,

    output logic ecc_cor_o,
    output logic ecc_unc_o,
    // the word behind an uncorrectable error: a slot head, else a stream's link
    output logic ecc_head_unc_o,
    output logic [WHEEL_AW-1:0] ecc_head_addr_o,
    output logic [SW-1:0] ecc_link_addr_o,
    input thr_inject_t inject_i,
    output logic inject_done_o
);

  localparam int unsigned STEP_W = $clog2(WHEEL_STEP);
  localparam int unsigned LINK_W = SW + 1;
  localparam int unsigned INS_DEPTH = 8;
  localparam int unsigned INS_CNT_W = $clog2(INS_DEPTH + 1);
  localparam int unsigned INS_RESERVE = 4;
  localparam int unsigned DUE_DEPTH = 4;
  localparam int unsigned DUE_CNT_W = $clog2(DUE_DEPTH + 1);
  localparam logic [TIME_W-1:0] MaxAhead = TIME_W'((WHEEL_SLOTS - 2 * MAX_LAG) * WHEEL_STEP);
  localparam logic [TIME_W-1:0] RoundUp = TIME_W'(WHEEL_STEP - 1);

  typedef struct packed {
    logic          valid;
    logic [SW-1:0] stream;
  } link_t;

  typedef struct packed {
    logic [SW-1:0]       stream;
    logic [WHEEL_AW-1:0] slot;
  } ins_entry_t;

  // time
  logic              head_init_done;
  logic              next_init_done;
  logic              running;
  logic [TIME_W-1:0] now_q;

  assign init_done_o = head_init_done && next_init_done;
  // registered, because the end of the init sweep would otherwise reach the context issue
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= enable_i && init_done_o;
    end
  end

  assign running = running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else if (running) begin
      now_q <= now_q + 1'b1;
    end
  end

  assign now_o = now_q;

  // Target slot, rounded up so that no stream is checked before its time. The two clamped times
  // are kept rounded up in counters beside now, so that only one add and one subtract remain
  // ahead of the slot mux.
  logic       [TIME_W-1:0] now_up_q;
  logic       [TIME_W-1:0] now_far_q;
  logic       [TIME_W-1:0] ahead;
  // only the slot bits are kept
  // verilator lint_off UNUSEDSIGNAL
  logic       [TIME_W-1:0] target_up;
  // verilator lint_on UNUSEDSIGNAL
  ins_entry_t              ins_push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_up_q <= RoundUp;
      now_far_q <= MaxAhead + RoundUp;
    end else if (running) begin
      now_up_q <= now_up_q + 1'b1;
      now_far_q <= now_far_q + 1'b1;
    end
  end

  always_comb begin
    ahead = ins_time_i - now_q;
    if (ahead[TIME_W-1]) begin
      target_up = now_up_q;
    end else if (ahead > MaxAhead) begin
      target_up = now_far_q;
    end else begin
      target_up = ins_time_i + RoundUp;
    end
    ins_push.stream = ins_stream_i;
    ins_push.slot = target_up[STEP_W+:WHEEL_AW];
  end

  logic                       ins_queued;
  logic                       ins_head_stale_q;
  logic       [INS_CNT_W-1:0] ins_drop_q;
  logic                       ins_stale;
  logic                       ins_valid;
  logic                       ins_pop;
  ins_entry_t                 ins_head;
  logic       [INS_CNT_W-1:0] ins_count;
  logic                       ins_push_ready;
  logic                       ins_fifo_valid;
  ins_entry_t                 ins_fifo_head;
  logic                       ins_load;

  thr_fifo #(
      .WIDTH($bits(ins_entry_t)),
      .DEPTH(INS_DEPTH)
  ) u_ins_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ins_valid_i && running && !flush_i),
      .push_ready_o(ins_push_ready),
      .push_data_i (ins_push),
      .pop_valid_o (ins_fifo_valid),
      .pop_ready_i (ins_load),
      .pop_data_o  (ins_fifo_head),
      .count_o     (ins_count)
  );

  // The head of the queue is registered before it is compared with the walker and selects the
  // head RAM's address and enable, because the queue's read mux ahead of that missed the macro
  // setup at full size.
  assign ins_load = ins_fifo_valid && (!ins_queued || ins_pop || ins_stale);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_queued <= 1'b0;
      ins_head <= '0;
    end else if (ins_load) begin
      ins_queued <= 1'b1;
      ins_head <= ins_fifo_head;
    end else if (ins_pop || ins_stale) begin
      ins_queued <= 1'b0;
    end
  end

  // Entries queued before a flush are counted rather than tagged, so that flushes in a row never
  // make one of them current again. They are the oldest in the queue and are dropped as they
  // reach the head register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_drop_q <= '0;
      ins_head_stale_q <= 1'b0;
    end else if (flush_i) begin
      ins_drop_q <= ins_count - INS_CNT_W'(ins_load);
      ins_head_stale_q <= 1'b1;
    end else if (ins_load) begin
      ins_drop_q <= ins_drop_q - INS_CNT_W'(ins_drop_q != '0);
      ins_head_stale_q <= ins_drop_q != '0;
    end
  end

  assign ins_stale = ins_queued && ins_head_stale_q;
  assign ins_valid = ins_queued && !ins_stale && !flush_i;
  assign ins_ready_o = ins_push_ready && running;
  assign ins_space_o = running && (ins_count <= INS_CNT_W'(INS_DEPTH - INS_RESERVE));

  // cursor and walker position
  logic [WHEEL_AW-1:0] cursor;
  logic [WHEEL_AW-1:0] walk_slot_q;
  logic [WHEEL_AW-1:0] lag;
  logic                slot_due;

  assign cursor = now_q[STEP_W+:WHEEL_AW];
  assign lag = cursor - walk_slot_q;
  assign slot_due = running && !lag[WHEEL_AW-1];

  // head port
  logic                    head_rd_req;
  logic  [   WHEEL_AW-1:0] head_rd_addr;
  link_t                   head_rd_data;
  logic                    head_wr_req;
  logic  [   WHEEL_AW-1:0] head_wr_addr;
  link_t                   head_wr_data;
  logic                    head_cor;
  logic                    head_unc;

  // A slot whose head is known empty is neither read by the walk nor by an insertion, so an
  // insertion into an empty slot takes one cycle of the port instead of two.
  logic  [WHEEL_SLOTS-1:0] head_valid_q;
  logic                    head_wr_q;
  logic  [   WHEEL_AW-1:0] head_wr_slot_q;
  logic  [         SW-1:0] head_wr_stream_q;
  logic                    walk_rd_q;
  logic                    ins_rd_q;

  // walker state
  logic                    head_buf_valid_q;
  logic  [         SW-1:0] head_buf_q;
  logic                    cur_valid_q;
  logic  [         SW-1:0] cur_q;
  logic                    next_rd_q;
  logic                    walk_step;
  logic                    walk_read;
  logic                    ins_start;
  logic                    ins_read;
  logic                    ins_direct;
  logic  [   WHEEL_AW-1:0] ins_slot;
  logic  [   WHEEL_AW-1:0] ins_dist;
  logic                    link_wr_q;
  logic                    link_wr;
  logic                    emit;

  // The head of the next due slot is read while the current list is walked.
  assign walk_step = running && !flush_i && !head_wr_q && slot_due && !walk_rd_q
                     && !head_buf_valid_q;
  assign walk_read = walk_step && head_valid_q[walk_slot_q];

  // An insertion whose slot the walker has already read goes to the next slot to be read.
  // Both head-valid lookups run beside the subtract and the compare, so that the read enable of
  // the head RAM waits for one mux after them instead of a lookup at the chosen slot.
  logic ins_late;
  logic ins_slot_busy;

  assign ins_dist = ins_head.slot - walk_slot_q;
  assign ins_late = ins_dist >= WHEEL_AW'(WHEEL_SLOTS - MAX_LAG);
  assign ins_slot = ins_late ? walk_slot_q : ins_head.slot;
  assign ins_slot_busy = ins_late ? head_valid_q[walk_slot_q] : head_valid_q[ins_head.slot];
  assign ins_start = running && !flush_i && !head_wr_q && !walk_step && ins_valid;
  assign ins_read = ins_start && ins_slot_busy;
  assign ins_direct = ins_start && !ins_slot_busy;
  assign ins_pop = ins_start;

  always_comb begin
    head_rd_req  = walk_read || ins_read;
    head_rd_addr = walk_read ? walk_slot_q : ins_slot;
    head_wr_req  = head_wr_q || ins_direct;
    head_wr_addr = head_wr_q ? head_wr_slot_q : ins_slot;
    head_wr_data = '{valid: 1'b1, stream: head_wr_q ? head_wr_stream_q : ins_head.stream};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      head_wr_q <= 1'b0;
      head_wr_slot_q <= '0;
      head_wr_stream_q <= '0;
      walk_rd_q <= 1'b0;
      ins_rd_q <= 1'b0;
      walk_slot_q <= '0;
    end else if (flush_i) begin
      // the slot pointer stays with the cursor, everything on the wheel is dropped
      head_valid_q <= '0;
      head_wr_q <= 1'b0;
      walk_rd_q <= 1'b0;
      ins_rd_q <= 1'b0;
    end else begin
      head_wr_q <= ins_read;
      walk_rd_q <= walk_read;
      ins_rd_q  <= ins_read;
      if (walk_step) begin
        head_valid_q[walk_slot_q] <= 1'b0;
        walk_slot_q <= walk_slot_q + 1'b1;
      end
      if (ins_start) begin
        head_valid_q[ins_slot] <= 1'b1;
        head_wr_slot_q <= ins_slot;
        head_wr_stream_q <= ins_head.stream;
      end
    end
  end

  // next pointer port
  logic           next_rd_req;
  logic  [SW-1:0] next_rd_addr;
  link_t          next_rd_data;
  logic           next_cor;
  logic           next_unc;
  logic  [SW-1:0] link_wr_stream_q;
  link_t          link_wr_data_q;
  logic           due_push_ready;
  logic           from_next;
  logic           held;
  logic           take_head;
  logic           cur_valid;
  logic  [SW-1:0] cur;

  // One stream per cycle, the next pointer goes straight back to the read address. A link or head
  // read with an uncorrectable error ends the walk of its list, and the wheel is rebuilt.
  assign from_next = next_rd_q && next_rd_data.valid && !next_unc;
  assign held = !next_rd_q && cur_valid_q;
  assign take_head = !from_next && !held && head_buf_valid_q;
  assign cur_valid = from_next || held || take_head;
  assign cur = from_next ? next_rd_data.stream : (held ? cur_q : head_buf_q);

  // A pending link write goes first, so that an insertion waits at most two cycles for the port
  // and a stream's own link is written before the walk reads it.
  assign link_wr = link_wr_q;
  assign emit = running && !flush_i && cur_valid && due_push_ready && !link_wr_q;
  assign next_rd_req = emit;
  assign next_rd_addr = cur;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_wr_q <= 1'b0;
      link_wr_stream_q <= '0;
      link_wr_data_q <= '0;
      head_buf_valid_q <= 1'b0;
      head_buf_q <= '0;
      cur_valid_q <= 1'b0;
      cur_q <= '0;
      next_rd_q <= 1'b0;
    end else if (flush_i) begin
      link_wr_q <= 1'b0;
      head_buf_valid_q <= 1'b0;
      cur_valid_q <= 1'b0;
      next_rd_q <= 1'b0;
    end else begin
      link_wr_q <= ins_rd_q || ins_direct;
      if (ins_rd_q) begin
        link_wr_stream_q <= head_wr_stream_q;
        link_wr_data_q   <= head_rd_data;
      end else if (ins_direct) begin
        link_wr_stream_q <= ins_head.stream;
        link_wr_data_q   <= '0;
      end

      if (walk_rd_q) begin
        head_buf_valid_q <= head_rd_data.valid && !head_unc;
        head_buf_q <= head_rd_data.stream;
      end else if (take_head) begin
        head_buf_valid_q <= 1'b0;
      end

      next_rd_q <= emit;
      cur_valid_q <= cur_valid && !emit;
      cur_q <= cur;
    end
  end

  logic head_inject_done;
  logic next_inject_done;

  thr_ecc_ram #(
      .WORDS   (WHEEL_SLOTS),
      .WIDTH   (LINK_W),
      .TWO_PORT(1'b0)
  ) u_head_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(head_init_done),
      .rd_req_i   (head_rd_req),
      .rd_addr_i  (head_rd_addr),
      .rd_data_o  (head_rd_data),
      .wr_req_i   (head_wr_req),
      .wr_addr_i  (head_wr_addr),
      .wr_data_i  (head_wr_data),
      .err_cor_o  (head_cor),
      .err_unc_o  (head_unc),
      .err_addr_o (ecc_head_addr_o),
      .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_WHEEL_HD),
      .inj_two_i  (inject_i.two_bits),
      .inj_done_o (head_inject_done)
  );

  thr_ecc_ram #(
      .WORDS   (STREAMS),
      .WIDTH   (LINK_W),
      .TWO_PORT(1'b0)
  ) u_next_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(next_init_done),
      .rd_req_i   (next_rd_req),
      .rd_addr_i  (next_rd_addr),
      .rd_data_o  (next_rd_data),
      .wr_req_i   (link_wr),
      .wr_addr_i  (link_wr_stream_q),
      .wr_data_i  (link_wr_data_q),
      .err_cor_o  (next_cor),
      .err_unc_o  (next_unc),
      .err_addr_o (ecc_link_addr_o),
      .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_WHEEL_NX),
      .inj_two_i  (inject_i.two_bits),
      .inj_done_o (next_inject_done)
  );

  assign inject_done_o = head_inject_done || next_inject_done;

  assign ecc_cor_o = head_cor || next_cor;
  assign ecc_unc_o = head_unc || next_unc;
  assign ecc_head_unc_o = head_unc;

  // due streams
  logic [       SW-1:0] due_head;
  logic                 due_queued;
  logic                 due_stale;
  logic                 due_take;
  logic                 due_pop;
  logic [DUE_CNT_W-1:0] due_count;
  logic [DUE_CNT_W-1:0] due_drop_q;

  // A due stream already shown is kept through a flush, so that the handshake holds. Its check
  // comes before any step of the rebuild sweep, because checks go first in the contexts.
  logic due_shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_shown_q <= 1'b0;
    end else begin
      due_shown_q <= due_valid_o && !due_ready_i;
    end
  end

  // Streams emitted before a flush are counted like the insertions. They are the oldest in the
  // queue but for a shown stream that the flush keeps.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_drop_q <= '0;
    end else if (flush_i) begin
      due_drop_q <= due_count - DUE_CNT_W'(due_pop) - DUE_CNT_W'(due_shown_q && !due_ready_i);
    end else if (due_stale) begin
      due_drop_q <= due_drop_q - 1'b1;
    end
  end

  assign due_stale = (due_drop_q != '0) && !due_shown_q;
  assign due_valid_o = due_shown_q || (due_queued && !due_stale && !flush_i);
  assign due_stream_o = due_head;
  assign due_take = due_valid_o && due_ready_i;
  assign due_pop = due_take || due_stale;

  thr_fifo #(
      .WIDTH(SW),
      .DEPTH(DUE_DEPTH)
  ) u_due_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(emit),
      .push_ready_o(due_push_ready),
      .push_data_i (cur),
      .pop_valid_o (due_queued),
      .pop_ready_i (due_pop),
      .pop_data_o  (due_head),
      .count_o     (due_count)
  );

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(due_handshake, due_valid_o, due_ready_i, due_stream_o)
  `THR_ASSERT(insert_has_room, ins_valid_i && !flush_i |-> ins_ready_o)
  `THR_ASSERT(rounded_now, now_up_q == now_q + RoundUp && now_far_q == now_q + MaxAhead + RoundUp)
  `THR_ASSERT(walker_keeps_up, running |-> lag < WHEEL_AW'(MAX_LAG) || lag[WHEEL_AW-1])
  `THR_ASSERT(one_head_access, !(walk_step && ins_start))
  `THR_ASSERT(one_link_write, !(ins_rd_q && ins_direct))
  `THR_ASSERT(ins_drop_queued, ins_drop_q <= ins_count)
  `THR_ASSERT(due_drop_queued, 32'(due_drop_q) + 32'(due_shown_q) <= 32'(due_count))
  `THR_COVER(flush_twice_with_stale, flush_i && (ins_drop_q != '0 || ins_stale || due_drop_q != '0))

`ifndef SYNTHESIS
  // shadow of wheel membership, checks only
  logic [STREAMS-1:0] on_wheel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_wheel_q <= '0;
    end else if (flush_i) begin
      on_wheel_q <= '0;
    end else begin
      if (emit) begin
        on_wheel_q[cur] <= 1'b0;
      end
      if (ins_valid_i && ins_ready_o) begin
        on_wheel_q[ins_stream_i] <= 1'b1;
      end
    end
  end

  // A list damaged by a memory error can give any stream, so these hold only from the next flush
  // on, which drops every list.
  logic damaged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      damaged_q <= 1'b0;
    end else if (head_unc || next_unc) begin
      damaged_q <= 1'b1;
    end else if (flush_i) begin
      damaged_q <= 1'b0;
    end
  end

  // Shadow lengths of the slot lists and of the lists taken by the walk, and the streams emitted
  // but not yet handed out. A due stream shown through a flush is still owed.
  logic [SW:0] slot_length_q[WHEEL_SLOTS];
  logic [SW:0] walk_length_q;
  logic [STREAMS-1:0] due_owed_q;
  logic walk_has_stream;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < WHEEL_SLOTS; slot++) begin
        slot_length_q[slot] <= '0;
      end
      walk_length_q <= '0;
      due_owed_q <= '0;
    end else if (flush_i) begin
      for (int unsigned slot = 0; slot < WHEEL_SLOTS; slot++) begin
        slot_length_q[slot] <= '0;
      end
      walk_length_q <= '0;
      due_owed_q <= '0;
      if (due_shown_q && !due_ready_i) begin
        due_owed_q[due_stream_o] <= 1'b1;
      end
    end else begin
      if (ins_start) begin
        slot_length_q[ins_slot] <= slot_length_q[ins_slot] + 1'b1;
      end
      if (walk_read) begin
        slot_length_q[walk_slot_q] <= '0;
      end
      walk_length_q <= walk_length_q + (walk_read ? slot_length_q[walk_slot_q] : '0) -
                       (SW + 1)'(emit);
      if (due_valid_o && due_ready_i) begin
        due_owed_q[due_stream_o] <= 1'b0;
      end
      if (emit) begin
        due_owed_q[cur] <= 1'b1;
      end
    end
  end

  assign walk_has_stream = walk_rd_q || head_buf_valid_q || held ||
                           (next_rd_q && next_rd_data.valid);

  `THR_ASSERT(once_on_wheel, ins_valid_i && !flush_i && !damaged_q |-> !on_wheel_q[ins_stream_i])
  `THR_ASSERT(emit_from_wheel, emit && !damaged_q |-> on_wheel_q[cur])
  `THR_ASSERT(insert_marks_slot,
              ins_start && !damaged_q |-> ins_slot_busy == (slot_length_q[ins_slot] != '0))
  `THR_ASSERT(
      walk_marks_slot,
      walk_step && !damaged_q |-> head_valid_q[walk_slot_q] == (slot_length_q[walk_slot_q] != '0))
  `THR_ASSERT(walk_ends_with_lists, !damaged_q |-> walk_has_stream == (walk_length_q != '0))
  `THR_ASSERT(due_once, due_valid_o && due_ready_i && !damaged_q |-> due_owed_q[due_stream_o])
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
