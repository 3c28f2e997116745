`include "thr_assert.svh"

module thr_assembler
  import thr_pkg::*;
  import thr_asm_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // no setting applies to the assembler
    input thr_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic      [1:0] in_valid_i,
    output logic      [1:0] in_ready_o,
    input  thr_copy_t [1:0] in_copy_i,

    // slot free list
    input  logic              slot_valid_i,
    input  logic [SLOT_W-1:0] slot_id_i,
    output logic              slot_take_o,

    // age-close gate and window query
    input  thr_close_gate_t                close_gate_i,
    output logic            [STREAM_W-1:0] win_stream_o,
    output logic                           win_keep_o,
    input  logic                           win_open_i,

    // retransmit buffer writes
    output logic         row_wr_valid_o,
    input  logic         row_wr_ready_i,
    output thr_row_wr_t  row_wr_o,
    output logic         desc_wr_valid_o,
    input  logic         desc_wr_ready_i,
    output thr_desc_wr_t desc_wr_o,

    // close queue to the send contexts
    output logic       close_valid_o,
    input  logic       close_ready_i,
    output thr_close_t close_o,
    output logic [1:0] close_new_o,

    output logic pkt_closed_o
);

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // open assemblers
  logic            [     OPEN_ASM-1:0]                open;
  logic            [     OPEN_ASM-1:0]                closing;
  logic            [     OPEN_ASM-1:0][ STREAM_W-1:0] stream;
  logic            [     OPEN_ASM-1:0][   SLOT_W-1:0] slot;
  logic            [     OPEN_ASM-1:0][NEVENTS_W-1:0] count;
  logic            [     OPEN_ASM-1:0][    AGE_W-1:0] age;
  logic            [     OPEN_ASM-1:0][   TICK_W-1:0] tick;
  thr_staging_t    [     OPEN_ASM-1:0]                staging;
  logic            [     OPEN_ASM-1:0][    CRC_W-1:0] crc;

  // window
  thr_copy_t       [              1:0]                head;
  logic            [              1:0]                head_valid;
  logic            [              1:0][ OPEN_ASM-1:0] match;

  // candidates
  logic            [     OPEN_ASM-1:0]                free_entries;
  logic            [     OPEN_ASM-1:0]                free_pick;
  logic            [      ENTRY_W-1:0]                free_index;
  logic                                               free_ready;
  logic                                               age_live;
  logic            [     OPEN_ASM-1:0]                age_candidate;
  logic            [     OPEN_ASM-1:0]                age_pick;
  logic            [      ENTRY_W-1:0]                age_index;
  logic            [     OPEN_ASM-1:0]                sweep_pick;
  logic            [      ENTRY_W-1:0]                sweep_index;
  logic            [     OPEN_ASM-1:0]                oldest;

  // decisions
  logic            [              1:0]                consumed;
  logic                                               open_a;
  logic                                               open_b;
  logic                                               age_close;
  logic                                               sweep_close;
  logic            [              1:0]                append;
  logic            [              1:0][ OPEN_ASM-1:0] append_entry;
  logic            [              1:0][  ENTRY_W-1:0] append_index;
  logic            [              1:0][    POS_W-1:0] append_pos;
  logic            [              1:0][ROW_IDX_W-1:0] append_row;
  logic            [     OPEN_ASM-1:0]                append_one;
  logic            [     OPEN_ASM-1:0]                append_two;
  logic                                               pair;
  logic            [     OPEN_ASM-1:0]                close_set;
  logic            [              1:0]                push_valid;
  thr_close_item_t [              1:0]                push_item;
  logic            [              1:0]                port_valid;
  logic            [              1:0][ OPEN_ASM-1:0] port_entry;
  logic            [              1:0][  ENTRY_W-1:0] port_index;
  logic            [              1:0][ROW_IDX_W-1:0] port_row;
  logic            [              1:0][      POS_W:0] port_fill;

  // append stage and closer
  logic            [              1:0]                push_pending;
  thr_close_item_t [              1:0]                push_pending_item;
  logic            [              1:0]                row_pending;
  thr_row_wr_t     [              1:0]                rows;
  logic            [CLOSE_COUNT_W-1:0]                close_count;
  logic            [  ROW_COUNT_W-1:0]                row_count;
  logic            [     OPEN_ASM-1:0]                free_set;
  logic                                               released;
  logic            [      ENTRY_W-1:0]                released_entry;
  logic            [       SLOT_W-1:0]                released_slot;
  logic            [    NEVENTS_W-1:0]                released_count;

  thr_asm_window u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run_q),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready_o),
      .in_copy_i   (in_copy_i),
      .head_o      (head),
      .head_valid_o(head_valid),
      .consumed_i  (consumed),
      .open_i      (open),
      .stream_i    (stream),
      .free_pick_i (free_pick),
      .open_a_i    (open_a),
      .open_b_i    (open_b),
      .close_set_i (close_set),
      .match_o     (match)
  );

  thr_asm_pick u_pick (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .open_i         (open),
      .closing_i      (closing),
      .age_i          (age),
      .stream_i       (stream),
      .close_gate_i   (close_gate_i),
      .win_stream_o   (win_stream_o),
      .win_keep_o     (win_keep_o),
      .win_open_i     (win_open_i),
      .slot_take_i    (slot_take_o),
      .age_close_i    (age_close),
      .sweep_close_i  (sweep_close),
      .free_entries_o (free_entries),
      .free_pick_o    (free_pick),
      .free_index_o   (free_index),
      .free_ready_o   (free_ready),
      .age_live_o     (age_live),
      .age_candidate_o(age_candidate),
      .age_pick_o     (age_pick),
      .age_index_o    (age_index),
      .sweep_pick_o   (sweep_pick),
      .sweep_index_o  (sweep_index),
      .oldest_o       (oldest)
  );

  thr_asm_decide u_decide (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_q),
      .head_i         (head),
      .head_valid_i   (head_valid),
      .match_i        (match),
      .open_i         (open),
      .closing_i      (closing),
      .count_i        (count),
      .free_entries_i (free_entries),
      .free_pick_i    (free_pick),
      .free_index_i   (free_index),
      .free_ready_i   (free_ready),
      .slot_valid_i   (slot_valid_i),
      .age_live_i     (age_live),
      .age_candidate_i(age_candidate),
      .age_pick_i     (age_pick),
      .age_index_i    (age_index),
      .sweep_pick_i   (sweep_pick),
      .sweep_index_i  (sweep_index),
      .oldest_i       (oldest),
      .close_count_i  (close_count),
      .row_count_i    (row_count),
      .push_pending_i (push_pending),
      .port_pending_i (row_pending),
      .consumed_o     (consumed),
      .slot_take_o    (slot_take_o),
      .open_a_o       (open_a),
      .open_b_o       (open_b),
      .age_close_o    (age_close),
      .sweep_close_o  (sweep_close),
      .append_o       (append),
      .append_entry_o (append_entry),
      .append_index_o (append_index),
      .append_pos_o   (append_pos),
      .append_row_o   (append_row),
      .append_one_o   (append_one),
      .append_two_o   (append_two),
      .pair_o         (pair),
      .close_set_o    (close_set),
      .push_valid_o   (push_valid),
      .push_item_o    (push_item),
      .port_valid_o   (port_valid),
      .port_entry_o   (port_entry),
      .port_index_o   (port_index),
      .port_row_o     (port_row),
      .port_fill_o    (port_fill)
  );

  thr_asm_store u_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .head_i        (head),
      .slot_take_i   (slot_take_o),
      .slot_id_i     (slot_id_i),
      .free_pick_i   (free_pick),
      .free_entries_i(free_entries),
      .open_a_i      (open_a),
      .append_i      (append),
      .append_entry_i(append_entry),
      .append_index_i(append_index),
      .append_pos_i  (append_pos),
      .append_row_i  (append_row),
      .append_one_i  (append_one),
      .append_two_i  (append_two),
      .pair_i        (pair),
      .close_set_i   (close_set),
      .free_set_i    (free_set),
      .push_valid_i  (push_valid),
      .push_item_i   (push_item),
      .port_valid_i  (port_valid),
      .port_entry_i  (port_entry),
      .port_index_i  (port_index),
      .port_row_i    (port_row),
      .port_fill_i   (port_fill),
      .open_o        (open),
      .closing_o     (closing),
      .stream_o      (stream),
      .slot_o        (slot),
      .count_o       (count),
      .age_o         (age),
      .tick_o        (tick),
      .staging_o     (staging),
      .crc_o         (crc),
      .push_valid_o  (push_pending),
      .push_item_o   (push_pending_item),
      .row_valid_o   (row_pending),
      .row_o         (rows)
  );

  thr_asm_close u_close (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_valid_i    (push_pending),
      .push_item_i     (push_pending_item),
      .row_valid_i     (row_pending),
      .row_i           (rows),
      .stream_i        (stream),
      .slot_i          (slot),
      .count_i         (count),
      .tick_i          (tick),
      .staging_i       (staging),
      .crc_i           (crc),
      .close_count_o   (close_count),
      .row_count_o     (row_count),
      .free_set_o      (free_set),
      .released_o      (released),
      .released_entry_o(released_entry),
      .released_slot_o (released_slot),
      .released_count_o(released_count),
      .row_wr_valid_o  (row_wr_valid_o),
      .row_wr_ready_i  (row_wr_ready_i),
      .row_wr_o        (row_wr_o),
      .desc_wr_valid_o (desc_wr_valid_o),
      .desc_wr_ready_i (desc_wr_ready_i),
      .desc_wr_o       (desc_wr_o),
      .close_valid_o   (close_valid_o),
      .close_ready_i   (close_ready_i),
      .close_o         (close_o),
      .pkt_closed_o    (pkt_closed_o)
  );

  // closes queued in the cycle before, for the backlog bound of the send side
  assign close_new_o = {push_pending[1], push_pending[0] && !push_pending_item[0].marker};

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(append_same_tick_a, append[0] && !open_a |-> head[0].emit_tick == tick[entry_index(
                                  append_entry[0])])
  `THR_ASSERT(append_same_tick_b,
              append[1] && !open_b && !open_a |-> head[1].emit_tick == tick[entry_index(
              append_entry[1])])

