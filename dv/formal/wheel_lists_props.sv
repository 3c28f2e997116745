module wheel_lists_props
  import thr_pkg::*;
  import thr_send_pkg::*;
#(
    localparam int unsigned Streams = 4,
    localparam int unsigned SW = $clog2(Streams)
) (
    input logic clk_i,
    input logic rst_ni,

    // context side, free within its rules
    input logic              enable_i,
    input logic              flush_i,
    input logic              ins_valid_i,
    input logic [   SW-1:0] ins_stream_i,
    input logic [TIME_W-1:0] ins_time_i,
    input logic              due_ready_i
);

  localparam int unsigned MaxLag = 2;
  localparam int unsigned Slots = WHEEL_SLOTS;
  localparam int unsigned InsDepth = 8;
  localparam int unsigned DueDepth = 4;

  // ghost place of a stream
  typedef enum logic [2:0] {
    LOC_OFF,
    LOC_QUEUE,
    LOC_LIST,
    LOC_WALK_NEXT,
    LOC_WALK_CUR,
    LOC_DUE
  } loc_e;

  logic init_done;
  logic [TIME_W-1:0] now;
  logic ins_ready;
  logic ins_space;
  logic due_valid;
  logic [SW-1:0] due_stream;
  logic ecc_cor, ecc_unc, ecc_head_unc;
  logic [WHEEL_AW-1:0] ecc_head_addr;
  logic [SW-1:0] ecc_link_addr;
  logic inject_done;

  thr_timer_wheel #(
      .STREAMS(Streams),
      .MAX_LAG(MaxLag)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .init_done_o    (init_done),
      .now_o          (now),
      .flush_i        (flush_i),
      .ins_valid_i    (ins_valid_i),
      .ins_ready_o    (ins_ready),
      .ins_space_o    (ins_space),
      .ins_stream_i   (ins_stream_i),
      .ins_time_i     (ins_time_i),
      .due_valid_o    (due_valid),
      .due_ready_i    (due_ready_i),
      .due_stream_o   (due_stream),
      .ecc_cor_o      (ecc_cor),
      .ecc_unc_o      (ecc_unc),
      .ecc_head_unc_o (ecc_head_unc),
      .ecc_head_addr_o(ecc_head_addr),
      .ecc_link_addr_o(ecc_link_addr),
      .inject_i       ('0),
      .inject_done_o  (inject_done)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // queue entries, the RAM words and the read registers, from the unit's own state
  logic [InsDepth-1:0] ins_live;
  logic [InsDepth-1:0] ins_old;
  logic [InsDepth-1:0][SW-1:0] ins_entry_stream;
  logic [DueDepth-1:0] due_live;
  logic [DueDepth-1:0] due_old;
  logic [DueDepth-1:0][SW-1:0] due_entry_stream;
  logic [Slots-1:0] head_word_valid;
  logic [Slots-1:0][SW-1:0] head_word;
  logic [Streams-1:0] next_word_valid;
  logic [Streams-1:0][SW-1:0] next_word;
  logic head_read_valid;
  logic [SW-1:0] head_read;
  logic next_read_valid;
  logic [SW-1:0] next_read;

  always_comb begin
    // the entries queued before the last flush are the oldest, but for a kept due stream
    for (int i = 0; i < InsDepth; i++) begin
      ins_live[i] = 32'(3'(i - 32'(dut.u_ins_fifo.read_ptr_q))) < 32'(dut.u_ins_fifo.count_q);
      ins_old[i] = 32'(3'(i - 32'(dut.u_ins_fifo.read_ptr_q))) < 32'(dut.ins_drop_q);
      ins_entry_stream[i] = dut.u_ins_fifo.mem_q[i][WHEEL_AW+:SW];
    end
    for (int i = 0; i < DueDepth; i++) begin
      due_live[i] = 32'(2'(i - 32'(dut.u_due_fifo.read_ptr_q))) < 32'(dut.u_due_fifo.count_q);
      due_old[i] = 32'(2'(i - 32'(dut.u_due_fifo.read_ptr_q))) <
                   32'(dut.due_drop_q) + 32'(dut.due_shown_q) &&
                   !(dut.due_shown_q && 32'(i) == 32'(dut.u_due_fifo.read_ptr_q));
      due_entry_stream[i] = dut.u_due_fifo.mem_q[i];
    end
    for (int k = 0; k < Slots; k++) begin
      head_word_valid[k] = dut.u_head_ram.mem_q[k][SW];
      head_word[k] = dut.u_head_ram.mem_q[k][SW-1:0];
    end
    for (int s = 0; s < Streams; s++) begin
      next_word_valid[s] = dut.u_next_ram.mem_q[s][SW];
      next_word[s] = dut.u_next_ram.mem_q[s][SW-1:0];
    end
    head_read_valid = dut.u_head_ram.read_q[SW];
    head_read = dut.u_head_ram.read_q[SW-1:0];
    next_read_valid = dut.u_next_ram.read_q[SW];
    next_read = dut.u_next_ram.read_q[SW-1:0];
  end

  // Record of the inputs: a stream is on the wheel from its accepted insertion to its due
  // handshake. A flush drops every stream but the due stream shown in that cycle. The context
  // inserts only a stream that is off the wheel.
  logic [Streams-1:0] on_wheel_q;
  logic insert;
  logic hand_out;
  logic keep_shown;

  assign insert = ins_valid_i && ins_ready && !flush_i;
  assign hand_out = due_valid && due_ready_i;
  assign keep_shown = dut.due_shown_q && !due_ready_i;

  always_comb begin
    if (rst_ni && started && ins_valid_i && !flush_i) assume (!on_wheel_q[ins_stream_i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_wheel_q <= '0;
    end else if (flush_i) begin
      on_wheel_q <= '0;
      if (keep_shown) on_wheel_q[due_stream] <= 1'b1;
    end else begin
      if (hand_out) on_wheel_q[due_stream] <= 1'b0;
      if (insert) on_wheel_q[ins_stream_i] <= 1'b1;
    end
  end

  // Ghost place of each stream, moved by the unit's steps: a list holds its streams at places
  // counted from its head. An insertion goes to the head of its slot, the walk takes a whole
  // slot into the next list, and the current list gives up its head at each emit.
  loc_e loc_q[Streams];
  logic [WHEEL_AW-1:0] slot_q[Streams];
  logic [SW-1:0] place_q[Streams];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Streams; s++) begin
        loc_q[s] <= LOC_OFF;
        slot_q[s] <= '0;
        place_q[s] <= '0;
      end
    end else if (flush_i) begin
      for (int s = 0; s < Streams; s++) begin
        loc_q[s] <= LOC_OFF;
        place_q[s] <= '0;
      end
      if (keep_shown) loc_q[due_stream] <= LOC_DUE;
    end else begin
      for (int s = 0; s < Streams; s++) begin
        if (hand_out && due_stream == SW'(s)) begin
          loc_q[s] <= LOC_OFF;
        end
        if (insert && ins_stream_i == SW'(s)) begin
          loc_q[s] <= LOC_QUEUE;
        end
        if (dut.ins_start) begin
          if (loc_q[s] == LOC_LIST && slot_q[s] == dut.ins_slot) begin
            place_q[s] <= place_q[s] + 1'b1;
          end
          if (dut.ins_head.stream == SW'(s)) begin
            loc_q[s] <= LOC_LIST;
            slot_q[s] <= dut.ins_slot;
            place_q[s] <= '0;
          end
        end
        if (dut.walk_read && loc_q[s] == LOC_LIST && slot_q[s] == dut.walk_slot_q) begin
          loc_q[s] <= LOC_WALK_NEXT;
        end
        if (dut.take_head && loc_q[s] == LOC_WALK_NEXT) begin
          loc_q[s] <= LOC_WALK_CUR;
        end
        if (dut.emit && (loc_q[s] == LOC_WALK_CUR || dut.take_head && loc_q[s] == LOC_WALK_NEXT)) begin
          if (place_q[s] == '0) begin
            loc_q[s] <= LOC_DUE;
          end else begin
            place_q[s] <= place_q[s] - 1'b1;
          end
        end
      end
    end
  end

  // the link of each stream as the walk will read it, with the writes still on their way
  logic [Streams-1:0] link_valid;
  logic [Streams-1:0][SW-1:0] link;
  logic [Slots-1:0][SW-1:0] head;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      if (dut.link_wr_q && dut.link_wr_stream_q == SW'(s)) begin
        link_valid[s] = dut.link_wr_data_q.valid;
        link[s] = dut.link_wr_data_q.stream;
      end else if (dut.ins_rd_q && dut.head_wr_stream_q == SW'(s)) begin
        link_valid[s] = head_read_valid;
        link[s] = head_read;
      end else begin
        link_valid[s] = next_word_valid[s];
        link[s] = next_word[s];
      end
    end
    for (int k = 0; k < Slots; k++) begin
      head[k] = dut.head_wr_q && dut.head_wr_slot_q == WHEEL_AW'(k) ? dut.head_wr_stream_q :
                head_word[k];
    end
  end

  // list lengths and members
  logic [Slots-1:0][SW:0] slot_length;
  logic [SW:0] next_length;
  logic [SW:0] cur_length;
  logic [SW:0] length[Streams];
  logic [4:0] queue_count[Streams];
  logic [4:0] due_count[Streams];
  logic next_front_valid;
  logic [SW-1:0] next_front;
  logic cur_front_valid;
  logic [SW-1:0] cur_front;

  always_comb begin
    slot_length = '0;
    next_length = '0;
    cur_length = '0;
    for (int s = 0; s < Streams; s++) begin
      if (loc_q[s] == LOC_LIST) slot_length[slot_q[s]] += 1'b1;
      if (loc_q[s] == LOC_WALK_NEXT) next_length += 1'b1;
      if (loc_q[s] == LOC_WALK_CUR) cur_length += 1'b1;
    end
    for (int s = 0; s < Streams; s++) begin
      length[s] = loc_q[s] == LOC_LIST ? slot_length[slot_q[s]] :
                  loc_q[s] == LOC_WALK_NEXT ? next_length : cur_length;
      queue_count[s] = '0;
      due_count[s] = '0;
      if (dut.ins_queued && !dut.ins_head_stale_q && dut.ins_head.stream == SW'(s)) begin
        queue_count[s] += 1'b1;
      end
      for (int i = 0; i < InsDepth; i++) begin
        if (ins_live[i] && !ins_old[i] && ins_entry_stream[i] == SW'(s)) begin
          queue_count[s] += 1'b1;
        end
      end
      for (int i = 0; i < DueDepth; i++) begin
        if (due_live[i] && !due_old[i] && due_entry_stream[i] == SW'(s)) begin
          due_count[s] += 1'b1;
        end
      end
    end
    next_front_valid = dut.walk_rd_q || dut.head_buf_valid_q;
    next_front = dut.walk_rd_q ? head_read : dut.head_buf_q;
    cur_front_valid = dut.held || dut.next_rd_q && next_read_valid;
    cur_front = dut.held ? dut.cur_q : next_read;
  end

  always_comb begin
    if (rst_ni && started) begin
      for (int s = 0; s < Streams; s++) begin
        // a stream in flight is on the wheel, in exactly one place
        assert (on_wheel_q[s] == (loc_q[s] != LOC_OFF));
        assert (loc_q[s] <= LOC_DUE);
        assert (queue_count[s] == 5'(loc_q[s] == LOC_QUEUE));
        assert (due_count[s] == 5'(loc_q[s] == LOC_DUE));

        // each list is a chain from its head through distinct places
        if (loc_q[s] == LOC_LIST || loc_q[s] == LOC_WALK_NEXT || loc_q[s] == LOC_WALK_CUR) begin
          assert ((SW + 1)'(place_q[s]) < length[s]);
          if ((SW + 1)'(place_q[s]) + 1'b1 < length[s]) begin
            assert (link_valid[s]);
            assert (loc_q[link[s]] == loc_q[s] && place_q[link[s]] == place_q[s] + 1'b1);
            if (loc_q[s] == LOC_LIST) assert (slot_q[link[s]] == slot_q[s]);
          end else begin
            assert (!link_valid[s]);
          end
        end
        for (int t = s + 1; t < Streams; t++) begin
          if (loc_q[s] == loc_q[t] && place_q[s] == place_q[t]) begin
            assert (!(loc_q[s] == LOC_LIST && slot_q[s] == slot_q[t]));
            assert (loc_q[s] != LOC_WALK_NEXT && loc_q[s] != LOC_WALK_CUR);
          end
        end
      end

      // nothing is lost from a slot: a slot with streams is marked and its head leads the chain
      for (int k = 0; k < Slots; k++) begin
        assert (dut.head_valid_q[k] == (slot_length[k] != '0));
        if (dut.head_valid_q[k]) begin
          assert (loc_q[head[k]] == LOC_LIST && slot_q[head[k]] == WHEEL_AW'(k) &&
                  place_q[head[k]] == '0);
          if (!(dut.head_wr_q && dut.head_wr_slot_q == WHEEL_AW'(k))) assert (head_word_valid[k]);
        end
      end

      // the walk holds the next slot's list and the rest of the current one
      assert (next_front_valid == (next_length != '0));
      if (next_front_valid) begin
        assert (loc_q[next_front] == LOC_WALK_NEXT && place_q[next_front] == '0);
      end
      assert (cur_front_valid == (cur_length != '0));
      if (cur_front_valid) begin
        assert (loc_q[cur_front] == LOC_WALK_CUR && place_q[cur_front] == '0);
      end

      // handed out only while on the wheel
      if (hand_out) assert (on_wheel_q[due_stream]);
      if (dut.emit) assert (dut.cur_valid);
    end
  end

  // pipeline state that the lists rely on, for induction
  always_comb begin
    if (rst_ni && started) begin
      assert (32'(dut.u_ins_fifo.count_q) <= InsDepth);
      assert (3'(dut.u_ins_fifo.write_ptr_q - dut.u_ins_fifo.read_ptr_q) ==
              3'(dut.u_ins_fifo.count_q));
      assert (32'(dut.u_due_fifo.count_q) <= DueDepth);
      assert (2'(dut.u_due_fifo.write_ptr_q - dut.u_due_fifo.read_ptr_q) ==
              2'(dut.u_due_fifo.count_q));
      assert (dut.head_wr_q == dut.ins_rd_q);
      assert (!(dut.ins_rd_q && dut.link_wr_q));
      assert (!(dut.walk_rd_q && dut.head_buf_valid_q));
      assert (!(dut.walk_rd_q && dut.ins_rd_q));
      assert (!(dut.next_rd_q && dut.cur_valid_q));
      if (dut.walk_rd_q) assert (head_read_valid);
      if (dut.ins_rd_q) assert (dut.head_valid_q[dut.head_wr_slot_q]);
      if (dut.due_shown_q) assert (dut.u_due_fifo.count_q != '0);
      if (dut.link_wr_q) assert (loc_q[dut.link_wr_stream_q] != LOC_OFF);
      assert (dut.ins_drop_q <= dut.u_ins_fifo.count_q);
      if (dut.ins_drop_q != '0) assert (dut.ins_queued && dut.ins_head_stale_q);
      assert (32'(dut.due_drop_q) + 32'(dut.due_shown_q) <= 32'(dut.u_due_fifo.count_q));
    end
  end

  // the cases the proof must reach
  always_comb begin
    if (rst_ni && started) begin
      cover (dut.ins_read && dut.ins_late);
      cover (dut.ins_read && !dut.ins_late && dut.head_valid_q[dut.ins_head.slot]);
      cover (dut.emit && dut.from_next);
      cover (dut.walk_read && cur_front_valid);
      cover (hand_out && dut.due_shown_q && dut.due_drop_q != '0);
      cover (flush_i && dut.ins_stale && dut.due_drop_q != '0);
      cover (slot_length[dut.walk_slot_q] == 3'd3 && dut.walk_read);
      cover (flush_i && on_wheel_q[0] && on_wheel_q[1]);
    end
  end

endmodule
