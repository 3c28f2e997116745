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
    assume (!in_valid_i[1] || in_valid_i[0]);
    assume (!(in_valid_i[0] && in_marker_i[0] && in_valid_i[1] && in_marker_i[1]));
    if ((in_valid_i[0] && in_marker_i[0]) || (in_valid_i[1] && in_marker_i[1])) begin
      assume (marker_tick_i != in_tick_q);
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

      // the descriptor and the close name the packet's tick and stream
      if (desc_wr_valid) begin
        assert (slot_held_q[desc_wr.slot]);
        assert (desc_wr.desc.emit_tick == slot_tick_q[desc_wr.slot]);
        assert (desc_wr.desc.nevents != '0 && 32'(desc_wr.desc.nevents) <= MAX_EVENTS);
      end
      if (close_valid && !close.marker) begin
        assert (slot_held_q[close.slot]);
        assert (close.stream == slot_stream_q[close.slot]);
        assert (close.tick == slot_tick_q[close.slot]);
      end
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
    end
  end

endmodule
