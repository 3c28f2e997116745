`include "thr_assert.svh"

module thr_tick_tracker
  import thr_pkg::*;
  import thr_rx_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic                  init_done_o,
    input  thr_cfg_t              cfg_i,
    input  logic     [TICK_W-1:0] cur_tick_i,

    // tick-close records from the control drain
    input  logic                      tc_hdr_valid_i,
    input  thr_rx_tc_hdr_t            tc_hdr_i,
    input  logic                      tc_row_valid_i,
    input  thr_rx_tc_row_t            tc_row_i,
    output logic                      tc_lock_valid_o,
    output logic           [EP_W-1:0] tc_lock_peer_o,
    input  logic [NUM_ENDPOINTS-1:0]  pair_up_i,

    // requirement writes into the receive contexts
    output logic                req_valid_o,
    input  logic                req_ready_i,
    output logic [RX_CTX_W-1:0] req_ctx_o,
    output logic [   SEQ_W-1:0] req_seq_o,
    input  logic                req_done_i,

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

    // pair restart by resync
    input  logic            restart_valid_i,
    input  logic [EP_W-1:0] restart_peer_i,
    output logic            restart_done_o,

    // tick-close acknowledgment state
    output thr_tick_opt_t [NUM_ENDPOINTS-1:0] tc_newest_o,
    output logic          [NUM_ENDPOINTS-1:0] tc_ack_due_o,
    input  logic          [NUM_ENDPOINTS-1:0] tc_ack_clear_i,

    // status
    output logic         ecc_cor_o,
    output logic         ecc_unc_o,
    output logic         err_valid_o,
    input  logic         err_ready_i,
    output thr_err_rec_t err_rec_o,
    input  thr_inject_t  inject_i,
    output logic         inject_done_o
);

  localparam int unsigned InflightW = 3;
  localparam int unsigned SlotW = $clog2(SLOT_SEQS);

  typedef enum logic [2:0] {
    TRACK_IDLE,
    TRACK_SELECT,
    TRACK_LOAD,
    TRACK_WALK,
    TRACK_FINISH
  } track_state_e;

  // newest applied tick per peer
  logic         [NUM_ENDPOINTS-1:0]                applied_valid_q;
  logic         [NUM_ENDPOINTS-1:0][   TICK_W-1:0] applied_tick_q;
  logic         [NUM_ENDPOINTS-1:0]                ack_due_q;

  // pending records, the sequences sit in the row RAM
  logic         [NUM_ENDPOINTS-1:0]                pend_valid_q;
  logic         [NUM_ENDPOINTS-1:0][   TICK_W-1:0] pend_tick_q;
  logic         [NUM_ENDPOINTS-1:0][MAX_CORES-1:0] pend_mask_q;
  logic                                            copy_keep_q;
  logic         [         EP_W-1:0]                copy_peer_q;

  track_state_e                                    state_q;
  logic         [         EP_W-1:0]                work_peer_q;
  logic         [       TICK_W-1:0]                work_tick_q;
  logic         [    MAX_CORES-1:0]                work_mask_q;
  logic         [       TC_ROW_W:0]                work_rows_q;
  logic         [       TC_ROW_W:0]                read_count_q;
  logic         [       TC_ROW_W:0]                load_count_q;
  logic                                            read_back_q;
  logic         [     TC_ROW_W-1:0]                read_row_q;
  logic         [ MAX_TC_FLITS-1:0][   FLIT_W-1:0] work_seqs_q;
  logic         [          SlotW:0]                slot_q;
  logic         [    InflightW-1:0]                inflight_q;
  logic                                            select_stale_q;

  // restart of one peer
  logic         [NUM_ENDPOINTS-1:0]                restart_mask;
  logic                                            restart_work;

  assign restart_mask = restart_valid_i ? NUM_ENDPOINTS'(1) << restart_peer_i : '0;
  assign restart_work = restart_valid_i && restart_peer_i == work_peer_q;

  // incoming records, registered
  // The drain's buffer read and the keep decision do not fit one cycle together.
  logic           hdr_valid_q;
  thr_rx_tc_hdr_t hdr_q;
  logic           row_valid_q;
  thr_rx_tc_row_t row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= 1'b0;
      hdr_q <= '0;
      row_valid_q <= 1'b0;
      row_q <= '0;
    end else begin
      hdr_valid_q <= tc_hdr_valid_i;
      row_valid_q <= tc_row_valid_i;
      if (tc_hdr_valid_i) hdr_q <= tc_hdr_i;
      if (tc_row_valid_i) row_q <= tc_row_i;
    end
  end

  // keep decision in two stages
  // The tick is compared with every peer's ticks in the first cycle, and the peer selects its
  // result bits in the second, because compare, select and write together missed timing at full
  // size. Rows take the same extra cycle, so they still follow the keep of their header. Every
  // update that lands at the end of the compare cycle for the same peer is forwarded but a pick,
  // so that a header is judged against the record picked in that cycle as well.
  logic                               check_valid_q;
  thr_rx_tc_hdr_t                     check_q;
  logic                               check_row_valid_q;
  thr_rx_tc_row_t                     check_row_q;
  logic           [NUM_ENDPOINTS-1:0] after_applied;
  logic           [NUM_ENDPOINTS-1:0] after_pending;
  logic           [NUM_ENDPOINTS-1:0] after_applied_q;
  logic           [NUM_ENDPOINTS-1:0] after_pending_q;
  logic           [       TICK_W-1:0] copy_tick_q;

  always_comb begin
    for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
      after_applied[peer] = !applied_valid_q[peer] || tick_before(applied_tick_q[peer], hdr_q.tick);
      after_pending[peer] = !pend_valid_q[peer] || tick_before(pend_tick_q[peer], hdr_q.tick);
    end
  end

  // updates at the end of the compare cycle
  logic row_sets_pending;
  logic finish_applies;

  assign row_sets_pending = check_row_valid_q && copy_keep_q && check_row_q.last &&
      !restart_mask[copy_peer_q];
  assign finish_applies = state_q == TRACK_FINISH && inflight_q == '0;

  logic fwd_restart_q;
  logic fwd_row_q;
  logic fwd_row_newer_q;
  logic fwd_check_q;
  logic fwd_check_open_q;
  logic fwd_finish_q;
  logic fwd_finish_newer_q;
  logic hdr_up_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_q <= '0;
      check_row_valid_q <= 1'b0;
      check_row_q <= '0;
      after_applied_q <= '0;
      after_pending_q <= '0;
      fwd_restart_q <= 1'b0;
      fwd_row_q <= 1'b0;
      fwd_row_newer_q <= 1'b0;
      fwd_check_q <= 1'b0;
      fwd_check_open_q <= 1'b0;
      fwd_finish_q <= 1'b0;
      fwd_finish_newer_q <= 1'b0;
      hdr_up_q <= 1'b0;
    end else begin
      check_valid_q <= hdr_valid_q;
      check_row_valid_q <= row_valid_q;
      if (row_valid_q) check_row_q <= row_q;
      if (hdr_valid_q) begin
        check_q <= hdr_q;
        after_applied_q <= after_applied;
        after_pending_q <= after_pending;
        fwd_restart_q <= restart_valid_i && restart_peer_i == hdr_q.peer;
        fwd_row_q <= row_sets_pending && copy_peer_q == hdr_q.peer;
        fwd_row_newer_q <= tick_before(copy_tick_q, hdr_q.tick);
        fwd_check_q <= check_valid_q && check_q.peer == hdr_q.peer;
        fwd_check_open_q <= !check_q.last || tick_before(check_q.tick, hdr_q.tick);
        fwd_finish_q <= finish_applies && work_peer_q == hdr_q.peer;
        fwd_finish_newer_q <= tick_before(work_tick_q, hdr_q.tick);
        hdr_up_q <= pair_up_i[hdr_q.peer];
      end
    end
  end

  // A header of the same peer in the second stage during the compare cycle counts only if it
  // was kept, which copy_keep_q holds by now. A last row and such a header never meet in one
  // cycle, because a record's rows come before the next header.
  logic [EP_W-1:0] hdr_peer;
  logic            hdr_keep;
  logic            keep_applied;
  logic            keep_pending;

  assign hdr_peer = check_q.peer;

  always_comb begin
    if (fwd_restart_q) begin
      keep_applied = 1'b1;
      keep_pending = 1'b1;
    end else begin
      keep_applied = fwd_finish_q ? fwd_finish_newer_q : after_applied_q[hdr_peer];
      if (fwd_row_q) keep_pending = fwd_row_newer_q;
      else if (fwd_check_q && copy_keep_q) keep_pending = fwd_check_open_q;
      else keep_pending = after_pending_q[hdr_peer];
    end
  end

  // A tick-close taken while the pair is down can belong to the peer's run before the next
  // handshake, which may restart only the peer's side. It is acknowledged but never kept, so
  // the acknowledgment names no tick of it and the peer sends it again once the pair is up.
  assign hdr_keep = !restart_mask[hdr_peer] && hdr_up_q && keep_applied && keep_pending;

  // records that may be applied
  // A record waits while the applied one still covers the judged tick, because its higher
  // requirements would make that tick wait for packets of later ticks. The peer applied in the
  // cycle before is masked, because its ready bit was computed from its older tick.
  logic [NUM_ENDPOINTS-1:0] pend_ready_q;
  logic [NUM_ENDPOINTS-1:0] applied_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_ready_q   <= '0;
      applied_mask_q <= '0;
    end else begin
      for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
        pend_ready_q[peer] <= !applied_valid_q[peer] ||
            tick_before(applied_tick_q[peer], blocked_tick_i);
      end
      applied_mask_q <= finish_applies ? NUM_ENDPOINTS'(1) << work_peer_q : '0;
    end
  end

  // pick among pending peers
  // The picked peer is registered, and its record is read in the select cycle. A record that
  // was replaced in the pick cycle is left for the next pick.
  logic                pick_valid;
  logic [    EP_W-1:0] pick_peer;
  logic                pick;
  logic                select_newer;
  logic [LISTED_W-1:0] select_listed;

  thr_rx_scan #(
      .ENTRIES(NUM_ENDPOINTS),
      .GROUP  (8)
  ) u_pick (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pending_i    (pend_valid_q & pend_ready_q & ~applied_mask_q),
      .cand_valid_o (pick_valid),
      .cand_o       (pick_peer),
      // verilator lint_off PINCONNECTEMPTY
      .group_valid_o(),
      // verilator lint_on PINCONNECTEMPTY
      .take_i       (pick)
  );

  assign pick = state_q == TRACK_IDLE && pick_valid;
  assign select_newer = !applied_valid_q[work_peer_q] || tick_before(
      applied_tick_q[work_peer_q], pend_tick_q[work_peer_q]
  );
  assign select_listed = LISTED_W'($countones(pend_mask_q[work_peer_q]));

  // The lock covers the select and load cycles. A header kept in the select cycle passed the
  // drain before the lock, so its first row may land in the first read, and the record is left
  // for the next pick instead.
  logic select_replaced;

  assign select_replaced = check_valid_q && hdr_keep && hdr_peer == work_peer_q;

  // row RAM
  logic                 ram_rd_req;
  logic [TC_ADDR_W-1:0] ram_rd_addr;
  logic [   FLIT_W-1:0] ram_rd_data;
  logic                 ram_wr_req;
  logic [TC_ADDR_W-1:0] ram_wr_addr;
  logic                 ram_cor;
  logic                 ram_unc;
  // verilator lint_off UNUSEDSIGNAL
  // an error is logged against the peer, not the row
  logic [TC_ADDR_W-1:0] ram_err_addr;
  // verilator lint_on UNUSEDSIGNAL

  assign ram_rd_req  = state_q == TRACK_LOAD && read_count_q < work_rows_q;
  assign ram_rd_addr = {work_peer_q, TC_ROW_W'(read_count_q)};
  assign ram_wr_req  = check_row_valid_q && copy_keep_q;
  assign ram_wr_addr = {copy_peer_q, check_row_q.row};

  thr_ecc_ram #(
      .WORDS   (TC_WORDS),
      .WIDTH   (FLIT_W),
      .TWO_PORT(1)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(init_done_o),
      .rd_req_i   (ram_rd_req),
      .rd_addr_i  (ram_rd_addr),
      .rd_data_o  (ram_rd_data),
      .wr_req_i   (ram_wr_req),
      .wr_addr_i  (ram_wr_addr),
      .wr_data_i  (check_row_q.data),
      .err_cor_o  (ram_cor),
      .err_unc_o  (ram_unc),
      .err_addr_o (ram_err_addr),
      .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_TICK_REQ),
      .inj_two_i  (inject_i.two_bits),
      .inj_done_o (inject_done_o)
  );

  // record store
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      pend_tick_q <= '0;
      pend_mask_q <= '0;
      copy_keep_q <= 1'b0;
      copy_peer_q <= '0;
      copy_tick_q <= '0;
      ack_due_q <= '0;
    end else begin
      ack_due_q <= ack_due_q & ~tc_ack_clear_i & ~restart_mask;
      if (pick) begin
        pend_valid_q[pick_peer] <= 1'b0;
      end
      if (check_valid_q) begin
        ack_due_q[hdr_peer] <= 1'b1;
        copy_keep_q <= hdr_keep;
        copy_peer_q <= hdr_peer;
        if (hdr_keep) begin
          pend_valid_q[hdr_peer] <= check_q.last;
          pend_tick_q[hdr_peer] <= check_q.tick;
          pend_mask_q[hdr_peer] <= check_q.mask;
          copy_tick_q <= check_q.tick;
        end
      end
      if (row_sets_pending) begin
        pend_valid_q[copy_peer_q] <= 1'b1;
      end
      // a record that waited is acknowledged once applied, not only at the next header
      if (finish_applies && !restart_work) begin
        ack_due_q[work_peer_q] <= 1'b1;
      end
      // a header in this cycle already left out a restarted peer, and its rows are the next
      if (restart_valid_i) begin
        pend_valid_q[restart_peer_i] <= 1'b0;
        if (!check_valid_q && copy_peer_q == restart_peer_i) copy_keep_q <= 1'b0;
      end
    end
  end

  // work off one record: load its rows, write each listed core, then apply the tick
  logic [MAX_CORES-1:0] low_bit;
  logic [CORE_W-1:0]    low_core;

  always_comb begin
    low_core = '0;
    for (int core = NUM_CORES - 1; core >= 0; core--) begin
      if (work_mask_q[core]) low_core = CORE_W'(core);
    end
  end

  assign low_bit = MAX_CORES'(1) << low_core;
  // A restart of the peer stops its writes from the start pulse on, so no requirement from before
  // the restart lands behind the contexts' clearing.
  assign req_valid_o = state_q == TRACK_WALK && work_mask_q != '0 && !restart_work;
  assign req_ctx_o = {work_peer_q, low_core};
  assign req_seq_o = work_seqs_q[slot_q[SlotW-1:3]][slot_q[2:0]*SEQ_W+:SEQ_W];
  assign tc_lock_valid_o = state_q inside {TRACK_SELECT, TRACK_LOAD};
  assign tc_lock_peer_o = work_peer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TRACK_IDLE;
      work_peer_q <= '0;
      select_stale_q <= 1'b0;
      work_tick_q <= '0;
      work_mask_q <= '0;
      work_rows_q <= '0;
      read_count_q <= '0;
      load_count_q <= '0;
      read_back_q <= 1'b0;
      read_row_q <= '0;
      work_seqs_q <= '0;
      slot_q <= '0;
      applied_valid_q <= '0;
      applied_tick_q <= '0;
    end else begin
      read_back_q <= ram_rd_req;
      read_row_q  <= TC_ROW_W'(read_count_q);
      if (read_back_q) begin
        work_seqs_q[read_row_q] <= ram_rd_data;
        load_count_q <= load_count_q + 1'b1;
      end
      unique case (state_q)
        TRACK_IDLE: begin
          if (pick) begin
            work_peer_q <= pick_peer;
            select_stale_q <= check_valid_q && hdr_keep && hdr_peer == pick_peer ||
                restart_mask[pick_peer];
            state_q <= TRACK_SELECT;
          end
        end
        TRACK_SELECT: begin
          // the record is taken whatever the check, so only the state waits for the compare
          work_tick_q <= pend_tick_q[work_peer_q];
          work_mask_q <= pend_mask_q[work_peer_q];
          work_rows_q <= (TC_ROW_W + 1)'((select_listed + LISTED_W'(7)) >> 3);
          read_count_q <= '0;
          load_count_q <= '0;
          slot_q <= '0;
          if (select_stale_q || select_replaced || !select_newer) begin
            state_q <= TRACK_IDLE;
          end else if (pend_mask_q[work_peer_q] == '0) begin
            state_q <= TRACK_FINISH;
          end else begin
            state_q <= TRACK_LOAD;
          end
        end
        TRACK_LOAD: begin
          if (ram_rd_req) begin
            read_count_q <= read_count_q + 1'b1;
          end
          // a record with an uncorrectable row is dropped before any write, and the peer sends
          // the tick-close again because its tick is not acknowledged
          if (read_back_q && ram_unc) begin
            state_q <= TRACK_IDLE;
          end else if (read_back_q && load_count_q + 1'b1 == work_rows_q) begin
            state_q <= TRACK_WALK;
          end
        end
        TRACK_WALK: begin
          if (work_mask_q == '0) begin
            state_q <= TRACK_FINISH;
          end else if (req_ready_i) begin
            work_mask_q <= work_mask_q & ~low_bit;
            slot_q <= slot_q + 1'b1;
          end
        end
        default: begin
          if (inflight_q == '0) begin
            applied_valid_q[work_peer_q] <= 1'b1;
            applied_tick_q[work_peer_q] <= work_tick_q;
            state_q <= TRACK_IDLE;
          end
        end
      endcase
      if (restart_valid_i) begin
        applied_valid_q[restart_peer_i] <= 1'b0;
        if (state_q != TRACK_IDLE && restart_work) begin
          state_q <= TRACK_IDLE;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(req_valid_o && req_ready_i) - InflightW'(req_done_i);
    end
  end

  assign tc_ack_due_o = ack_due_q;

  always_comb begin
    for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
      tc_newest_o[peer].valid = applied_valid_q[peer];
      tc_newest_o[peer].tick  = applied_tick_q[peer];
    end
  end

  // closure, peer failure and error records
  logic [EP_W-1:0] ram_err_peer;

  assign ram_err_peer = ram_err_addr[TC_ADDR_W-1:TC_ROW_W];
  assign ecc_cor_o = ram_cor;
  assign ecc_unc_o = ram_unc;

  thr_tick_close u_close (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .cur_tick_i     (cur_tick_i),
      .applied_valid_i(applied_valid_q),
      .applied_tick_i (applied_tick_q),
      .restart_mask_i (restart_mask),
      .peer_blocked_i (peer_blocked_i),
      .blocked_tick_i (blocked_tick_i),
      .unstreamed_i   (unstreamed_i),
      .drain_o        (drain_o),
      .closed_o       (closed_o),
      .closed_error_o (closed_error_o),
      .peer_failed_o  (peer_failed_o),
      .peer_fail_o    (peer_fail_o),
      .ecc_unc_i      (ram_unc),
      .ecc_peer_i     (ram_err_peer),
      .err_valid_o    (err_valid_o),
      .err_ready_i    (err_ready_i),
      .err_rec_o      (err_rec_o)
  );

  // restart clearing takes the start cycle only
  logic restart_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_done_q <= 1'b0;
    end else begin
      restart_done_q <= restart_valid_i;
    end
  end

  assign restart_done_o = restart_done_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(no_write_after_restart,
              req_valid_o |-> !(restart_valid_i && restart_peer_i == work_peer_q))
  // five operations fit in the context pipeline, issue through write back
  `THR_ASSERT(inflight_bound, inflight_q <= InflightW'(5))
  `THR_ASSERT(done_only_inflight, req_done_i |-> inflight_q != '0)
  `THR_ASSERT(rows_only_copying,
              ram_wr_req |-> !(state_q == TRACK_LOAD && work_peer_q == copy_peer_q))
  `THR_ASSERT(
      applied_only_grows,
      state_q == TRACK_FINISH && inflight_q == '0 && applied_valid_q[work_peer_q] |-> tick_before(
      applied_tick_q[work_peer_q], work_tick_q))
  // a restart of the walked peer withdraws the request, which then never transfers
  `THR_ASSERT_PAST(req_handshake_hold, 1,
                   $past(req_valid_o && !req_ready_i) |-> req_valid_o || restart_work)
  `THR_ASSERT_PAST(req_handshake_stable, 1,
                   $past(req_valid_o && !req_ready_i) |-> $stable({req_ctx_o, req_seq_o}) || restart_work)
  `THR_COVER(replaced_pending, check_valid_q && hdr_keep && pend_valid_q[hdr_peer])
  `THR_COVER(stale_record_ignored, check_valid_q && !hdr_keep)
  `THR_COVER(record_ignored_while_down, check_valid_q && !hdr_up_q)
  `THR_COVER(same_peer_back_to_back, check_valid_q && fwd_check_q)
  `THR_COVER(same_peer_after_last_row, check_valid_q && fwd_row_q)
  `THR_COVER(header_during_apply, check_valid_q && fwd_finish_q)
  `THR_COVER(replaced_in_select, state_q == TRACK_SELECT && select_replaced)
  `THR_COVER(replaced_while_picked, state_q == TRACK_SELECT && select_stale_q)
  `THR_COVER(restart_while_working, restart_work && state_q != TRACK_IDLE)
  `THR_COVER(record_dropped_on_error, state_q == TRACK_LOAD && read_back_q && ram_unc)
  `THR_COVER(record_held_for_judged_tick, (pend_valid_q & ~pend_ready_q) != '0)
  `THR_COVER(held_record_replaced,
             check_valid_q && hdr_keep && pend_valid_q[hdr_peer] && !pend_ready_q[hdr_peer])
  // verilator lint_on SYNCASYNCNET

endmodule
