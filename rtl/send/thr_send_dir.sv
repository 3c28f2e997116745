`include "thr_assert.svh"

module thr_send_dir
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // free list
    output logic              slot_valid_o,
    output logic [SLOT_W-1:0] slot_id_o,
    input  logic              slot_take_i,
    output logic [  SLOT_W:0] free_slots_o,

    // age-close gate and window query for the assembler
    input  logic [         9:0] low_mark_i,
    output logic                below_mark_o,
    output logic                slots_low_o,
    input  logic [STREAM_W-1:0] win_stream_i,
    input  logic                win_keep_i,
    output logic                win_open_o,

    // context pipeline, and the closes taken at the port for the backlog bound
    input logic                close_in_i,
    input logic [NFLITS_W-1:0] close_in_nflits_i,
    input logic [         1:0] close_new_i,
    input thr_close_wr_t       close_wr_i,
    input thr_match_req_t match_i,

    // release of parked packets, resends and holds
    input  logic                         admit_req_i,
    input  logic                         admit_resume_i,
    input  logic          [STREAM_W-1:0] admit_stream_i,
    input  logic          [   SEQ_W-1:0] admit_seq_i,
    output logic                         admit_hit_o,
    output logic          [  SLOT_W-1:0] admit_slot_o,
    output logic          [NFLITS_W-1:0] admit_nflits_o,
    output logic                         admit_exempt_o,
    output logic                         admit_renew_o,
    output logic                         admit_in_flight_o,
    input  logic                         admit_go_i,
    input  logic                         admit_wait_i,
    input  logic                         admit_paused_i,
    input  logic                         admit_exempt_hold_i,
    input  logic                         admit_exempt_ok_i,
    input  logic                         admit_first_i,
    input  logic                         hold_i,
    input  logic          [  SLOT_W-1:0] hold_slot_i,
    input  logic                         peer_evt_i,
    input  logic          [    EP_W-1:0] peer_evt_peer_i,
    input  logic                         peer_evt_blocked_i,
    input  logic                         peer_evt_exempt_i,
    input  thr_tick_evt_t                tick_evt_i,

    // held packets that an acknowledgment made the packet at U, while their endpoint is paused
    input  logic [NUM_ENDPOINTS-1:0] release_ok_i,
    output logic                     release_valid_o,
    output logic [       SLOT_W-1:0] release_slot_o,
    output logic [     NFLITS_W-1:0] release_nflits_o,
    input  logic                     release_take_i,

    // retransmissions
    output logic           retxq_valid_o,
    input  logic           retxq_ready_i,
    output thr_txq_entry_t retxq_o,

    // packet read
    input  logic           [SLOT_W-1:0] lookup_slot_i,
    output thr_dir_entry_t              lookup_o,
    input  logic                        discard_i,
    input  logic           [SLOT_W-1:0] discard_slot_i,
    input  logic                        done_i,
    input  logic           [SLOT_W-1:0] done_slot_i,

    // silence scan and slots freed by acknowledgments
    input  logic           [SLOT_W-1:0] scan_slot_i,
    output thr_dir_entry_t              scan_o,
    output logic                        ack_free_o,
    output logic           [  EP_W-1:0] ack_free_peer_o
);

  // The directory stays in flops (256 x 52 bits) because every entry is compared with the match
  // ports in every cycle, which no RAM macro allows.
  thr_dir_entry_t [NUM_SLOTS-1:0] dir_d, dir_q;

  logic [NUM_SLOTS-1:0] ack_hit;
  logic [NUM_SLOTS-1:0] retx_hit;
  logic [NUM_SLOTS-1:0] admit_hit;
  logic [NUM_SLOTS-1:0] is_free;
  logic [NUM_SLOTS-1:0] is_pending;
  logic [NUM_SLOTS-1:0] retx_pop;
  logic [NUM_SLOTS-1:0] slot_blocked;
  logic [NUM_SLOTS-1:0] slot_skip;
  logic [NUM_SLOTS-1:0] at_unacked;
  logic [NUM_SLOTS-1:0] release_q;
  logic [NUM_SLOTS-1:0] release_pop;

  // match ports
  always_comb begin
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      logic             live;
      logic [SEQ_W-1:0] offset;
      logic             in_mask;
      logic             covered;
      logic             admit_state;
      logic             slot_exempt;
      live = dir_q[i].state inside {SLOT_PARKED, SLOT_QUEUED, SLOT_IN_FLIGHT, SLOT_HELD};
      offset = dir_q[i].seq - match_i.base;
      in_mask = (offset < SEQ_W'(MATCH_W)) && match_i.mask[offset[$clog2(MATCH_W)-1:0]];
      covered = match_i.valid && live && (dir_q[i].stream == match_i.stream)
                && (match_i.all || (match_i.below && offset[SEQ_W-1]) || in_mask);
      // a slot marked for release leaves through its own register, so a range skips it
      admit_state = admit_resume_i ? ((dir_q[i].state inside {SLOT_HELD, SLOT_IN_FLIGHT})
                                      && !release_q[i])
                                   : (dir_q[i].state == SLOT_PARKED);
      admit_hit[i] = admit_req_i && admit_state && (dir_q[i].stream == admit_stream_i)
                     && (dir_q[i].seq == admit_seq_i);
      // the hold decision of the new-data queue for this slot, made here so that it does not
      // wait for the search over every slot
      slot_exempt = admit_first_i || (dir_q[i].exempt && admit_exempt_ok_i);
      slot_blocked[i] = admit_wait_i || (slot_exempt ? admit_exempt_hold_i : admit_paused_i);
      slot_skip[i] = admit_resume_i && !admit_first_i && slot_exempt && !slot_blocked[i]
                     && admit_paused_i && (dir_q[i].state == SLOT_IN_FLIGHT) && !dir_q[i].renew;
      ack_hit[i] = covered && (match_i.action == MATCH_FREE);
      // The slot at the base of a cumulative match is the new packet at U. A failure matches the
      // same way with its base at N, where no slot can be.
      at_unacked[i] = match_i.valid && (match_i.action == MATCH_FREE) && match_i.below
                      && !match_i.all && (dir_q[i].stream == match_i.stream) && (offset == '0)
                      && (dir_q[i].state == SLOT_HELD) && release_ok_i[dir_q[i].stream[EP_W-1:0]];
      retx_hit[i] = covered && (match_i.action == MATCH_RETX) && (dir_q[i].state == SLOT_IN_FLIGHT)
                    && (!match_i.exempt_only || (match_i.flags_ok && dir_q[i].exempt)
                        || (match_i.first_free && (offset == '0)));
      is_free[i] = dir_q[i].state == SLOT_FREE;
      is_pending[i] = dir_q[i].retx_pending;
    end
  end

  always_comb begin
    admit_hit_o = |admit_hit;
    admit_slot_o = '0;
    admit_nflits_o = '0;
    admit_exempt_o = 1'b0;
    admit_renew_o = 1'b0;
    admit_in_flight_o = 1'b0;
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      if (admit_hit[i]) begin
        admit_slot_o |= SLOT_W'(i);
        admit_nflits_o |= dir_q[i].nflits;
        admit_exempt_o |= dir_q[i].exempt;
        admit_renew_o |= dir_q[i].renew;
        admit_in_flight_o |= dir_q[i].state == SLOT_IN_FLIGHT;
      end
    end
  end

  // free slot offer
  logic              take_q;
  logic [SLOT_W-1:0] take_slot_q;
  logic              backlog_full;

  thr_send_dir_free u_free (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_i),
      .is_free_i     (is_free),
      .backlog_full_i(backlog_full),
      .slot_valid_o  (slot_valid_o),
      .slot_id_o     (slot_id_o),
      .slot_take_i   (slot_take_i),
      .take_o        (take_q),
      .take_slot_o   (take_slot_q),
      .free_slots_o  (free_slots_o),
      .slots_low_o   (slots_low_o)
  );

  // retransmit queue head
  // The lowest pending slot is found with a prefix OR of log depth, because a plain priority
  // loop over 256 slots is built as a ripple that does not fit the period.
  logic                           retxq_valid_q;
  thr_txq_entry_t                 retxq_q;
  logic                           retx_load;
  logic           [NUM_SLOTS-1:0] retx_below;
  logic           [NUM_SLOTS-1:0] retx_first;
  logic           [   SLOT_W-1:0] retx_slot;
  logic           [ NFLITS_W-1:0] retx_nflits;

  always_comb begin
    retx_below = is_pending << 1;
    for (int unsigned step = 1; step < NUM_SLOTS; step <<= 1) begin
      retx_below |= retx_below << step;
    end
    retx_first  = is_pending & ~retx_below;
    retx_slot   = '0;
    retx_nflits = '0;
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      if (retx_first[i]) begin
        retx_slot |= SLOT_W'(i);
        retx_nflits |= dir_q[i].nflits;
      end
    end
  end

  assign retx_load = (|is_pending) && (!retxq_valid_q || retxq_ready_i);
  assign retx_pop  = retx_load ? retx_first : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retxq_valid_q <= 1'b0;
      retxq_q <= '0;
    end else if (retx_load) begin
      retxq_valid_q  <= 1'b1;
      retxq_q.slot   <= retx_slot;
      retxq_q.nflits <= retx_nflits;
    end else if (retxq_ready_i) begin
      retxq_valid_q <= 1'b0;
    end
  end

  assign retxq_valid_o = retxq_valid_q;
  assign retxq_o = retxq_q;

  // released packets at U, lowest slot first, by the same prefix OR as the retransmissions
  logic                 release_valid_q;
  logic [   SLOT_W-1:0] release_slot_q;
  logic [ NFLITS_W-1:0] release_nflits_q;
  logic                 release_load;
  logic [NUM_SLOTS-1:0] release_below;
  logic [NUM_SLOTS-1:0] release_first;
  logic [   SLOT_W-1:0] release_slot;
  logic [ NFLITS_W-1:0] release_nflits;

  always_comb begin
    release_below = release_q << 1;
    for (int unsigned step = 1; step < NUM_SLOTS; step <<= 1) begin
      release_below |= release_below << step;
    end
    release_first  = release_q & ~release_below;
    release_slot   = '0;
    release_nflits = '0;
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      if (release_first[i]) begin
        release_slot |= SLOT_W'(i);
        release_nflits |= dir_q[i].nflits;
      end
    end
  end

  assign release_load = (|release_q) && (!release_valid_q || release_take_i);
  assign release_pop  = release_load ? release_first : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q  <= 1'b0;
      release_slot_q   <= '0;
      release_nflits_q <= '0;
    end else if (release_load) begin
      release_valid_q  <= 1'b1;
      release_slot_q   <= release_slot;
      release_nflits_q <= release_nflits;
    end else if (release_take_i) begin
      release_valid_q <= 1'b0;
    end
  end

  assign release_valid_o  = release_valid_q;
  assign release_slot_o   = release_slot_q;
  assign release_nflits_o = release_nflits_q;

  // A release mark lives only while its slot is held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
        release_q[i] <= (release_q[i] || at_unacked[i]) && !release_pop[i]
                        && (dir_d[i].state == SLOT_HELD);
      end
    end
  end

  // The close carries the release tick that its endpoint had two cycles before it reaches the
  // directory. A newer tick from the event of this cycle or of the cycle before is used instead,
  // because the event that brought it has passed the slot by.
  logic              last_evt_valid_q;
  logic [  EP_W-1:0] last_evt_peer_q;
  logic [TICK_W-1:0] last_evt_tick_q;
  logic [TICK_W-1:0] close_tick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_evt_valid_q <= 1'b0;
      last_evt_peer_q  <= '0;
      last_evt_tick_q  <= '0;
    end else begin
      last_evt_valid_q <= tick_evt_i.valid;
      last_evt_peer_q  <= tick_evt_i.peer;
      last_evt_tick_q  <= tick_evt_i.tick;
    end
  end

  always_comb begin
    close_tick = close_wr_i.release_tick;
    if (tick_evt_i.valid && (tick_evt_i.peer == close_wr_i.stream[EP_W-1:0])) begin
      close_tick = tick_evt_i.tick;
    end else if (last_evt_valid_q && (last_evt_peer_q == close_wr_i.stream[EP_W-1:0])) begin
      close_tick = last_evt_tick_q;
    end
  end

  // entry updates
  always_comb begin
    dir_d = dir_q;
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      logic done_here;
      logic discard_here;
      logic hold_here;
      logic take_here;
      logic now_exempt;
      done_here = done_i && (done_slot_i == SLOT_W'(i));
      discard_here = discard_i && (discard_slot_i == SLOT_W'(i));
      hold_here = hold_i && (hold_slot_i == SLOT_W'(i));
      take_here = admit_go_i && admit_hit[i] && !slot_skip[i];
      now_exempt = tick_before(dir_q[i].emit_tick, tick_evt_i.tick);

      if (take_q && (take_slot_q == SLOT_W'(i))) begin
        dir_d[i].state = SLOT_ASSEMBLING;
        dir_d[i].acked = 1'b0;
        dir_d[i].retx_pending = 1'b0;
      end

      if (close_wr_i.valid && (close_wr_i.slot == SLOT_W'(i))) begin
        if (close_wr_i.drop) begin
          dir_d[i].state = SLOT_FREE;
        end else begin
          dir_d[i].state = close_wr_i.admit ? SLOT_QUEUED : SLOT_PARKED;
        end
        dir_d[i].acked = 1'b0;
        dir_d[i].retx_pending = 1'b0;
        dir_d[i].fresh = !close_wr_i.drop;
        dir_d[i].excused = close_wr_i.excused;
        dir_d[i].emit_tick = close_wr_i.emit_tick;
        dir_d[i].exempt = tick_before(close_wr_i.emit_tick, close_tick);
        dir_d[i].renew = 1'b0;
        dir_d[i].stream = close_wr_i.stream;
        dir_d[i].seq = close_wr_i.seq;
        dir_d[i].nflits = close_wr_i.nflits;
      end

      // a resend taken in the same cycle already queues the slot
      if (retx_hit[i] && !take_here) begin
        dir_d[i].state = SLOT_QUEUED;
        dir_d[i].retx_pending = 1'b1;
        dir_d[i].renew = 1'b0;
      end

      if (retx_pop[i]) begin
        dir_d[i].retx_pending = 1'b0;
      end

      // Slots of a blocked endpoint are excused from the backlog bound, and its retransmissions
      // not yet handed out go back to in flight.
      if (peer_evt_i && (dir_q[i].stream[EP_W-1:0] == peer_evt_peer_i)
          && !(close_wr_i.valid && (close_wr_i.slot == SLOT_W'(i)))) begin
        dir_d[i].excused = peer_evt_blocked_i;
        if (peer_evt_blocked_i && dir_q[i].retx_pending && !retx_pop[i]
            && !(peer_evt_exempt_i && dir_q[i].exempt)) begin
          dir_d[i].state = SLOT_IN_FLIGHT;
          dir_d[i].retx_pending = 1'b0;
        end
      end

      // A slot held or in flight that the raised tick makes exempt is marked for the resend of
      // that RNR. The mark stays until the slot is queued, so a later RNR that raises the tick
      // again before the walk has passed the slot does not lose it. An RNR that leaves its
      // endpoint unpaused resends nothing and marks nothing.
      if (tick_evt_i.valid && (dir_q[i].stream[EP_W-1:0] == tick_evt_i.peer)
          && !(close_wr_i.valid && (close_wr_i.slot == SLOT_W'(i)))) begin
        dir_d[i].exempt = now_exempt;
        if (now_exempt && (tick_evt_i.fresh || !dir_q[i].exempt) && tick_evt_i.resend
            && (dir_q[i].state inside {SLOT_HELD, SLOT_IN_FLIGHT})) begin
          dir_d[i].renew = 1'b1;
        end
      end

      if (take_here) begin
        dir_d[i].state = slot_blocked[i] ? SLOT_HELD : SLOT_QUEUED;
        dir_d[i].renew = 1'b0;
      end

      if (hold_here) begin
        dir_d[i].state = dir_q[i].acked ? SLOT_FREE : SLOT_HELD;
        dir_d[i].acked = 1'b0;
      end

      if (release_pop[i]) begin
        dir_d[i].state = SLOT_QUEUED;
      end

      // A slot that some queue or read still points at is only marked, and it is freed when
      // that transmission ends or is discarded.
      if (ack_hit[i]) begin
        unique case (dir_q[i].state)
          SLOT_PARKED, SLOT_HELD, SLOT_IN_FLIGHT: begin
            if ((take_here && !slot_blocked[i]) || release_pop[i]) begin
              dir_d[i].acked = 1'b1;
            end else begin
              dir_d[i].state = SLOT_FREE;
            end
          end
          SLOT_QUEUED: begin
            if (hold_here) begin
              dir_d[i].state = SLOT_FREE;
            end else if (dir_q[i].retx_pending && !retx_pop[i]) begin
              dir_d[i].state = SLOT_FREE;
              dir_d[i].retx_pending = 1'b0;
            end else begin
              dir_d[i].acked = 1'b1;
            end
          end
          default: begin
            dir_d[i].state = SLOT_FREE;
          end
        endcase
      end

      if (done_here) begin
        dir_d[i].state = (dir_q[i].acked || ack_hit[i]) ? SLOT_FREE : SLOT_IN_FLIGHT;
        dir_d[i].acked = 1'b0;
        dir_d[i].fresh = 1'b0;
      end

      if (discard_here) begin
        dir_d[i].state = (dir_q[i].acked || ack_hit[i]) ? SLOT_FREE : SLOT_IN_FLIGHT;
        dir_d[i].acked = 1'b0;
        dir_d[i].fresh = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
        dir_q[i] <= '{state: SLOT_FREE, default: '0};
      end
    end else begin
      dir_q <= dir_d;
    end
  end

  assign lookup_o = dir_q[lookup_slot_i];
  assign scan_o   = dir_q[scan_slot_i];

  // A failure frees slots through the same match, and the caller masks it with its fail pulse.
  logic            ack_free_q;
  logic [EP_W-1:0] ack_free_peer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_free_q <= 1'b0;
      ack_free_peer_q <= '0;
    end else begin
      ack_free_q <= |ack_hit;
      ack_free_peer_q <= match_i.stream[EP_W-1:0];
    end
  end

  assign ack_free_o = ack_free_q;
  assign ack_free_peer_o = ack_free_peer_q;

  // window query
  thr_send_dir_window u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dir_i         (dir_q),
      .close_valid_i (close_wr_i.valid),
      .close_drop_i  (close_wr_i.drop),
      .close_stream_i(close_wr_i.stream),
      .match_valid_i (match_i.valid),
      .match_stream_i(match_i.stream),
      .ack_hit_i     (ack_hit),
      .win_stream_i  (win_stream_i),
      .win_keep_i    (win_keep_i),
      .win_open_o    (win_open_o)
  );

  // unsent backlog
  thr_send_dir_backlog u_backlog (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dir_i            (dir_q),
      .low_mark_i       (low_mark_i),
      .close_in_i       (close_in_i),
      .close_in_nflits_i(close_in_nflits_i),
      .close_wr_i       (close_wr_i.valid),
      .close_wr_nflits_i(close_wr_i.nflits),
      .close_new_i      (close_new_i),
      .backlog_full_o   (backlog_full),
      .below_mark_o     (below_mark_o)
  );

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(retxq_handshake, retxq_valid_o, retxq_ready_i, retxq_o)
  `THR_ASSERT(hold_while_queued, hold_i |-> dir_q[hold_slot_i].state == SLOT_QUEUED)
  `THR_ASSERT(close_to_assembling,
              close_wr_i.valid |-> dir_q[close_wr_i.slot].state == SLOT_ASSEMBLING)
  `THR_ASSERT(done_while_queued, done_i |-> dir_q[done_slot_i].state == SLOT_QUEUED)
  `THR_ASSERT(discard_while_queued, discard_i |-> dir_q[discard_slot_i].state == SLOT_QUEUED)
  `THR_ASSERT(admit_single, $onehot0(admit_hit))
  `THR_ASSERT(admit_go_range, admit_go_i |-> admit_req_i)
  `THR_ASSERT(retx_first_onehot, $onehot0(retx_first))
  `THR_ASSERT(retx_queued_only, retxq_valid_o |-> dir_q[retxq_o.slot].state != SLOT_FREE)
  `THR_ASSERT(release_first_onehot, $onehot0(release_first))
  `THR_ASSERT(release_queued, release_valid_o |-> dir_q[release_slot_o].state == SLOT_QUEUED)

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : gen_entry_checks
    logic done_here;
    logic discard_here;
    logic hold_here;
    logic drop_here;
    assign done_here = done_i && (done_slot_i == SLOT_W'(i));
    assign discard_here = discard_i && (discard_slot_i == SLOT_W'(i));
    assign hold_here = hold_i && (hold_slot_i == SLOT_W'(i));
    assign drop_here = close_wr_i.valid && close_wr_i.drop && (close_wr_i.slot == SLOT_W'(i));
    `THR_ASSERT(free_only_on_ack,
                dir_q[i].state != SLOT_FREE && dir_d[i].state == SLOT_FREE
                |-> ack_hit[i] || drop_here
                    || (dir_q[i].acked && (done_here || discard_here || hold_here)))
    `THR_ASSERT(pending_is_queued, dir_q[i].retx_pending |-> dir_q[i].state == SLOT_QUEUED)
    `THR_ASSERT(release_is_held, release_q[i] |-> dir_q[i].state == SLOT_HELD)
  end
  // verilator lint_on SYNCASYNCNET

endmodule