`ifndef SYNTHESIS
  // Bookkeeping for the invariants only: a slot is held by one assembler at a
  // time, and every appended event is in an entry or in a closed packet.
  logic        [NUM_SLOTS-1:0] slot_owned_q;
  int unsigned                 appended_q;
  int unsigned                 closed_events_q;
  int unsigned                 held_events;

  always_comb begin
    held_events = 0;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      held_events += (open[entry] || closing[entry]) ? 32'(count[entry]) : 0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_owned_q <= '0;
      appended_q <= 0;
      closed_events_q <= 0;
    end else begin
      if (slot_take_o) begin
        slot_owned_q[slot_id_i] <= 1'b1;
      end
      if (released) begin
        slot_owned_q[released_slot] <= 1'b0;
        closed_events_q <= closed_events_q + 32'(released_count);
      end
      appended_q <= appended_q + 32'(append[0]) + 32'(append[1]);
    end
  end

  `THR_ASSERT(slot_not_shared, slot_take_o |-> !slot_owned_q[slot_id_i])

  // the close of a packet names the stream and tick of the copy that opened its slot
  logic [NUM_SLOTS-1:0][STREAM_W-1:0] slot_stream_q;
  logic [NUM_SLOTS-1:0][TICK_W-1:0] slot_tick_q;

  always_ff @(posedge clk_i) begin
    if (slot_take_o) begin
      slot_stream_q[slot_id_i] <= open_a ? head[0].stream : head[1].stream;
      slot_tick_q[slot_id_i] <= open_a ? head[0].emit_tick : head[1].emit_tick;
    end
  end

  `THR_ASSERT(close_names_stream,
              close_valid_o && !close_o.marker |-> close_o.stream == slot_stream_q[close_o.slot])
  `THR_ASSERT(close_names_tick,
              close_valid_o && !close_o.marker |-> close_o.tick == slot_tick_q[close_o.slot])
  `THR_ASSERT(desc_names_tick,
              desc_wr_valid_o |-> desc_wr_o.desc.emit_tick == slot_tick_q[desc_wr_o.slot])
  `THR_ASSERT(events_conserved, appended_q == closed_events_q + held_events)

  // Each stream counts its copies taken and closed, and each entry keeps the count of its stream
  // at its open and the number of markers taken before it. A packet then holds the next copies
  // of its stream when it leaves, and no packet spans a marker.
  localparam int unsigned Streams = 1 << STREAM_W;

  int unsigned stream_taken_q    [ Streams];
  int unsigned stream_closed_q   [ Streams];
  int unsigned entry_first_q     [OPEN_ASM];
  int unsigned entry_epoch_q     [OPEN_ASM];
  int unsigned epoch_q;
  logic        marker_taken;
  logic        released_in_order;
  logic        same_epoch_a;
  logic        same_epoch_b;

  assign marker_taken = consumed[0] && head[0].marker;

  always_comb begin
    released_in_order = entry_first_q[released_entry] == stream_closed_q[stream[released_entry]];
    same_epoch_a = entry_epoch_q[entry_index(append_entry[0])] == epoch_q;
    same_epoch_b = entry_epoch_q[entry_index(append_entry[1])] == epoch_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= 0;
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        entry_first_q[entry] <= 0;
        entry_epoch_q[entry] <= 0;
      end
      for (int unsigned index = 0; index < Streams; index++) begin
        stream_taken_q[index]  <= 0;
        stream_closed_q[index] <= 0;
      end
    end else begin
      if (slot_take_o) begin
        entry_first_q[free_index] <= stream_taken_q[open_a?head[0].stream : head[1].stream];
        entry_epoch_q[free_index] <= epoch_q;
      end
      if (append[0] && append[1] && head[0].stream == head[1].stream) begin
        stream_taken_q[head[0].stream] <= stream_taken_q[head[0].stream] + 2;
      end else begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (append[lane]) begin
            stream_taken_q[head[lane].stream] <= stream_taken_q[head[lane].stream] + 1;
          end
        end
      end
      if (released) begin
        stream_closed_q[stream[released_entry]] <=
            stream_closed_q[stream[released_entry]] + 32'(released_count);
      end
      epoch_q <= epoch_q + 32'(marker_taken);
    end
  end

  `THR_ASSERT(released_in_stream_order, released |-> released_in_order)
  `THR_ASSERT(append_in_epoch_a, append[0] && !open_a |-> same_epoch_a)
  `THR_ASSERT(append_in_epoch_b, append[1] && !open_b && !open_a |-> same_epoch_b)
  `THR_ASSERT(marker_after_closes, marker_taken |-> open == '0)

  // Invariants that the packet proof needs for its induction step. Each closing entry has one
  // item on its way to the closer, counted from the push of the decide stage to its release.
  int unsigned entry_queued_q  [OPEN_ASM];
  logic        entries_valid;
  logic        streams_chained;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        entry_queued_q[entry] <= 0;
      end
    end else begin
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        entry_queued_q[entry] <= entry_queued_q[entry] +
            32'(push_valid[0] && !push_item[0].marker &&
                push_item[0].value[ENTRY_W-1:0] == ENTRY_W'(entry)) +
            32'(push_valid[1] && push_item[1].value[ENTRY_W-1:0] == ENTRY_W'(entry)) -
            32'(released && released_entry == ENTRY_W'(entry));
      end
    end
  end

  always_comb begin
    entries_valid   = 1'b1;
    streams_chained = 1'b1;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      if (entry_queued_q[entry] != 32'(closing[entry])) entries_valid = 1'b0;
      if ((open[entry] || closing[entry]) &&
          (count[entry] == '0 || count[entry] > NEVENTS_W'(MAX_EVENTS))) begin
        entries_valid = 1'b0;
      end
      if (open[entry] && count[entry] == NEVENTS_W'(MAX_EVENTS)) entries_valid = 1'b0;
      if (open[entry] &&
          entry_first_q[entry] + 32'(count[entry]) != stream_taken_q[stream[entry]]) begin
        streams_chained = 1'b0;
      end
      if (open[entry] && entry_epoch_q[entry] != epoch_q) streams_chained = 1'b0;
      for (int unsigned other = entry + 1; other < OPEN_ASM; other++) begin
        if ((open[entry] || closing[entry]) && (open[other] || closing[other])) begin
          if (slot[entry] == slot[other]) entries_valid = 1'b0;
          if (open[entry] && open[other] && stream[entry] == stream[other]) begin
            entries_valid = 1'b0;
          end
        end
      end
    end
  end

  `THR_ASSERT(entries_consistent, entries_valid)
  `THR_ASSERT(open_entry_ends_stream, streams_chained)
  `THR_ASSERT(age_pick_single, $onehot0(age_pick) && (age_pick & ~open) == '0)
  `THR_ASSERT(sweep_pick_single, $onehot0(sweep_pick) && (sweep_pick & ~open) == '0)
  `THR_ASSERT(free_pick_single, $onehot0(free_pick) && (free_pick & ~free_entries) == '0)
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
