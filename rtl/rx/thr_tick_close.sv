`include "thr_assert.svh"

module thr_tick_close
  import thr_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared settings carry every unit's fields, of which only the peer mask and the tick
    // timeout are read here
    input thr_cfg_t              cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [TICK_W-1:0] cur_tick_i,

    // newest applied tick per peer
    input logic [NUM_ENDPOINTS-1:0]             applied_valid_i,
    input logic [NUM_ENDPOINTS-1:0][TICK_W-1:0] applied_tick_i,
    input logic [NUM_ENDPOINTS-1:0]             restart_mask_i,

    // closure
    input  logic          [NUM_ENDPOINTS-1:0] peer_blocked_i,
    input  logic          [       TICK_W-1:0] blocked_tick_i,
    input  logic                              unstreamed_i,
    output logic                              drain_o,
    output thr_tick_opt_t                     closed_o,
    output logic                              closed_error_o,

    // peer failure
    output logic [NUM_ENDPOINTS-1:0] peer_failed_o,
    output logic                     peer_fail_o,

    // error records
    input  logic                    ecc_unc_i,
    input  logic         [EP_W-1:0] ecc_peer_i,
    output logic                    err_valid_o,
    input  logic                    err_ready_i,
    output thr_err_rec_t            err_rec_o
);

  localparam int unsigned TimeoutW = 24;

  // closure of the tick before the one being released
  logic          [NUM_ENDPOINTS-1:0]             fail_log_q;
  logic          [NUM_ENDPOINTS-1:0][TICK_W-1:0] fail_tick_q;
  logic          [NUM_ENDPOINTS-1:0]             peer_closed;
  logic          [NUM_ENDPOINTS-1:0]             waited;
  logic          [NUM_ENDPOINTS-1:0]             failed_q;
  logic          [NUM_ENDPOINTS-1:0]             fail_now;
  logic          [NUM_ENDPOINTS-1:0]             release_due_q;
  logic          [NUM_ENDPOINTS-1:0]             release_due;
  logic          [NUM_ENDPOINTS-1:0]             rejoin;
  logic          [NUM_ENDPOINTS-1:0]             still_failed;
  logic          [       TICK_W-1:0]             wait_tick_q;
  logic          [       TICK_W-1:0]             lag_tick;
  logic                                          judged_moved;
  logic                                          all_closed;
  logic                                          reached;
  logic                                          drain_q;
  thr_tick_opt_t                                 closed_q;
  logic                                          closed_error_q;

  always_comb begin
    for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
      peer_closed[peer] = applied_valid_i[peer] &&
          !tick_before(applied_tick_i[peer], blocked_tick_i) && !peer_blocked_i[peer];
    end
  end

  // A failed peer rejoins once the bin its failure released has been released and it has applied
  // a tick-close newer than the tick it failed on and at most one tick behind the tick judged.
  // Waiting for its own close of the judged tick would race with the other peers, whose closes
  // release the bin first. An earlier rejoin would let a busy streamer keep the bin of the failure
  // waiting for another whole timeout, and again after each one. The release shows as the judged
  // tick moving on, and the rejoin counts from that cycle, so the next bin waits for the peer from
  // its first judgement.
  assign lag_tick = blocked_tick_i - 1'b1;
  assign judged_moved = blocked_tick_i != wait_tick_q;
  assign release_due = judged_moved ? '0 : release_due_q;

  always_comb begin
    for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
      rejoin[peer] = failed_q[peer] && !release_due[peer] && applied_valid_i[peer] &&
          tick_before(fail_tick_q[peer], applied_tick_i[peer]) &&
          !tick_before(applied_tick_i[peer], lag_tick);
    end
  end

  assign still_failed = failed_q & ~rejoin;
  assign waited = cfg_i.peer_mask & ~still_failed;
  assign all_closed = &(peer_closed | ~waited);
  assign reached = tick_before(blocked_tick_i, cur_tick_i);

  // The reorder buffer may release only after the events of every accepted packet have been
  // handed over. Under steady traffic that never happens by itself, so new data is held back
  // while a reached tick waits only for the streamer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_q <= '0;
      closed_error_q <= 1'b0;
      drain_q <= 1'b0;
    end else begin
      closed_q.valid <= all_closed && !unstreamed_i;
      closed_q.tick <= blocked_tick_i;
      closed_error_q <= |(still_failed & cfg_i.peer_mask & ~peer_closed);
      drain_q <= all_closed && unstreamed_i && reached;
    end
  end

  assign closed_o = closed_q;
  assign closed_error_o = closed_error_q;
  assign drain_o = drain_q;

  // tick timeout
  // The count restarts for each tick judged, so a tick that waited behind an earlier one gets the
  // whole timeout from the release of that one.
  logic [TimeoutW-1:0] wait_count_q;
  logic                waiting;
  logic                expired;
  logic                fail_pulse_q;

  assign waiting  = reached && !all_closed && wait_tick_q == blocked_tick_i;
  // A zero timeout turns failure off, but the count still runs and saturates. A timeout written
  // below a count that has already passed it then fails the peers at once.
  assign expired  = waiting && cfg_i.tick_timeout != '0 && wait_count_q >= cfg_i.tick_timeout;
  assign fail_now = expired ? waited & ~peer_closed : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
      wait_tick_q <= '0;
      failed_q <= '0;
      release_due_q <= '0;
      fail_pulse_q <= 1'b0;
    end else begin
      wait_tick_q <= blocked_tick_i;
      if (!waiting) begin
        wait_count_q <= '0;
      end else if (!expired && wait_count_q != '1) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
      // a cleared mask bit or a restart clears the flag as well
      failed_q <= (still_failed | fail_now) & cfg_i.peer_mask & ~restart_mask_i;
      release_due_q <= release_due | fail_now;
      fail_pulse_q <= fail_now != '0;
    end
  end

  assign peer_failed_o = failed_q;
  assign peer_fail_o   = fail_pulse_q;

  // failure records, one per peer, wait for the log
  logic            log_valid;
  logic [EP_W-1:0] log_peer;
  logic            log_take;

  thr_rx_scan #(
      .ENTRIES(NUM_ENDPOINTS),
      .GROUP  (8)
  ) u_fail_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pending_i    (fail_log_q),
      .cand_valid_o (log_valid),
      .cand_o       (log_peer),
      // verilator lint_off PINCONNECTEMPTY
      .group_valid_o(),
      // verilator lint_on PINCONNECTEMPTY
      .take_i       (log_take)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_log_q <= '0;
    end else begin
      fail_log_q <= (fail_log_q & ~(log_take ? NUM_ENDPOINTS'(1) << log_peer : '0)) | fail_now;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_tick_q <= '0;
    end else begin
      for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
        if (fail_now[peer]) fail_tick_q[peer] <= blocked_tick_i;
      end
    end
  end

  // uncorrectable row words are logged against their peer, ahead of failure records
  logic         ecc_pend_q;
  thr_err_rec_t ecc_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_pend_q <= 1'b0;
      ecc_rec_q  <= '0;
    end else begin
      if (ecc_pend_q && err_ready_i) begin
        ecc_pend_q <= 1'b0;
      end
      if (ecc_unc_i && (!ecc_pend_q || err_ready_i)) begin
        ecc_pend_q <= 1'b1;
        ecc_rec_q.cause <= ERR_CTX_ECC;
        ecc_rec_q.id <= LOG_ID_W'(ecc_peer_i);
        ecc_rec_q.tick <= cur_tick_i;
      end
    end
  end

  assign log_take = log_valid && !ecc_pend_q && err_ready_i;
  assign err_valid_o = ecc_pend_q || log_valid;

  always_comb begin
    err_rec_o = ecc_rec_q;
    if (!ecc_pend_q) begin
      err_rec_o.cause = ERR_PEER_TIMEOUT;
      err_rec_o.id = LOG_ID_W'(log_peer);
      err_rec_o.tick = fail_tick_q[log_peer];
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_PAST(closed_only_when_all_closed, 1, closed_o.valid |-> $past(all_closed))
  `THR_ASSERT_PAST(error_only_with_failure, 1, closed_error_o |-> $past(failed_q != '0))
  `THR_ASSERT(fail_only_waited, (fail_now & ~waited) == '0)
  `THR_ASSERT_PAST(closed_only_when_streamed, 1, closed_o.valid |-> $past(!unstreamed_i))
  `THR_COVER(peer_failed, fail_now != '0)
  `THR_COVER(peer_rejoined, rejoin != '0)
  `THR_COVER(rejoined_at_release, (rejoin & release_due_q) != '0)
  // verilator lint_on SYNCASYNCNET

endmodule
