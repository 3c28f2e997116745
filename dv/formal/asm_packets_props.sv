module asm_packets_props
  import thr_pkg::*;
  import thr_asm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // copies and the send side, free within their rules
    input logic            [         1:0] in_valid_i,
    input logic            [         1:0] in_marker_i,
    input logic            [STREAM_W-1:0] in_stream_a_i,
    input logic            [STREAM_W-1:0] in_stream_b_i,
    input logic            [  TICK_W-1:0] marker_tick_i,
    input logic                           slot_valid_i,
    input logic            [  SLOT_W-1:0] slot_id_i,
    input thr_close_gate_t                close_gate_i,
    input logic                           win_open_i,
    input logic                           row_wr_ready_i,
    input logic                           desc_wr_ready_i,
    input logic                           close_ready_i
);

  localparam int unsigned Streams = 1 << STREAM_W;

  // copies of a stream are numbered, enough bits for every copy of a bounded run
  localparam int unsigned SeqW = 7;

  logic [1:0] in_ready;
  thr_copy_t [1:0] in_copy;
  logic slot_take;
  logic [STREAM_W-1:0] win_stream;
  logic win_keep;
  logic row_wr_valid;
  thr_row_wr_t row_wr;
  logic desc_wr_valid;
  thr_desc_wr_t desc_wr;
  logic close_valid;
  thr_close_t close;
  logic pkt_closed;

  thr_assembler dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          ('0),
      .in_valid_i     (in_valid_i),
      .in_ready_o     (in_ready),
      .in_copy_i      (in_copy),
      .slot_valid_i   (slot_valid_i),
      .slot_id_i      (slot_id_i),
      .slot_take_o    (slot_take),
      .close_gate_i   (close_gate_i),
      .win_stream_o   (win_stream),
      .win_keep_o     (win_keep),
      .win_open_i     (win_open_i),
      .row_wr_valid_o (row_wr_valid),
      .row_wr_ready_i (row_wr_ready_i),
      .row_wr_o       (row_wr),
      .desc_wr_valid_o(desc_wr_valid),
      .desc_wr_ready_i(desc_wr_ready_i),
      .desc_wr_o      (desc_wr),
      .close_valid_o  (close_valid),
      .close_ready_i  (close_ready_i),
      .close_o        (close),
      .pkt_closed_o   (pkt_closed)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // Copies arrive in tick order with a marker after the copies of each tick, as the ingress
  // queue and the multicast unit send them. Each copy carries its number within its stream in
  // the neuron field and its stream in the payload field, and flag bit 0 marks it as an event.
  logic [TICK_W-1:0] in_tick_q;
  logic [Streams-1:0][SeqW-1:0] in_seq_q;
  logic [1:0] accept;
  logic [TICK_W-1:0] tick_b;
  logic [SeqW-1:0] seq_a;
  logic [SeqW-1:0] seq_b;

  assign accept = in_ready;
  assign tick_b = (in_valid_i[0] && in_marker_i[0]) ? marker_tick_i : in_tick_q;
  assign seq_a = in_seq_q[in_stream_a_i];
  assign seq_b = in_seq_q[in_stream_b_i] + SeqW'(in_valid_i[0] && !in_marker_i[0] &&
                                                  in_stream_a_i == in_stream_b_i);

  function automatic thr_copy_t copy_of(logic marker, logic [STREAM_W-1:0] stream,
                                        logic [TICK_W-1:0] tick, logic [SeqW-1:0] seq,
                                        logic [TICK_W-1:0] ended);
    thr_copy_t copy;
    copy = '0;
    copy.marker = marker;
    if (marker) begin
      copy.emit_tick = ended;
    end else begin
      copy.stream = stream;
      copy.emit_tick = tick;
      copy.ev.neuron = 14'(seq);
      copy.ev.payload = 8'(stream);
      copy.ev.flags = 15'd1;
    end
    return copy;
  endfunction

  assign in_copy[0] = copy_of(in_marker_i[0], in_stream_a_i, in_tick_q, seq_a, in_tick_q);
  assign in_copy[1] = copy_of(in_marker_i[1], in_stream_b_i, tick_b, seq_b, tick_b);

  // a marker ends the current tick, and the copies after it belong to a later one
  always_comb begin
    assume (in_stream_a_i < STREAM_W'(2) && in_stream_b_i < STREAM_W'(2));
    assume (!in_valid_i[1] || in_valid_i[0]);
    assume (!(in_valid_i[0] && in_marker_i[0] && in_valid_i[1] && in_marker_i[1]));
    if ((in_valid_i[0] && in_marker_i[0]) || (in_valid_i[1] && in_marker_i[1])) begin
      assume (marker_tick_i == in_tick_q + 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tick_q <= '0;
      in_seq_q  <= '0;
    end else begin
      if ((accept[0] && in_marker_i[0]) || (accept[1] && in_marker_i[1])) begin
        in_tick_q <= marker_tick_i;
      end
      for (int s = 0; s < Streams; s++) begin
        in_seq_q[s] <= in_seq_q[s] +
            SeqW'(accept[0] && !in_marker_i[0] && in_stream_a_i == STREAM_W'(s)) +
            SeqW'(accept[1] && !in_marker_i[1] && in_stream_b_i == STREAM_W'(s));
      end
    end
  end

  // The send side offers a slot that no packet holds, and takes a slot back only after the
  // packet's close has left.
  logic [NUM_SLOTS-1:0] slot_held_q;
  logic [NUM_SLOTS-1:0][STREAM_W-1:0] slot_stream_q;
  logic [NUM_SLOTS-1:0][SeqW-1:0] slot_first_q;
  logic [NUM_SLOTS-1:0][TICK_W-1:0] slot_tick_q;

  always_comb begin
    if (slot_valid_i) assume (!slot_held_q[slot_id_i]);
  end

  // the decide stage's lanes, as the unit's own bookkeeping reads them
  thr_copy_t [1:0] head;
  logic [1:0] append;
  logic open_a;
  logic open_b;
  logic [ENTRY_W-1:0] free_index;
  logic released;
  logic [ENTRY_W-1:0] released_entry;
  logic [NEVENTS_W-1:0] released_count;
  logic [OPEN_ASM-1:0] open;
  logic [OPEN_ASM-1:0] closing;
  logic [OPEN_ASM-1:0][STREAM_W-1:0] stream;
  logic [OPEN_ASM-1:0][NEVENTS_W-1:0] count;
  logic [OPEN_ASM-1:0][TICK_W-1:0] tick;
  logic [OPEN_ASM-1:0][SLOT_W-1:0] slot;
  logic marker_taken;

  assign head = dut.head;
  assign append = dut.append;
  assign open_a = dut.open_a;
  assign open_b = dut.open_b;
  assign free_index = dut.free_index;
  assign released = dut.released;
  assign released_entry = dut.released_entry;
  assign released_count = dut.released_count;
  assign open = dut.open;
  assign closing = dut.closing;
  assign stream = dut.stream;
  assign count = dut.count;
  assign tick = dut.tick;
  assign slot = dut.slot;
  assign marker_taken = dut.consumed[0] && head[0].marker;

  // copies taken and closed per stream, and the first copy and tick epoch of each entry
  logic [Streams-1:0][SeqW-1:0] taken_q;
  logic [Streams-1:0][SeqW-1:0] closed_q;
  logic [OPEN_ASM-1:0][SeqW-1:0] entry_first_q;
  logic [OPEN_ASM-1:0][SeqW-1:0] entry_epoch_q;
  logic [SeqW-1:0] epoch_q;
  logic [SeqW-1:0] appended_q;
  logic [SeqW-1:0] released_events_q;
  logic [STREAM_W-1:0] open_stream;
  logic [SeqW-1:0] held;

  assign open_stream = open_a ? head[0].stream : head[1].stream;

  always_comb begin
    held = '0;
    for (int e = 0; e < OPEN_ASM; e++) begin
      if (open[e] || closing[e]) held += SeqW'(count[e]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      closed_q <= '0;
      entry_first_q <= '0;
      entry_epoch_q <= '0;
      epoch_q <= '0;
      appended_q <= '0;
      released_events_q <= '0;
      slot_held_q <= '0;
    end else begin
      if (slot_take) begin
        entry_first_q[free_index] <= taken_q[open_stream];
        entry_epoch_q[free_index] <= epoch_q;
        slot_held_q[slot_id_i] <= 1'b1;
        slot_stream_q[slot_id_i] <= open_stream;
        slot_first_q[slot_id_i] <= taken_q[open_stream];
        slot_tick_q[slot_id_i] <= open_a ? head[0].emit_tick : head[1].emit_tick;
      end
      if (close_valid && close_ready_i && !close.marker) begin
        slot_held_q[close.slot] <= 1'b0;
      end
      for (int s = 0; s < Streams; s++) begin
        taken_q[s] <= taken_q[s] + SeqW'(append[0] && head[0].stream == STREAM_W'(s)) +
            SeqW'(append[1] && head[1].stream == STREAM_W'(s));
      end
      if (released) begin
        closed_q[stream[released_entry]] <= closed_q[stream[released_entry]] +
            SeqW'(released_count);
        released_events_q <= released_events_q + SeqW'(released_count);
      end
      appended_q <= appended_q + SeqW'(append[0]) + SeqW'(append[1]);
      epoch_q <= epoch_q + SeqW'(marker_taken);
    end
  end

  // an open can take a slot only when one is offered
  always_comb begin
    if (rst_ni && started) begin
      if (slot_take) assert (slot_valid_i && !slot_held_q[slot_id_i]);
    end
  end

  always_comb begin
    if (rst_ni && started) begin
      // every copy taken is held by one entry or in a released packet
      assert (appended_q == released_events_q + held);

      // a copy is appended in its stream's order, to an entry of its own stream and tick epoch
      for (int lane = 0; lane < 2; lane++) begin
        if (append[lane]) begin
          assert (head[lane].ev.neuron[SeqW-1:0] == taken_q[head[lane].stream] +
                  SeqW'(lane == 1 && append[0] && head[0].stream == head[1].stream));
          assert (!head[lane].marker);
        end
      end
      if (append[0] && !open_a) begin
        assert (head[0].emit_tick == tick[entry_index(dut.append_entry[0])]);
        assert (stream[entry_index(dut.append_entry[0])] == head[0].stream);
        assert (entry_epoch_q[entry_index(dut.append_entry[0])] == epoch_q);
      end
      if (append[1] && !open_b && !open_a) begin
        assert (head[1].emit_tick == tick[entry_index(dut.append_entry[1])]);
        assert (stream[entry_index(dut.append_entry[1])] == head[1].stream);
        assert (entry_epoch_q[entry_index(dut.append_entry[1])] == epoch_q);
      end

      // packets leave their entries in stream order, and a marker finds every entry closed
      if (released) begin
        assert (entry_first_q[released_entry] == closed_q[stream[released_entry]]);
      end
      if (marker_taken) assert (open == '0);

`ifdef CHECK_WRITES
      // each row holds the next copies of its packet, zero after the last
      if (row_wr_valid) begin
        for (int pos = 0; pos < 4; pos++) begin
          thr_event_t item;
          thr_event_t prior;
          item = row_wr.data[pos*EVENT_W+:EVENT_W];
          prior = pos == 0 ? '0 : row_wr.data[(pos-1)*EVENT_W+:EVENT_W];
          assert (slot_held_q[row_wr.slot]);
          if (item.flags[0]) begin
            assert (item.neuron[SeqW-1:0] == slot_first_q[row_wr.slot] +
                    SeqW'(4 * 32'(row_wr.row) + pos));
            assert (item.payload == 8'(slot_stream_q[row_wr.slot]));
            if (pos != 0) assert (prior.flags[0]);
          end else begin
            assert (item == '0);
          end
        end
      end

      // the descriptor and the close name the packet's tick and stream, the rows and the
      // descriptor in the bounded run only
      if (desc_wr_valid) begin
        assert (slot_held_q[desc_wr.slot]);
        assert (desc_wr.desc.emit_tick == slot_tick_q[desc_wr.slot]);
        assert (desc_wr.desc.nevents != '0 && 32'(desc_wr.desc.nevents) <= MAX_EVENTS);
      end
`endif
      if (close_valid && !close.marker) begin
        assert (slot_held_q[close.slot]);
        assert (close.stream == slot_stream_q[close.slot]);
        assert (close.tick == slot_tick_q[close.slot]);
      end
    end
  end

  // For the induction step: the window's copies, the entries and the close queue in order.
  // Queue items are listed from the head of the close queue and then the two items of the
  // store's push register, which enter the queue next.
  localparam int unsigned BankDepth = CLOSE_BANK_DEPTH;
  localparam int unsigned QueueItems = 2 * BankDepth + 2;

  logic [QueueItems-1:0] item_valid;
  logic [QueueItems-1:0] item_marker;
  logic [QueueItems-1:0][ENTRY_W-1:0] item_entry;
  logic [OPEN_ASM-1:0][$clog2(QueueItems)-1:0] entry_place;
  logic [OPEN_ASM-1:0][2:0] entry_items;
  logic [1:0] bank_count[2];
  logic [1:0] bank_read[2];
  logic [1:0] bank_write[2];
  logic [1:0][BankDepth-1:0][TICK_W:0] bank_mem;
  logic [3:0] queued;
  logic [Streams-1:0][SeqW-1:0] live_events;
  logic [Streams-1:0][SeqW-1:0] window_copies;
  logic [1:0] window_count;
  logic [TICK_W-1:0] decide_tick;

  localparam int unsigned DoneDepth = 8;
  localparam int unsigned TagW = TAG_W;

  logic [DoneDepth-1:0] done_live;
  thr_close_t [DoneDepth-1:0] done_close;
  logic [NUM_SLOTS-1:0][3:0] slot_users;

  always_comb begin
    slot_users = '0;
    for (int e = 0; e < OPEN_ASM; e++) begin
      if (open[e] || closing[e]) slot_users[slot[e]] += 4'd1;
    end
    if (dut.u_close.c2_valid_q && !dut.u_close.c2_marker_q) begin
      slot_users[dut.u_close.c2_slot_q] += 4'd1;
    end
    for (int i = 0; i < DoneDepth; i++) begin
      done_live[i] = 32'(3'(i - 32'(dut.u_close.u_done_queue.read_ptr_q))) <
                     32'(dut.u_close.u_done_queue.count_q);
      done_close[i] = dut.u_close.u_done_queue.mem_q[i][2*TagW+:$bits(thr_close_t)];
      if (done_live[i] && !done_close[i].marker) slot_users[done_close[i].slot] += 4'd1;
    end
  end

  always_comb begin
    bank_count[0] = dut.u_close.u_close_queue.g_bank[0].u_bank.count_q;
    bank_count[1] = dut.u_close.u_close_queue.g_bank[1].u_bank.count_q;
    bank_read[0] = dut.u_close.u_close_queue.g_bank[0].u_bank.read_ptr_q;
    bank_read[1] = dut.u_close.u_close_queue.g_bank[1].u_bank.read_ptr_q;
    bank_write[0] = dut.u_close.u_close_queue.g_bank[0].u_bank.write_ptr_q;
    bank_write[1] = dut.u_close.u_close_queue.g_bank[1].u_bank.write_ptr_q;
    for (int i = 0; i < BankDepth; i++) begin
      bank_mem[0][i] = dut.u_close.u_close_queue.g_bank[0].u_bank.mem_q[i];
      bank_mem[1][i] = dut.u_close.u_close_queue.g_bank[1].u_bank.mem_q[i];
    end
    queued = 4'(bank_count[0]) + 4'(bank_count[1]);
    item_valid = '0;
    item_marker = '0;
    item_entry = '0;
    for (int k = 0; k < 2 * BankDepth; k++) begin
      int bank;
      int index;
      bank = int'(dut.u_close.u_close_queue.read_bank_q) ^ (k % 2);
      index = (int'(bank_read[bank]) + k / 2) % BankDepth;
      if (k < int'(queued)) begin
        item_valid[k] = 1'b1;
        item_marker[k] = bank_mem[bank][index][TICK_W];
        item_entry[k] = bank_mem[bank][index][ENTRY_W-1:0];
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      int k;
      k = int'(queued) + lane;
      if (dut.u_store.y_push_valid_q[lane]) begin
        item_valid[k] = 1'b1;
        item_marker[k] = dut.u_store.y_push_item_q[lane].marker;
        item_entry[k] = dut.u_store.y_push_item_q[lane].value[ENTRY_W-1:0];
      end
    end
    entry_place = '0;
    entry_items = '0;
    for (int k = 0; k < QueueItems; k++) begin
      if (item_valid[k] && !item_marker[k]) begin
        entry_items[item_entry[k]] += 3'd1;
        entry_place[item_entry[k]] = k[$clog2(QueueItems)-1:0];
      end
    end
    live_events = '0;
    for (int e = 0; e < OPEN_ASM; e++) begin
      if (open[e] || closing[e]) live_events[stream[e]] += SeqW'(count[e]);
    end
    window_count = dut.u_window.count_q;
    window_copies = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (32'(lane) < 32'(window_count) && !head[lane].marker) begin
        window_copies[head[lane].stream] += SeqW'(1);
      end
    end
    decide_tick = window_count == '0 ? in_tick_q :
                  head[0].marker ? head[0].emit_tick : head[0].emit_tick;
  end

  always_comb begin
    if (rst_ni && started) begin
      // close queue banks
      for (int b = 0; b < 2; b++) begin
        assert (32'(bank_count[b]) <= BankDepth && 32'(bank_read[b]) < BankDepth);
        assert (32'(bank_write[b]) == (32'(bank_read[b]) + 32'(bank_count[b])) % BankDepth);
      end
      assert (dut.u_close.u_close_queue.write_bank_q ==
              (dut.u_close.u_close_queue.read_bank_q ^ queued[0]));
      assert (32'(bank_count[dut.u_close.u_close_queue.read_bank_q]) ==
              32'(bank_count[!dut.u_close.u_close_queue.read_bank_q]) + 32'(queued[0]));
      if (dut.u_store.y_push_valid_q[1]) assert (dut.u_store.y_push_valid_q[0]);

      // each closing entry is queued once, nothing else is queued but markers
      for (int k = 0; k < QueueItems; k++) begin
        if (item_valid[k] && !item_marker[k]) begin
          assert (32'(item_entry[k]) < OPEN_ASM && closing[item_entry[k]]);
        end
      end
      for (int e = 0; e < OPEN_ASM; e++) begin
        assert (entry_items[e] == 3'(closing[e]));
        assert (!(open[e] && closing[e]));
        if (open[e] || closing[e]) begin
          assert (count[e] != '0 && 32'(count[e]) <= MAX_EVENTS);
          assert (32'(stream[e]) < 2);
          assert (slot_held_q[slot[e]] && slot_stream_q[slot[e]] == stream[e]);
          assert (slot_tick_q[slot[e]] == tick[e] && slot_first_q[slot[e]] == entry_first_q[e]);
        end
        if (open[e]) begin
          assert (32'(count[e]) < MAX_EVENTS);
          assert (entry_first_q[e] + SeqW'(count[e]) == taken_q[stream[e]]);
          assert (entry_epoch_q[e] == epoch_q);
          assert (tick[e] == decide_tick);
        end
        for (int f = 0; f < OPEN_ASM; f++) begin
          if (e != f && (open[e] || closing[e]) && (open[f] || closing[f])) begin
            assert (slot[e] != slot[f]);
            if (stream[e] == stream[f]) begin
              assert (!(open[e] && open[f]));
              // the older packet of a stream is queued first and ends where the next begins
              if (closing[e] && (open[f] || entry_place[e] < entry_place[f])) begin
                assert (entry_first_q[f] == entry_first_q[e] + SeqW'(count[e]));
              end
            end
          end
        end
        if (closing[e]) begin
          logic oldest;
          oldest = 1'b1;
          for (int f = 0; f < OPEN_ASM; f++) begin
            if (f != e && closing[f] && stream[f] == stream[e] &&
                entry_place[f] < entry_place[e]) begin
              oldest = 1'b0;
            end
          end
          if (oldest) assert (entry_first_q[e] == closed_q[stream[e]]);
        end
      end
      // the candidates of the pick stage
      assert ((dut.age_pick & (dut.age_pick - 1'b1)) == '0 && (dut.sweep_pick & (dut.sweep_pick - 1'b1)) == '0);
      assert ((dut.free_pick & (dut.free_pick - 1'b1)) == '0);
      assert ((dut.age_pick & ~open) == '0 && (dut.sweep_pick & ~open) == '0);
      assert ((dut.free_pick & (open | closing)) == '0);

      for (int search = 0; search < 2; search++) begin
        logic [OPEN_ASM-1:0] set;
        logic [OPEN_ASM-1:0] first;
        logic [OPEN_ASM-1:0] second;
        set = search == 0 ? ~open & ~closing : open;
        first = search == 0 ? dut.u_pick.g_search[0].first_q : dut.u_pick.g_search[1].first_q;
        second = search == 0 ? dut.u_pick.g_search[0].second_q : dut.u_pick.g_search[1].second_q;
        assert ((first & (first - 1'b1)) == '0 && (second & (second - 1'b1)) == '0);
        assert ((first & second) == '0);
        if (first != '0) assert (entry_index(first) == (search == 0 ?
            dut.u_pick.g_search[0].first_index_q : dut.u_pick.g_search[1].first_index_q));
        if (second != '0) assert (entry_index(second) == (search == 0 ?
            dut.u_pick.g_search[0].second_index_q : dut.u_pick.g_search[1].second_index_q));
        if (search == 0) begin
          if ((first & ~set) != '0) assert (dut.u_pick.g_search[0].first_taken_q);
          if ((second & ~set) != '0) assert (dut.u_pick.g_search[0].second_taken_q);
        end
      end
      assert ((dut.u_pick.age_cand_q & (dut.u_pick.age_cand_q - 1'b1)) == '0);
      if (dut.u_pick.age_cand_q != '0) begin
        assert (entry_index(dut.u_pick.age_cand_q) == dut.u_pick.age_cand_index_q);
      end
      assert ((dut.oldest & (dut.oldest - 1'b1)) == '0);

      // A slot is held by exactly one live entry, the second close stage or a close waiting in
      // the done queue.
      for (int x = 0; x < NUM_SLOTS; x++) begin
        assert (slot_users[x] == 4'(slot_held_q[x]));
      end
      for (int i = 0; i < DoneDepth; i++) begin
        if (done_live[i] && !done_close[i].marker) begin
          assert (done_close[i].stream == slot_stream_q[done_close[i].slot]);
          assert (done_close[i].tick == slot_tick_q[done_close[i].slot]);
        end
      end
      if (dut.u_close.c2_valid_q && !dut.u_close.c2_marker_q) begin
        assert (dut.u_close.c2_stream_q == slot_stream_q[dut.u_close.c2_slot_q]);
        assert (dut.u_close.c2_tick_q == slot_tick_q[dut.u_close.c2_slot_q]);
      end
      assert (32'(dut.u_close.u_done_queue.count_q) <= DoneDepth);
      assert (3'(dut.u_close.u_done_queue.write_ptr_q - dut.u_close.u_done_queue.read_ptr_q) ==
              3'(dut.u_close.u_done_queue.count_q));

      for (int s = 0; s < Streams; s++) begin
        assert (taken_q[s] == closed_q[s] + live_events[s]);
        assert (in_seq_q[s] == taken_q[s] + window_copies[s]);
        if (s >= 2) assert (taken_q[s] == '0 && in_seq_q[s] == '0);
      end

      // the window's copies, in stream order and in tick order
      assert (window_count <= 2'd2);
      for (int lane = 0; lane < 2; lane++) begin
        if (32'(lane) < 32'(window_count) && !head[lane].marker) begin
          assert (32'(head[lane].stream) < 2);
          assert (head[lane].ev.payload == 8'(head[lane].stream) && head[lane].ev.flags == 15'd1);
          assert (head[lane].ev.neuron[SeqW-1:0] == taken_q[head[lane].stream] +
                  SeqW'(lane == 1 && !head[0].marker && head[0].stream == head[1].stream));
        end
      end
      if (window_count == 2'd2) begin
        if (!head[1].marker) assert (head[1].emit_tick == in_tick_q);
        if (!head[0].marker && !head[1].marker) assert (head[0].emit_tick == in_tick_q);
        if (!head[0].marker && head[1].marker) assert (head[1].emit_tick == head[0].emit_tick);
        if (head[0].marker && !head[1].marker) assert (head[0].emit_tick + 1'b1 == in_tick_q);
        if (head[1].marker) assert (head[1].emit_tick + 1'b1 == in_tick_q);
        if (head[0].marker && head[1].marker) begin
          assert (head[0].emit_tick + 1'b1 == head[1].emit_tick);
        end
      end
      if (window_count == 2'd1 && !head[0].marker) assert (head[0].emit_tick == in_tick_q);
      if (window_count == 2'd1 && head[0].marker) assert (head[0].emit_tick + 1'b1 == in_tick_q);
    end
  end

  // the cases the bound must reach
  always_comb begin
    if (rst_ni && started) begin
      cover (released && released_count == NEVENTS_W'(MAX_EVENTS));
      cover (close_valid && close_ready_i && close.marker);
      cover (dut.age_close);
      cover (dut.sweep_close);
      cover (append == 2'b11 && head[0].stream == head[1].stream);
      cover (open == 2'b11 && stream[0] != stream[1] && marker_taken == 1'b0 && head[0].marker);
      cover (row_wr_valid && row_wr_ready_i && row_wr.row == 2'd1);
      cover (desc_wr_valid && desc_wr_ready_i && 32'(desc_wr.desc.nevents) == MAX_EVENTS);
      cover (released && window_count != '0 && !head[0].marker &&
             head[0].emit_tick != tick[released_entry]);
    end
  end

endmodule
