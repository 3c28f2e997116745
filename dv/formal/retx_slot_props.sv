module retx_slot_props
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // assembler
    input logic slot_take_i,

    // context pipeline, free within its rules
    input thr_close_wr_t  close_wr_i,
    input thr_match_req_t match_i,
    input logic           push_i,
    input thr_admit_t     push_entry_i,

    // peer control
    input logic [NUM_ENDPOINTS-1:0] blocked_i,
    input logic [NUM_ENDPOINTS-1:0] pausing_i,
    input logic [NUM_ENDPOINTS-1:0] ended_i,
    input logic [NUM_ENDPOINTS-1:0] up_i,
    input logic [NUM_ENDPOINTS-1:0] exempt_ok_i,
    input logic [NUM_ENDPOINTS-1:0] release_ok_i,
    input logic                     peer_evt_i,
    input logic [         EP_W-1:0] peer_evt_peer_i,
    input logic                     peer_evt_blocked_i,
    input logic                     peer_evt_exempt_i,
    input thr_tick_evt_t            tick_evt_i,

    // scheduler and packet read
    input logic              newq_ready_i,
    input logic              retxq_ready_i,
    input logic              read_i,
    input logic [SLOT_W-1:0] read_slot_i,
    input logic [SLOT_W-1:0] lookup_slot_i,
    input logic              done_i,
    input logic [SLOT_W-1:0] done_slot_i,
    input logic              discard_i,
    input logic [SLOT_W-1:0] discard_slot_i,

    // status ports, not checked here
    input logic [         9:0] low_mark_i,
    input logic [STREAM_W-1:0] win_stream_i,
    input logic [  SLOT_W-1:0] scan_slot_i
);

  localparam int unsigned AdmitDepth = 8;
  localparam int unsigned OfferDepth = 4;
  localparam int unsigned RefW = 4;

  logic                          slot_valid;
  logic           [  SLOT_W-1:0] slot_id;
  logic                          admit_req;
  logic                          admit_resume;
  logic           [STREAM_W-1:0] admit_stream;
  logic           [   SEQ_W-1:0] admit_seq;
  logic                          admit_hit;
  logic           [  SLOT_W-1:0] admit_slot;
  logic           [NFLITS_W-1:0] admit_nflits;
  logic                          admit_exempt;
  logic                          admit_renew;
  logic                          admit_in_flight;
  logic                          admit_go;
  logic                          admit_wait;
  logic                          admit_paused;
  logic                          admit_exempt_hold;
  logic                          admit_exempt_ok;
  logic                          admit_first;
  logic                          hold;
  logic           [  SLOT_W-1:0] hold_slot;
  logic                          release_valid;
  logic           [  SLOT_W-1:0] release_slot;
  logic           [NFLITS_W-1:0] release_nflits;
  logic                          release_take;
  logic                          retxq_valid;
  thr_txq_entry_t                retxq;
  logic                          newq_valid;
  thr_txq_entry_t                newq;
  logic           [         3:0] admit_count;
  logic [NUM_ENDPOINTS-1:0]      blocked;
  logic [NUM_ENDPOINTS-1:0]      up;

  // Task pairdown takes the block and the pair state with the peer control's own timing: the
  // pair state is registered, and the block follows it one cycle later.
`ifdef PEER_TIMING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up <= '1;
      blocked <= '0;
    end else begin
      up <= up_i;
      blocked <= pausing_i | ~up;
    end
  end
`else
  assign up = up_i;
  assign blocked = blocked_i;
