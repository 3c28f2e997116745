`include "thr_assert.svh"

module thr_ingress
  import thr_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            init_done_i,
    // verilator lint_off UNUSEDSIGNAL
    // the shared settings carry every unit's fields, of which only enables and local_ep are read here
    input thr_cfg_t                        cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input thr_police_cfg_t [NUM_CORES-1:0] police_cfg_i,

    // tick from the timestep synchronizer
    input  logic              tick_i,
    input  logic [TICK_W-1:0] tick_num_i,
    output logic [TICK_W-1:0] cur_tick_o,
    output logic              tick_seen_o,

    // event ports
    input  logic       [NUM_CORES-1:0] ev_valid_i,
    output logic       [NUM_CORES-1:0] ev_ready_o,
    input  thr_event_t [NUM_CORES-1:0] ev_data_i,
    // ready two cycles on for certain, unless an event is taken in the next cycle
    output logic       [NUM_CORES-1:0] ready_ahead_o,

    // two-lane queue output, lane 0 oldest
    output logic           [1:0] out_valid_o,
    input  logic           [1:0] out_ready_i,
    output thr_ing_entry_t [1:0] out_entry_o,

    // drops and counts
    output logic            [ NUM_CORES-1:0] core_drop_valid_o,
    output thr_drop_cause_e [ NUM_CORES-1:0] core_drop_cause_o,
    output logic            [STAT_INC_W-1:0] accepted_o
);

  localparam int unsigned NumSections = 4;
  localparam int unsigned NumBanks = NumSections;
  localparam int unsigned BankDepth = 16;
  localparam int unsigned QueueDepth = NumBanks * BankDepth;
  localparam int unsigned CreditW = $clog2(QueueDepth + 1);
  localparam int unsigned LimitW = $clog2(NumSections + 1);
  localparam int unsigned PendingDepth = 8;
  localparam int unsigned PendingPtrW = $clog2(PendingDepth);
  localparam int unsigned PendingCountW = $clog2(PendingDepth + 1);
  localparam int unsigned HoldLevel = PendingDepth - 1;
  localparam int unsigned GenW = $clog2(PendingDepth) + 1;

  if (PendingDepth != 2 ** PendingPtrW) begin : g_bad_pending_depth
    $error("the pending markers need a power-of-two depth");
  end

  // tick state
  logic [TICK_W-1:0] cur_tick_q;
  logic tick_seen_q;
  logic [GenW-1:0] gen_q;
  logic [GenW-1:0] gen_d;
  logic [GenW-1:0] tail_gen;
  logic [GenW-1:0] store_gen;
  logic [GenW-1:0] open_gen_d, open_gen_q;
  logic marker_open;
  logic tick_end;
  logic merge_allowed;
  logic marker_merge;
  logic marker_push;
  logic marker_issue;
  logic hold;
  logic hold_ahead;
  logic tick_seen_d;

  // pending markers
  logic [PendingDepth-1:0][TICK_W-1:0] pending_tick_q;
  logic [PendingPtrW-1:0] pending_write_d, pending_write_q;
  logic [PendingPtrW-1:0] pending_read_d, pending_read_q;
  logic [PendingPtrW-1:0] pending_tail;
  logic [PendingPtrW-1:0] pending_slot;
  logic [PendingCountW-1:0] pending_count_d, pending_count_q;
  logic pending_valid;
  logic [TICK_W-1:0] pending_tick;

  // port registers
  logic [NUM_CORES-1:0] occupied_d, occupied_q;
  thr_event_t [NUM_CORES-1:0] port_event_q;
  logic [NUM_CORES-1:0][TICK_W-1:0] port_stamp_q;
  logic [NUM_CORES-1:0][GenW-1:0] port_gen_q;
  logic [NUM_CORES-1:0] current_d, current_q;
  logic [NUM_CORES-1:0] tail_event;
  logic [NUM_CORES-1:0] accept, store;
  logic [NUM_CORES-1:0] police_check, conform;
  logic [NUM_CORES-1:0] drop_valid_d, drop_valid_q;
  thr_drop_cause_e [NUM_CORES-1:0] drop_cause_d, drop_cause_q;
  logic [NUM_CORES-1:0] stored_q;

  // concentrator and queue
  logic [NUM_CORES-1:0] eligible;
  logic [NUM_CORES-1:0] grant;
  logic [LimitW-1:0] limit;
  logic [LimitW-1:0] grant_count;
  logic [LimitW-1:0] owed;
  logic [NumSections-1:0] win_valid_q;
  logic [NumSections-1:0][CORE_W-1:0] win_index_q;
  logic marker_q;
  logic [TICK_W-1:0] marker_tick_q;
  logic [NumSections-1:0] push_valid;
  thr_ing_entry_t [NumSections-1:0] push_entry;
  logic [CreditW-1:0] credits_d, credits_q;
  logic [CreditW-1:0] queue_count;
  logic [1:0] out_move;

  // tick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_tick_q <= '0;
      tick_seen_q <= 1'b0;
      gen_q <= '0;
      open_gen_q <= '0;
    end else begin
      if (tick_i) begin
        cur_tick_q  <= tick_num_i;
        tick_seen_q <= 1'b1;
      end
      gen_q <= gen_d;
      open_gen_q <= open_gen_d;
    end
  end

  assign gen_d = gen_q + GenW'(marker_push);
  assign open_gen_d = open_gen_q + GenW'(marker_issue);
  assign tail_gen = gen_q - 1'b1;

  assign cur_tick_o = cur_tick_q;
  assign tick_seen_o = tick_seen_q;

  // Each pulse after the first owes a marker for the tick that ends. The registers stamped with
  // that tick carry its generation, and only they are eligible until the marker has gone out.
  assign tick_end = tick_i && tick_seen_q;

  // The newest pending marker takes the ending tick, instead of a new marker being pushed, when it
  // is not the oldest and no register holds an event of its generation or of the ending tick.
  // Nothing was then stamped in the tick it skips, which the cumulative tick-close of the newer
  // tick closes as well. The decision reads registers only.
  assign merge_allowed = pending_count_q > PendingCountW'(1) && !(|tail_event);
  assign marker_merge = tick_end && merge_allowed;
  assign marker_push = tick_end && !merge_allowed;

  // An event stored in the cycle of a merge belongs to the ending tick, so it joins the marker
  // that now carries that tick.
  assign store_gen = marker_merge ? tail_gen : gen_q;

  // Ports stop accepting while the pending markers are nearly full. The next marker then has no
  // events, so every later pulse merges and the pending markers never overflow.
  assign hold = pending_count_q >= PendingCountW'(HoldLevel);

  // One more marker can be pushed before the next cycle, so the hold for a registered port
  // begins one marker earlier.
  assign hold_ahead = pending_count_d >= PendingCountW'(HoldLevel - 1);
  assign tick_seen_d = tick_seen_q || tick_i;

  // pending markers, the ticks only, as the generations follow the oldest open one
  assign pending_tail = pending_write_q - 1'b1;
  assign pending_slot = marker_merge ? pending_tail : pending_write_q;
  assign pending_write_d = pending_write_q + PendingPtrW'(marker_push);
  assign pending_read_d = pending_read_q + PendingPtrW'(marker_issue);
  assign pending_count_d = pending_count_q + PendingCountW'(marker_push)
      - PendingCountW'(marker_issue);
  assign pending_valid = pending_count_q != '0;
  assign pending_tick = pending_tick_q[pending_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_write_q <= '0;
      pending_read_q  <= '0;
      pending_count_q <= '0;
    end else begin
      pending_write_q <= pending_write_d;
      pending_read_q  <= pending_read_d;
      pending_count_q <= pending_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick_end) begin
      pending_tick_q[pending_slot] <= cur_tick_q;
    end
  end

  // The oldest open generation is counted beside the pending markers, and each port registers
  // whether its event belongs to it, so that eligibility is a register and waits for no compare.
  assign marker_open = open_gen_q != gen_q;

  // port checks in order: disabled, tick range, policer
  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_port
    logic disabled;
    logic [TICK_W-1:0] ahead;
    logic in_range;

    assign ev_ready_o[c] = init_done_i && tick_seen_q && !occupied_q[c] && !hold;
    assign ready_ahead_o[c] = init_done_i && tick_seen_d && !occupied_d[c] && !hold_ahead;
    assign accept[c] = ev_valid_i[c] && ev_ready_o[c];

    assign disabled = !cfg_i.enable || !cfg_i.core_enable[c];
    assign ahead = ev_data_i[c].tick - cur_tick_q;
    assign in_range = ahead != '0 && ahead <= TICK_W'(TICK_AHEAD);
    assign police_check[c] = accept[c] && !disabled && in_range;
    assign store[c] = police_check[c] && conform[c];

    thr_policer u_policer (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .cfg_i    (police_cfg_i[c]),
        .take_i   (store[c]),
        .conform_o(conform[c])
    );

    always_comb begin
      drop_valid_d[c] = accept[c] && !store[c];
      if (disabled) begin
        drop_cause_d[c] = DROP_DISABLED;
      end else if (!in_range) begin
        drop_cause_d[c] = DROP_RANGE;
      end else begin
        drop_cause_d[c] = DROP_POLICE;
      end
    end

    assign occupied_d[c] = store[c] || (occupied_q[c] && !grant[c]);

    // stored event with its source rewritten
    always_ff @(posedge clk_i) begin
      if (store[c]) begin
        port_event_q[c] <= ev_data_i[c];
        port_event_q[c].chip <= cfg_i.local_ep[WIRE_EP_W-1:2];
        port_event_q[c].core <= {cfg_i.local_ep[1:0], WIRE_CORE_W'(c)};
        port_stamp_q[c] <= cur_tick_q;
        port_gen_q[c] <= store_gen;
      end
    end

    assign current_d[c] = open_gen_d == gen_d || (store[c] ? store_gen : port_gen_q[c]) == open_gen_d;
    assign eligible[c] = occupied_q[c] && current_q[c];
    assign tail_event[c] = occupied_q[c] && (port_gen_q[c] == tail_gen || port_gen_q[c] == gen_q);

    `THR_ASSERT(current_gen,
                occupied_q[c] |-> current_q[c] == (!marker_open || port_gen_q[c] == open_gen_q))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q   <= '0;
      current_q    <= '1;
      drop_valid_q <= '0;
      drop_cause_q <= {NUM_CORES{DROP_POLICE}};
      stored_q     <= '0;
    end else begin
      occupied_q   <= occupied_d;
      current_q    <= current_d;
      drop_valid_q <= drop_valid_d;
      drop_cause_q <= drop_cause_d;
      stored_q     <= store;
    end
  end

  assign core_drop_valid_o = drop_valid_q;
  assign core_drop_cause_o = drop_cause_q;
  // counted after the register, so the count does not follow the port checks
  assign accepted_o = STAT_INC_W'($countones(stored_q));

  // concentrator, limited by the free queue entries
  assign limit = (credits_q >= CreditW'(NumSections)) ? LimitW'(NumSections) : LimitW'(credits_q);

  thr_knockout #(
      .NUM_INPUTS (NUM_CORES),
      .NUM_OUTPUTS(NumSections)
  ) u_knockout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible),
      .limit_i      (limit),
      .grant_o      (grant),
      .grant_count_o(grant_count),
      .owed_o       (owed),
      .win_valid_o  (win_valid_q),
      .win_index_o  (win_index_q)
  );

  // The marker leaves once no register of its tick is left, which includes those still in the
  // second stage, and follows the last of them down the pipeline.
  assign marker_issue = pending_valid && !(|eligible) && credits_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_q <= 1'b0;
      marker_tick_q <= '0;
    end else begin
      marker_q <= marker_issue;
      if (marker_issue) begin
        marker_tick_q <= pending_tick;
      end
    end
  end

  // data of the winners, read from the port registers before a new event can overwrite them
  always_comb begin
    for (int j = 0; j < NumSections; j++) begin
      push_valid[j] = win_valid_q[j];
      push_entry[j].marker = 1'b0;
      push_entry[j].core = win_index_q[j];
      push_entry[j].emit_tick = port_stamp_q[win_index_q[j]];
      push_entry[j].ev = port_event_q[win_index_q[j]];
    end
    if (marker_q) begin
      push_valid[0] = 1'b1;
      push_entry[0] = '0;
      push_entry[0].marker = 1'b1;
      push_entry[0].emit_tick = marker_tick_q;
    end
  end

  // shifter and four banks
  thr_ingress_fifo #(
      .NUM_BANKS (NumBanks),
      .BANK_DEPTH(BankDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_entry_i(push_entry),
      .pop_valid_o (out_valid_o),
      .pop_ready_i (out_ready_i),
      .pop_entry_o (out_entry_o),
      .count_o     (queue_count)
  );

  // free entries not yet promised to a winner or marker
  assign out_move = out_valid_o & out_ready_i;
  assign credits_d = credits_q - CreditW'(grant_count) - CreditW'(marker_issue)
      + CreditW'(out_move[0]) + CreditW'(out_move[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CreditW'(QueueDepth);
    end else begin
      credits_q <= credits_d;
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  logic marker_seen_q;
  logic [TICK_W-1:0] last_marker_q;
  logic [TICK_W-1:0] tail_tick;
  logic marker_newer;

  // tick a lies after tick b, modulo 2^16
  function automatic logic tick_after(logic [TICK_W-1:0] a, logic [TICK_W-1:0] b);
    logic [TICK_W-1:0] distance;
    distance = a - b;
    return distance != '0 && !distance[TICK_W-1];
  endfunction

  assign tail_tick = pending_tick_q[pending_tail];
  assign marker_newer = tick_after(marker_tick_q, last_marker_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_seen_q <= 1'b0;
      last_marker_q <= '0;
    end else if (marker_q) begin
      marker_seen_q <= 1'b1;
      last_marker_q <= marker_tick_q;
    end
  end

  // Order of the queue: every event enters after the markers of older ticks and ahead of the
  // marker of its own tick, and a marker is skipped only for a tick in which nothing waits.
  for (genvar j = 0; j < NumSections; j++) begin : gen_order_check
    `THR_ASSERT(
        event_after_marker,
        win_valid_q[j] && marker_seen_q |-> tick_after(port_stamp_q[win_index_q[j]], last_marker_q))
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : gen_marker_check
    `THR_ASSERT(marker_after_events,
                marker_q && occupied_q[c] |-> tick_after(port_stamp_q[c], marker_tick_q))
    `THR_ASSERT(merge_skips_empty_tick,
                marker_merge && occupied_q[c] |-> tick_after(tail_tick, port_stamp_q[c]))
  end

  `THR_ASSERT(marker_in_order, marker_q && marker_seen_q |-> marker_newer)

  // each winner is a register granted in the cycle before, and no register wins twice
  logic [NUM_CORES-1:0] grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else begin
      grant_q <= grant;
    end
  end

  for (genvar j = 0; j < NumSections; j++) begin : gen_winner_check
    `THR_ASSERT(winner_was_granted, win_valid_q[j] |-> grant_q[win_index_q[j]])
    for (genvar k = j + 1; k < NumSections; k++) begin : gen_pair
      `THR_ASSERT(winners_distinct,
                  win_valid_q[j] && win_valid_q[k] |-> win_index_q[j] != win_index_q[k])
    end
  end
`endif

  `THR_ASSERT(pending_room, marker_push |-> pending_count_q != PendingCountW'(PendingDepth))
  `THR_ASSERT(open_gen_head,
              marker_open == pending_valid && gen_q - open_gen_q == GenW'(pending_count_q))
  `THR_ASSERT(merge_behind_oldest, marker_merge |-> pending_count_q > PendingCountW'(1))
  `THR_ASSERT(hold_no_store, hold |-> store == '0)
  `THR_ASSERT(marker_alone, marker_issue |-> grant == '0)
  `THR_ASSERT(marker_no_winners, marker_q |-> win_valid_q == '0)
  `THR_ASSERT(store_into_empty, (store & occupied_q) == '0)
  `THR_ASSERT(grant_only_eligible, (grant & ~eligible) == '0)
  `THR_ASSERT_PAST(one_entry_per_grant, 1, $countones(win_valid_q) == $past($countones(grant)))
  `THR_ASSERT(credits_balance, 32'(credits_q) + 32'(queue_count) + $countones(win_valid_q)
              + 32'(marker_q) + 32'(owed) == QueueDepth)
  `THR_ASSERT(out_lane_order, out_valid_o[1] |-> out_valid_o[0])
  `THR_ASSERT(out_ready_order, out_ready_i[1] |-> out_ready_i[0])
  `THR_ASSERT_PAST(ready_ahead_kept, 2, ($past(ready_ahead_o, 2) & ~$past(accept) & ~ev_ready_o) == '0)
  `THR_ASSERT(ready_needs_tick, ev_ready_o != '0 |-> init_done_i && tick_seen_q)
  `THR_ASSERT(drop_or_store, (drop_valid_d & store) == '0)
  `THR_ASSERT_KNOWN(ev_valid_known, ev_valid_i)
  `THR_ASSERT_KNOWN(out_ready_known, out_ready_i)
  `THR_ASSERT_KNOWN(tick_known, tick_i)
  `THR_COVER(marker_waits, pending_valid && |eligible)
  `THR_COVER(two_markers_waiting, pending_count_q > PendingCountW'(1))
  `THR_COVER(marker_merged, marker_merge)
  `THR_COVER(ports_held, hold && tick_end)
  `THR_COVER(police_drop, |(drop_valid_d & police_check))
  // verilator lint_on SYNCASYNCNET

endmodule
