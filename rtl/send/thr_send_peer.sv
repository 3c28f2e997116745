`include "thr_assert.svh"

module thr_send_peer
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    // only the base timeout is read here
    // verilator lint_off UNUSEDSIGNAL
    input thr_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // pauses and pair state
    input logic                           rnr_valid_i,
    input thr_rnr_in_t                    rnr_i,
    // only the up bits are read here
    // verilator lint_off UNUSEDSIGNAL
    input thr_pair_t   [NUM_ENDPOINTS-1:0] pair_i,
    // verilator lint_on UNUSEDSIGNAL

    // software clear and pair restart
    input  logic                stream_clear_valid_i,
    input  logic [STREAM_W-1:0] stream_clear_stream_i,
    input  logic                restart_valid_i,
    output logic                restart_ready_o,
    input  logic [    EP_W-1:0] restart_peer_i,

    // failures after retransmit buffer errors, and wheel rebuilds
    input  logic                fail_valid_i,
    input  logic [STREAM_W-1:0] fail_stream_i,
    input  logic                rebuild_req_i,
    output logic                rebuild_o,

    // endpoints found silent, and the start of each of their walks
    input  logic                silent_valid_i,
    input  logic [    EP_W-1:0] silent_peer_i,
    output logic                silent_take_o,
    input  logic                silent_hold_i,

    // per-endpoint state for the queues and the contexts
    output logic [NUM_ENDPOINTS-1:0] blocked_o,
    output logic [NUM_ENDPOINTS-1:0] paused_o,
    output logic [NUM_ENDPOINTS-1:0] quiet_o,
    output logic [NUM_ENDPOINTS-1:0] pair_up_o,
    output logic [NUM_ENDPOINTS-1:0][TICK_W-1:0] release_tick_o,
    output logic [NUM_ENDPOINTS-1:0] exempt_ok_o,
    output thr_tick_evt_t            tick_evt_o,
    output logic [NUM_ENDPOINTS-1:0] resume_pend_o,
    output logic [NUM_ENDPOINTS-1:0] ended_o,
    output logic                     walk_resume_o,
    output logic [         EP_W-1:0] walk_peer_o,
    output logic [    NUM_CORES-1:0] walk_left_o,

    // the stream of each resend entry that has sent a packet
    input  logic                  resent_valid_i,
    input  logic [STREAM_W-1:0]   resent_stream_i,
    output logic                     peer_evt_valid_o,
    output logic [         EP_W-1:0] peer_evt_peer_o,
    output logic                     peer_evt_blocked_o,
    output logic                     peer_evt_exempt_o,

    // context operations
    output logic         op_valid_o,
    input  logic         op_ready_i,
    output thr_peer_op_t op_o
);

  localparam int unsigned CLEAR_DEPTH = 2;
  localparam int unsigned FAIL_DEPTH = 4;

  // pause and quiet counters
  logic                                    rnr_valid_q;
  thr_rnr_in_t                             rnr_q;
  logic        [NUM_ENDPOINTS-1:0]         pair_up_q;
  logic        [NUM_ENDPOINTS-1:0][PAUSE_W-1:0] pause_q;
  logic        [NUM_ENDPOINTS-1:0][PAUSE_W-1:0] pause_d;
  logic        [NUM_ENDPOINTS-1:0][PAUSE_W-1:0] quiet_left_q;
  logic        [NUM_ENDPOINTS-1:0][PAUSE_W-1:0] quiet_left_d;
  logic                                    rnr_pause_q;
  logic        [NUM_ENDPOINTS-1:0]         pausing_q;
  logic        [NUM_ENDPOINTS-1:0]         pausing_d;
  logic        [NUM_ENDPOINTS-1:0]         long_q;
  logic        [NUM_ENDPOINTS-1:0]         long_d;
  logic        [NUM_ENDPOINTS-1:0]         blocked_q;
  logic        [NUM_ENDPOINTS-1:0]         blocked_d;
  logic        [NUM_ENDPOINTS-1:0]         quiet_q;
  logic        [NUM_ENDPOINTS-1:0]         ended;
  logic        [NUM_ENDPOINTS-1:0]         began;
  logic        [NUM_ENDPOINTS-1:0]         rnr_resend;
  logic                                    raised;

  // The block is taken from flags registered beside the counter, so that it does not wait for
  // the decrement and the compare. pausing_q is pause_q != 0 and long_q is pause_q > 1.
  always_comb begin
    for (int unsigned p = 0; p < NUM_ENDPOINTS; p++) begin
      logic [PAUSE_W-1:0] left;
      logic               hit;
      left = (pause_q[p] != '0) ? pause_q[p] - 1'b1 : '0;
      hit = rnr_valid_q && (rnr_q.peer == EP_W'(p));
      // the later end wins
      if (hit && (rnr_q.pause > left)) begin
        pause_d[p] = rnr_q.pause;
      end else begin
        pause_d[p] = left;
      end
      pausing_d[p] = (hit && rnr_pause_q) || long_q[p];
      long_d[p] = pause_d[p] > PAUSE_W'(1);
      blocked_d[p] = pausing_d[p] || !pair_up_q[p];
      ended[p] = blocked_q[p] && !blocked_d[p];
      began[p] = !blocked_q[p] && blocked_d[p];
      // an RNR that leaves the endpoint paused resends the packet at U of each stream, and the
      // packets that its raise of the release tick made exempt
      rnr_resend[p] = hit && pausing_d[p];
      // only the end of an RNR pause opens a quiet time, a pair coming up saw no refusal
      if (pausing_q[p] && !pausing_d[p]) begin
        quiet_left_d[p] = cfg_i.base_timeout;
      end else if (quiet_left_q[p] != '0) begin
        quiet_left_d[p] = quiet_left_q[p] - 1'b1;
      end else begin
        quiet_left_d[p] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rnr_valid_q <= 1'b0;
      rnr_q <= '0;
      rnr_pause_q <= 1'b0;
      pair_up_q <= '1;
      pause_q <= '0;
      pausing_q <= '0;
      long_q <= '0;
      quiet_left_q <= '0;
      blocked_q <= '0;
      quiet_q <= '0;
    end else begin
      rnr_valid_q <= rnr_valid_i && enable_i;
      rnr_q <= rnr_i;
      rnr_pause_q <= rnr_i.pause != '0;
      for (int unsigned p = 0; p < NUM_ENDPOINTS; p++) begin
        pair_up_q[p] <= pair_i[p].up;
        quiet_q[p] <= blocked_d[p] || (quiet_left_d[p] != '0);
      end
      pause_q <= pause_d;
      pausing_q <= pausing_d;
      long_q <= long_d;
      quiet_left_q <= quiet_left_d;
      blocked_q <= blocked_d;
    end
  end

  assign blocked_o = blocked_q;
  assign paused_o = pausing_q;
  assign pair_up_o = pair_up_q;
  assign quiet_o = quiet_q;

  // Release tick of the newest RNR of each endpoint. Only a later tick replaces it, and it is
  // forgotten once the endpoint is no longer quiet. The exempt flags in the directory follow a
  // new tick one cycle late, so exempt_ok_q lags the valid bit by a cycle, and a tick taken
  // afresh exempts nothing until the flags have caught up.
  logic [NUM_ENDPOINTS-1:0][TICK_W-1:0] tick_q;
  logic [NUM_ENDPOINTS-1:0]             tick_valid_q;
  logic [NUM_ENDPOINTS-1:0]             exempt_ok_q;
  logic [TICK_W-1:0]                    tick_kept;
  logic [TICK_W-1:0]                    tick_new;
  thr_tick_evt_t                        tick_evt_q;

  assign tick_kept = tick_q[rnr_q.peer];
  assign raised = !tick_valid_q[rnr_q.peer] || tick_before(tick_kept, rnr_q.release_tick);
  assign tick_new = raised ? rnr_q.release_tick : tick_kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q <= '0;
      tick_valid_q <= '0;
      exempt_ok_q <= '0;
      tick_evt_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_ENDPOINTS; p++) begin
        if (rnr_valid_q && (rnr_q.peer == EP_W'(p))) begin
          tick_q[p] <= tick_new;
          tick_valid_q[p] <= 1'b1;
        end else if (!quiet_q[p]) begin
          tick_valid_q[p] <= 1'b0;
        end
      end
      exempt_ok_q <= tick_valid_q;
      tick_evt_q.valid <= rnr_valid_q && raised;
      tick_evt_q.fresh <= !tick_valid_q[rnr_q.peer];
      tick_evt_q.resend <= |rnr_resend;
      tick_evt_q.peer <= rnr_q.peer;
      tick_evt_q.tick <= tick_new;
    end
  end

  assign release_tick_o = tick_q;
  assign exempt_ok_o = exempt_ok_q;
  assign tick_evt_o = tick_evt_q;

  // changes of the block for the directory, one endpoint per cycle
  // They reach the directory two cycles late, so that a match or close issued from the context
  // pipeline before the change was visible there is caught as well. The state sent is the one at
  // the pick, and a later change is picked again.
  logic [NUM_ENDPOINTS-1:0] change_q;
  logic [NUM_ENDPOINTS-1:0] change_d;
  logic                     change_pick;
  logic [         EP_W-1:0] change_peer;
  logic [              1:0] evt_valid_q;
  logic [1:0][EP_W-1:0]     evt_peer_q;
  logic [              1:0] evt_blocked_q;
  logic [              1:0] evt_exempt_q;

  always_comb begin
    change_peer = '0;
    for (int p = NUM_ENDPOINTS - 1; p >= 0; p--) begin
      if (change_q[p]) begin
        change_peer = EP_W'(p);
      end
    end
    change_pick = |change_q;
    change_d = change_q | began | ended;
    if (change_pick) begin
      change_d[change_peer] = began[change_peer] || ended[change_peer];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q <= '0;
      evt_valid_q <= '0;
      evt_peer_q <= '0;
      evt_blocked_q <= '0;
      evt_exempt_q <= '0;
    end else begin
      change_q <= change_d;
      evt_valid_q <= {evt_valid_q[0], change_pick};
      evt_peer_q <= {evt_peer_q[0], change_peer};
      evt_blocked_q <= {evt_blocked_q[0], blocked_q[change_peer]};
      evt_exempt_q <= {evt_exempt_q[0], exempt_ok_q[change_peer] && pair_up_q[change_peer]};
    end
  end

  assign peer_evt_valid_o = evt_valid_q[1];
  assign peer_evt_peer_o = evt_peer_q[1];
  assign peer_evt_blocked_o = evt_blocked_q[1];
  assign peer_evt_exempt_o = evt_exempt_q[1];

  // resends noted at the end of a block and at an RNR
  logic [NUM_ENDPOINTS-1:0] resume_q;
  logic [NUM_ENDPOINTS-1:0] resume_d;
  logic                     resume_any;
  logic [         EP_W-1:0] resume_peer;

  always_comb begin
    resume_peer = '0;
    for (int p = NUM_ENDPOINTS - 1; p >= 0; p--) begin
      if (resume_q[p]) begin
        resume_peer = EP_W'(p);
      end
    end
    resume_any = |resume_q;
  end

  // software clears
  logic                clear_valid;
  logic                clear_pop;
  logic [STREAM_W-1:0] clear_stream;
  logic                clear_push_ready;

  thr_fifo #(
      .WIDTH(STREAM_W),
      .DEPTH(CLEAR_DEPTH)
  ) u_clear_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(stream_clear_valid_i && enable_i),
      .push_ready_o(clear_push_ready),
      .push_data_i (stream_clear_stream_i),
      .pop_valid_o (clear_valid),
      .pop_ready_i (clear_pop),
      .pop_data_o  (clear_stream),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // streams to fail after retransmit buffer errors
  logic                fail_valid;
  logic                fail_pop;
  logic [STREAM_W-1:0] fail_stream;
  logic                fail_push_ready;

  thr_fifo #(
      .WIDTH(STREAM_W),
      .DEPTH(FAIL_DEPTH)
  ) u_fail_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fail_valid_i && enable_i),
      .push_ready_o(fail_push_ready),
      .push_data_i (fail_stream_i),
      .pop_valid_o (fail_valid),
      .pop_ready_i (fail_pop),
      .pop_data_o  (fail_stream),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Wheel rebuild: the wheel is flushed and every context is visited once. A request that comes
  // while a sweep runs is held until the sweep ends, because the context generation is one bit
  // and two flushes before the sweep reaches a stream would make its stale entry look current.
  logic                rebuild_q;
  logic                rebuild_held_q;
  logic                rebuild_start;
  logic                rebuild_busy;
  logic                sweep_q;
  logic                sweep_d;
  logic                sweep_offer_q;
  logic [STREAM_W-1:0] sweep_stream_q;
  logic                sweep_go;
  logic                sweep_last;

  assign sweep_last = sweep_stream_q == STREAM_W'(NUM_STREAMS - 1);
  assign rebuild_busy = rebuild_q || sweep_q;
  assign rebuild_start = enable_i && !rebuild_busy && (rebuild_req_i || rebuild_held_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rebuild_q <= 1'b0;
      rebuild_held_q <= 1'b0;
      sweep_q <= 1'b0;
      sweep_offer_q <= 1'b0;
      sweep_stream_q <= '0;
    end else begin
      rebuild_q <= rebuild_start;
      rebuild_held_q <= enable_i && !rebuild_start && (rebuild_held_q || (rebuild_req_i && rebuild_busy));
      sweep_q <= sweep_d;
      sweep_offer_q <= sweep_d && !rebuild_start;
      if (rebuild_q) begin
        sweep_stream_q <= '0;
      end else if (sweep_go) begin
        sweep_stream_q <= sweep_stream_q + 1'b1;
      end
    end
  end

  // rebuild_q drives the wheel flush and has a large fan-out, so the offer of a sweep step is
  // taken from a registered copy of sweep_q && !rebuild_q
  always_comb begin
    sweep_d = sweep_q;
    if (rebuild_q) begin
      sweep_d = 1'b1;
    end else if (sweep_go) begin
      sweep_d = !sweep_last;
    end
  end

  assign rebuild_o = rebuild_q;

  // Start of the next resume walk of each endpoint, the core after the last one whose resend
  // sent a packet. A pause that cuts every resend short would otherwise let the low cores take
  // every gap between pauses, and the streams of the high cores would never be resent.
  logic [NUM_ENDPOINTS-1:0][CORE_W-1:0] resume_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_first_q <= '0;
    end else if (resent_valid_i) begin
      resume_first_q[resent_stream_i[EP_W-1:0]] <= CORE_W'(resent_stream_i[STREAM_W-1:EP_W] + 1'b1);
    end
  end

  // walk over the cores of one endpoint
  logic                 walk_q;
  thr_ctx_op_e          walk_op_q;
  logic [     EP_W-1:0] walk_peer_q;
  logic [   CORE_W-1:0] walk_core_q;
  logic [   CORE_W-1:0] walk_first_q;
  logic [NUM_CORES-1:0] walk_left_q;
  logic                 walk_last;
  logic                 walk_abort;
  logic                 walk_live;
  logic                 walk_step;
  logic                 restart_take;
  logic                 silent_take;
  logic                 resume_take;

  // A resume walk whose endpoint has ended a block stops one cycle after the end, from a register
  // because the end comes late from the RNR compare. The end notes a full walk, and the entries
  // this one has queued, the one issued in the cycle of the end included, are dropped as stale by
  // the new-data queue, so no packet is sent twice.
  // The end of the walk's own endpoint, for a resume walk only, is picked before the register, so
  // that the operation offer to the contexts sees one flop and not a mux over the endpoints.
  logic [NUM_ENDPOINTS-1:0] ended_q;
  logic                     walk_ended_q;
  logic                     walk_ended_d;
  logic                     walk_d;
  logic                     walk_live_q;

  always_comb begin
    if (restart_take || silent_take) begin
      walk_ended_d = 1'b0;
    end else if (resume_take) begin
      walk_ended_d = ended[resume_peer];
    end else begin
      walk_ended_d = (walk_op_q == OP_RESUME) && ended[walk_peer_q];
    end
    if (restart_take || silent_take || resume_take) begin
      walk_d = 1'b1;
    end else if (walk_step) begin
      walk_d = !walk_last;
    end else if (walk_abort) begin
      walk_d = 1'b0;
    end else begin
      walk_d = walk_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= '0;
      walk_ended_q <= 1'b0;
      walk_live_q <= 1'b0;
    end else begin
      ended_q <= ended;
      walk_ended_q <= walk_ended_d;
      // the walk offers an operation from this one flop
      walk_live_q <= walk_d && !walk_ended_d;
    end
  end

  assign ended_o = ended_q;
  assign walk_last = CORE_W'(walk_core_q + 1'b1) == walk_first_q;
  assign walk_abort = walk_q && walk_ended_q;
  assign walk_live = walk_live_q;
  assign walk_step = walk_live && op_ready_i;
  assign restart_ready_o = enable_i && !walk_q;
  assign restart_take = restart_valid_i && restart_ready_o;
  // a silence walk waits until the record of the last one has been logged
  assign silent_take = enable_i && !walk_q && !restart_valid_i && silent_valid_i && !silent_hold_i;
  assign resume_take = enable_i && !walk_q && !restart_valid_i && !silent_take && resume_any;
  assign silent_take_o = silent_take;

  always_comb begin
    resume_d = resume_q | ended | rnr_resend;
    if (resume_take) begin
      resume_d[resume_peer] = ended[resume_peer] || rnr_resend[resume_peer];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_q <= '0;
      walk_q <= 1'b0;
      walk_op_q <= OP_NONE;
      walk_peer_q <= '0;
      walk_core_q <= '0;
      walk_first_q <= '0;
      walk_left_q <= '0;
    end else begin
      resume_q <= resume_d;
      if (restart_take || silent_take) begin
        walk_q <= 1'b1;
        walk_op_q <= restart_take ? OP_RESTART : OP_SILENT;
        walk_peer_q <= restart_take ? restart_peer_i : silent_peer_i;
        walk_core_q <= '0;
        walk_first_q <= '0;
        walk_left_q <= '1;
      end else if (resume_take) begin
        walk_q <= 1'b1;
        walk_op_q <= OP_RESUME;
        walk_peer_q <= resume_peer;
        walk_core_q <= resume_first_q[resume_peer];
        walk_first_q <= resume_first_q[resume_peer];
        walk_left_q <= '1;
      end else if (walk_step) begin
        walk_q <= !walk_last;
        walk_core_q <= walk_core_q + 1'b1;
        walk_left_q[walk_core_q] <= 1'b0;
      end else if (walk_abort) begin
        walk_q <= 1'b0;
      end
    end
  end

  // walks first, then failures, clears and the rebuild sweep
  always_comb begin
    op_o = '0;
    if (walk_live) begin
      op_o.op = walk_op_q;
      op_o.stream = {walk_core_q, walk_peer_q};
      op_o.last = walk_last;
    end else if (fail_valid) begin
      op_o.op = OP_FAIL;
      op_o.stream = fail_stream;
    end else if (clear_valid) begin
      op_o.op = OP_CLEAR;
      op_o.stream = clear_stream;
    end else begin
      op_o.op = OP_REARM;
      op_o.stream = sweep_stream_q;
    end
  end

  // the sweep op is not offered in the cycle of a flush
  assign op_valid_o = walk_live || fail_valid || clear_valid || sweep_offer_q;
  assign resume_pend_o = resume_q;
  assign walk_resume_o = walk_q && (walk_op_q == OP_RESUME);
  assign walk_peer_o = walk_peer_q;
  assign walk_left_o = walk_left_q;
  assign fail_pop = !walk_live && fail_valid && op_ready_i;
  assign clear_pop = !walk_live && !fail_valid && clear_valid && op_ready_i;
  assign sweep_go = !walk_live && !fail_valid && !clear_valid && sweep_offer_q && op_ready_i;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSUME(clear_has_room, stream_clear_valid_i && enable_i |-> clear_push_ready)
  `THR_ASSERT(fail_has_room, fail_valid_i && enable_i |-> fail_push_ready)
  `THR_ASSUME_PAST(restart_stable, 1,
                   $past(restart_valid_i && !restart_ready_o) |-> restart_valid_i && $stable(restart_peer_i))
  `THR_ASSERT(one_walk, restart_take |-> !walk_q)
  `THR_ASSERT(one_start, $onehot0({restart_take, silent_take, resume_take}))
  `THR_ASSERT(walk_live_copy, walk_live_q == (walk_q && !walk_ended_q))
  `THR_ASSERT(walk_ended_copy,
              walk_q && (walk_op_q == OP_RESUME) |-> walk_ended_q == ended_q[walk_peer_q])
  `THR_ASSERT(sweep_offer_copy, sweep_offer_q == (sweep_q && !rebuild_q))
  `THR_ASSERT_PAST(flush_after_sweep, 1, $past(rebuild_q) |-> !rebuild_q)
  `THR_ASSERT(no_flush_in_sweep, sweep_q && !rebuild_q |-> !rebuild_start)
  for (genvar p = 0; p < NUM_ENDPOINTS; p++) begin : gen_pause_checks
    `THR_ASSERT(pausing_copy, pausing_q[p] == (pause_q[p] != '0))
    `THR_ASSERT(long_copy, long_q[p] == (pause_q[p] > PAUSE_W'(1)))
  end
  `THR_ASSERT_KNOWN(op_known, op_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