`endif

  thr_send_dir u_dir (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enable_i           (enable_i),
      .slot_valid_o       (slot_valid),
      .slot_id_o          (slot_id),
      .slot_take_i        (slot_take_i),
      .free_slots_o       (),
      .low_mark_i         (low_mark_i),
      .below_mark_o       (),
      .slots_low_o        (),
      .win_stream_i       (win_stream_i),
      .win_open_o         (),
      .close_in_i         (1'b0),
      .close_in_nflits_i  ('0),
      .close_new_i        ('0),
      .close_wr_i         (close_wr_i),
      .match_i            (match_i),
      .admit_req_i        (admit_req),
      .admit_resume_i     (admit_resume),
      .admit_stream_i     (admit_stream),
      .admit_seq_i        (admit_seq),
      .admit_hit_o        (admit_hit),
      .admit_slot_o       (admit_slot),
      .admit_nflits_o     (admit_nflits),
      .admit_exempt_o     (admit_exempt),
      .admit_renew_o      (admit_renew),
      .admit_in_flight_o  (admit_in_flight),
      .admit_go_i         (admit_go),
      .admit_wait_i       (admit_wait),
      .admit_paused_i     (admit_paused),
      .admit_exempt_hold_i(admit_exempt_hold),
      .admit_exempt_ok_i  (admit_exempt_ok),
      .admit_first_i      (admit_first),
      .hold_i             (hold),
      .hold_slot_i        (hold_slot),
      .peer_evt_i         (peer_evt_i),
      .peer_evt_peer_i    (peer_evt_peer_i),
      .peer_evt_blocked_i (peer_evt_blocked_i),
      .peer_evt_exempt_i  (peer_evt_exempt_i),
      .tick_evt_i         (tick_evt_i),
      .release_ok_i       (release_ok_i),
      .release_valid_o    (release_valid),
      .release_slot_o     (release_slot),
      .release_nflits_o   (release_nflits),
      .release_take_i     (release_take),
      .retxq_valid_o      (retxq_valid),
      .retxq_ready_i      (retxq_ready_i),
      .retxq_o            (retxq),
      .lookup_slot_i      (lookup_slot_i),
      .lookup_o           (),
      .discard_i          (discard_i),
      .discard_slot_i     (discard_slot_i),
      .done_i             (done_i),
      .done_slot_i        (done_slot_i),
      .scan_slot_i        (scan_slot_i),
      .scan_o             (),
      .ack_free_o         (),
      .ack_free_peer_o    ()
  );

  thr_send_admit u_admit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (push_i),
      .push_entry_i     (push_entry_i),
      .count_o          (admit_count),
      .blocked_i        (blocked),
      .ended_i          (ended_i),
      .up_i             (up),
      .exempt_ok_i      (exempt_ok_i),
      .release_valid_i  (release_valid),
      .release_slot_i   (release_slot),
      .release_nflits_i (release_nflits),
      .release_take_o   (release_take),
      .dir_req_o        (admit_req),
      .dir_resume_o     (admit_resume),
      .dir_stream_o     (admit_stream),
      .dir_seq_o        (admit_seq),
      .dir_hit_i        (admit_hit),
      .dir_slot_i       (admit_slot),
      .dir_nflits_i     (admit_nflits),
      .dir_exempt_i     (admit_exempt),
      .dir_renew_i      (admit_renew),
      .dir_in_flight_i  (admit_in_flight),
      .dir_go_o         (admit_go),
      .dir_wait_o       (admit_wait),
      .dir_paused_o     (admit_paused),
      .dir_exempt_hold_o(admit_exempt_hold),
      .dir_exempt_ok_o  (admit_exempt_ok),
      .dir_first_o      (admit_first),
      .hold_o           (hold),
      .hold_slot_o      (hold_slot),
      .newq_valid_o     (newq_valid),
      .newq_ready_i     (newq_ready_i),
      .newq_o           (newq),
      .resent_valid_o   (),
      .resent_stream_o  ()
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // ghost state per slot: taken by the assembler, with the scheduler, being read
  logic                          take;
  logic                          taken_q;
  logic [  SLOT_W-1:0]           taken_slot_q;
  logic [NUM_SLOTS-1:0]          asm_q;
  logic [NUM_SLOTS-1:0][RefW-1:0] sched_q;
  logic [NUM_SLOTS-1:0][RefW-1:0] reading_q;
  logic                          newq_take;
  logic                          retxq_take;

  assign take = slot_valid && slot_take_i;
  assign newq_take = newq_valid && newq_ready_i;
  assign retxq_take = retxq_valid && retxq_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
      taken_slot_q <= '0;
      asm_q <= '0;
      sched_q <= '0;
      reading_q <= '0;
    end else begin
      taken_q <= take;
      if (take) begin
        taken_slot_q <= slot_id;
      end
      for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
        logic [RefW-1:0] handed;
        logic [RefW-1:0] started_read;
        logic [RefW-1:0] ended_read;
        handed = RefW'(newq_take && (newq.slot == SLOT_W'(i)))
                 + RefW'(retxq_take && (retxq.slot == SLOT_W'(i)));
        started_read = RefW'(read_i && (read_slot_i == SLOT_W'(i)));
        ended_read = RefW'(done_i && (done_slot_i == SLOT_W'(i)))
                     + RefW'(discard_i && (discard_slot_i == SLOT_W'(i)));
        sched_q[i] <= sched_q[i] + handed - started_read;
        reading_q[i] <= reading_q[i] + started_read - ended_read;
        if (taken_q && (taken_slot_q == SLOT_W'(i))) begin
          asm_q[i] <= 1'b1;
        end
        if (close_wr_i.valid && (close_wr_i.slot == SLOT_W'(i))) begin
          asm_q[i] <= 1'b0;
        end
      end
    end
  end

  // Rules of the other units. The assembler closes a slot it holds, once. The context pipeline
  // admits a close to the new-data queue with the close itself, never drops and admits one
  // packet, and gives every live packet of a stream its own sequence. The peer control blocks
  // an endpoint whose pair is down. The scheduler reads only slots handed to it, and a read ends
  // once.
  always_comb begin
    if (close_wr_i.valid) begin
      assume (asm_q[close_wr_i.slot]);
      assume (!(close_wr_i.drop && close_wr_i.admit));
    end
    assume ((push_i && !push_entry_i.range) == (close_wr_i.valid && close_wr_i.admit));
    // a close and a match of one cycle come from one operation
    if (close_wr_i.valid && match_i.valid) assume (close_wr_i.stream == match_i.stream);
    if (push_i && !push_entry_i.range) begin
      assume (push_entry_i.slot == close_wr_i.slot);
      assume (push_entry_i.stream == close_wr_i.stream);
      assume (push_entry_i.seq == close_wr_i.seq);
    end
    if (push_i) begin
      assume (admit_count < 4'(AdmitDepth));
      assume (!push_entry_i.range || (push_entry_i.count != '0));
      assume (!push_entry_i.down || push_entry_i.blocked);
      assume (push_entry_i.range || !push_entry_i.resume);
    end
`ifndef PEER_TIMING
    assume ((~up & ~blocked) == '0);
`endif
    assume ($countones(u_dir.admit_hit) <= 1);
    if (read_i) begin
      assume ((sched_q[read_slot_i] != '0) || (newq_take && (newq.slot == read_slot_i))
              || (retxq_take && (retxq.slot == read_slot_i)));
    end
    if (done_i) assume (reading_q[done_slot_i] != '0);
    if (discard_i) assume (reading_q[discard_slot_i] != '0);
    if (done_i && discard_i) assume (done_slot_i != discard_slot_i);
  end

  // the new-data register holds its entry until it is taken
  logic           newq_wait_q;
  thr_txq_entry_t newq_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newq_wait_q <= 1'b0;
      newq_held_q <= '0;
    end else begin
      newq_wait_q <= newq_valid && !newq_ready_i;
      newq_held_q <= newq;
    end
  end

  always_comb begin
    if (rst_ni && started) begin
      if (newq_wait_q) assert (newq_valid && (newq == newq_held_q));

      // a slot is handed to the scheduler only when nothing else points at it
      if (newq_take) begin
        assert ((sched_q[newq.slot] == '0) && (reading_q[newq.slot] == '0));
      end
      if (retxq_take) begin
        assert ((sched_q[retxq.slot] == '0) && (reading_q[retxq.slot] == '0));
        assert (!(newq_take && (newq.slot == retxq.slot)));
      end
    end
  end

  // The transitions of one slot, any but fixed, are checked.
  logic [SLOT_W-1:0] watch_q;

  always_ff @(posedge clk_i) watch_q <= watch_q;

  // The live count of one stream, any but fixed, is checked against the slots by task count.
  logic [STREAM_W-1:0] watch_stream_q;
  logic [  SLOT_W:0]   watch_live;
  logic [  SLOT_W:0]   watch_count;

  always_ff @(posedge clk_i) watch_stream_q <= watch_stream_q;

  always_comb begin
    watch_live = '0;
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      if ((u_dir.dir_q[i].stream == watch_stream_q) && !u_dir.dir_q[i].acked
          && (u_dir.dir_q[i].state inside {SLOT_PARKED, SLOT_QUEUED, SLOT_IN_FLIGHT,
                                           SLOT_HELD})) begin
        watch_live = watch_live + 1'b1;
      end
    end
    watch_count = (u_dir.u_window.upd_valid_q && (u_dir.u_window.upd_stream_q == watch_stream_q))
                  ? u_dir.u_window.upd_count : u_dir.u_window.count_q[watch_stream_q];
  end

  // references to each slot outside the directory's state: close entries in the new-data
  // queue, the queue's output register, the retransmit and release registers, the pending
  // flag, the scheduler and the packet read
  logic [NUM_SLOTS-1:0][RefW-1:0] refs;
  logic [AdmitDepth-1:0]          entry_ok;
  thr_dir_entry_t                 entry;
  thr_dir_entry_t                 entry_next;

  always_comb begin
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      refs[i] = sched_q[i] + reading_q[i] + RefW'(u_dir.dir_q[i].retx_pending)
                + RefW'(newq_valid && (newq.slot == SLOT_W'(i)))
                + RefW'(retxq_valid && (retxq.slot == SLOT_W'(i)))
                + RefW'(release_valid && (release_slot == SLOT_W'(i)));
      for (int unsigned k = 0; k < AdmitDepth; k++) begin
        thr_admit_t queued;
        queued = u_admit.u_fifo.mem_q[3'(u_admit.u_fifo.read_ptr_q + 3'(k))];
        if ((4'(k) < u_admit.u_fifo.count_q) && !queued.range && (queued.slot == SLOT_W'(i))) begin
          refs[i] = refs[i] + 1'b1;
        end
        entry_ok[k] = (4'(k) >= u_admit.u_fifo.count_q)
                      || ((queued.range || !queued.resume) && (!queued.down || queued.blocked));
      end
    end
  end

  assign entry = u_dir.dir_q[watch_q];
  assign entry_next = u_dir.dir_d[watch_q];

  // a match that covers the slot and frees it: acknowledgment, failure or restart
  logic [SEQ_W-1:0] offset;
  logic             covered;
  logic             hold_here;
  logic             drop_here;
  logic             read_end;
  logic             taken_here;

  assign offset = entry.seq - match_i.base;
  assign covered = match_i.valid && (match_i.action == MATCH_FREE)
                   && (entry.stream == match_i.stream)
                   && (match_i.all || (match_i.below && offset[SEQ_W-1])
                       || ((offset < SEQ_W'(MATCH_W)) && match_i.mask[offset[5:0]]));
  assign hold_here = hold && (hold_slot == watch_q);
  assign drop_here = close_wr_i.valid && close_wr_i.drop && (close_wr_i.slot == watch_q);
  assign read_end = (done_i && (done_slot_i == watch_q))
                    || (discard_i && (discard_slot_i == watch_q));
  assign taken_here = taken_q && (taken_slot_q == watch_q);

  // Task pairdown checks only the register and the hand-over above, to keep its bounded run short.
`ifndef PEER_TIMING
  always_comb begin
    if (rst_ni && started) begin
      // exactly one state: the assembler's, one reference while queued, none otherwise
      for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
        assert (u_dir.dir_q[i].state <= SLOT_HELD);
        assert (asm_q[i] == (u_dir.dir_q[i].state == SLOT_ASSEMBLING));
        assert (sched_q[i] <= RefW'(1) && reading_q[i] <= RefW'(1));
        assert (refs[i] == RefW'(u_dir.dir_q[i].state == SLOT_QUEUED));
        if (u_dir.dir_q[i].acked) begin
          assert (u_dir.dir_q[i].state == SLOT_QUEUED);
          assert (!u_dir.dir_q[i].retx_pending);
        end
        if (u_dir.release_q[i]) assert (u_dir.dir_q[i].state == SLOT_HELD);
      end

      // freed only by a covering match, by the drop of a failed stream's close, or at the end
      // of a transmission that such a match marked
      if ((entry.state != SLOT_FREE) && (entry_next.state == SLOT_FREE)) begin
        assert (covered || drop_here || (entry.acked && (read_end || hold_here)));
      end
      if (!entry.acked && entry_next.acked) begin
        assert (covered);
      end

      // a free slot leaves the free list only by its take, and is taken once
      if ((entry.state == SLOT_FREE) && (entry_next.state != SLOT_FREE)) begin
        assert (taken_here);
      end
      if (slot_valid && (slot_id == watch_q)) begin
        assert (entry.state == SLOT_FREE);
        assert (!asm_q[watch_q] && !taken_here);
      end
      if (u_dir.u_free.held_q[watch_q]) begin
        assert (entry.state == SLOT_FREE);
        assert (!asm_q[watch_q]);
      end
      if (taken_here) begin
        assert (entry.state == SLOT_FREE);
        assert (u_dir.u_free.held_q[watch_q]);
      end

      // for induction: the take register, the offer queue and the group candidates
      assert (taken_q == u_dir.take_q);
      if (taken_q) begin
        assert (taken_slot_q == u_dir.take_slot_q);
        assert (u_dir.u_free.held_q[taken_slot_q]);
        assert (u_dir.dir_q[taken_slot_q].state == SLOT_FREE);
      end
      assert ((u_dir.u_free.held_q & ~u_dir.is_free) == '0);
      for (int unsigned k = 0; k < OfferDepth; k++) begin
        logic [SLOT_W-1:0] offered;
        offered = u_dir.u_free.u_offer.mem_q[2'(u_dir.u_free.u_offer.read_ptr_q + 2'(k))];
        if (3'(k) < u_dir.u_free.u_offer.count_q) begin
          assert (u_dir.u_free.held_q[offered]);
          assert (!(taken_q && (taken_slot_q == offered)));
          for (int unsigned j = k + 1; j < OfferDepth; j++) begin
            if (3'(j) < u_dir.u_free.u_offer.count_q) begin
              assert (offered != u_dir.u_free.u_offer.mem_q[2'(u_dir.u_free.u_offer.read_ptr_q + 2'(j))]);
            end
          end
        end
      end
      assert (u_dir.u_free.u_offer.count_q <= 3'(OfferDepth));
      assert (2'(u_dir.u_free.u_offer.write_ptr_q - u_dir.u_free.u_offer.read_ptr_q)
              == 2'(u_dir.u_free.u_offer.count_q));
      assert (u_admit.u_fifo.count_q <= 4'(AdmitDepth));
      assert (&entry_ok);
`ifdef CHECK_COUNT
      assert (watch_count == watch_live);
`endif
`ifndef PEER_TIMING
      assert ((u_admit.seen_down_q & ~u_admit.seen_q) == '0);
`endif
      assert (3'(u_admit.u_fifo.write_ptr_q - u_admit.u_fifo.read_ptr_q)
              == 3'(u_admit.u_fifo.count_q));
      assert ($countones(u_dir.u_free.held_q) == 32'(u_dir.u_free.u_offer.count_q) + 32'(taken_q));
      for (int unsigned g = 0; g < NUM_SLOTS / 32; g++) begin
        if (u_dir.u_free.pick_valid_q[g]) begin
          assert (u_dir.dir_q[{(SLOT_W - 5)'(g), u_dir.u_free.pick_index_q[g]}].state == SLOT_FREE);
          assert (!u_dir.u_free.held_q[{(SLOT_W - 5)'(g), u_dir.u_free.pick_index_q[g]}]);
        end
      end
    end
  end
`endif

`ifdef CHECK_REACH
  // the cases the proof must reach, checked by task reach
  always_comb begin
    if (rst_ni && started) begin
      cover (read_end && entry.acked && (entry_next.state == SLOT_FREE));
      cover ((entry.state == SLOT_IN_FLIGHT) && covered && (entry_next.state == SLOT_FREE));
      cover (retxq_take && (retxq.slot == watch_q));
      cover (hold_here && (entry_next.state == SLOT_HELD));
      cover (release_valid && (release_slot == watch_q));
      cover (admit_go && u_dir.admit_hit[watch_q] && (entry_next.state == SLOT_QUEUED));
      cover (drop_here);
    end
  end
`endif

endmodule
