`include "thr_assert.svh"

module thr_send
  import thr_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     init_done_i,
    output logic     init_done_o,
    input  thr_cfg_t cfg_i,

    // slot free list and writes from the assembler
    output logic                      slot_valid_o,
    output logic         [SLOT_W-1:0] slot_id_o,
    input  logic                      slot_take_i,
    input  logic                      row_wr_valid_i,
    output logic                      row_wr_ready_o,
    input  thr_row_wr_t               row_wr_i,
    input  logic                      desc_wr_valid_i,
    output logic                      desc_wr_ready_o,
    input  thr_desc_wr_t              desc_wr_i,

    // close queue
    input  logic       close_valid_i,
    output logic       close_ready_o,
    input  thr_close_t close_i,
    input  logic [1:0] close_new_i,

    // acknowledgments from the receive side
    input  logic        ack_valid_i,
    output logic        ack_ready_o,
    input  thr_ack_in_t ack_i,

    // transmit queues
    output logic           newq_valid_o,
    input  logic           newq_ready_i,
    output thr_txq_entry_t newq_o,
    output logic           retxq_valid_o,
    input  logic           retxq_ready_i,
    output thr_txq_entry_t retxq_o,

    // packet read for the framer
    input  logic                       rd_req_valid_i,
    output logic                       rd_req_ready_o,
    input  logic          [SLOT_W-1:0] rd_req_slot_i,
    output logic                       rd_info_valid_o,
    input  logic                       rd_info_ready_i,
    output thr_pkt_info_t              rd_info_o,
    output logic                       rd_flit_valid_o,
    input  logic                       rd_flit_ready_i,
    output logic          [FLIT_W-1:0] rd_flit_o,

    // tick-close support
    output logic                chg_valid_o,
    output logic [STREAM_W-1:0] chg_stream_o,
    output logic                mark_valid_o,
    output logic [  TICK_W-1:0] mark_tick_o,
    input  logic                seq_rd_valid_i,
    output logic                seq_rd_ready_o,
    input  logic [STREAM_W-1:0] seq_rd_stream_i,
    input  logic [  TICK_W-1:0] seq_rd_tick_i,
    input  logic                seq_rd_busy_i,
    output logic                seq_rsp_valid_o,
    output logic [   SEQ_W-1:0] seq_rsp_seq_o,

    // pauses, pair state, software clears and pair restarts
    input  logic                                  rnr_valid_i,
    input  thr_rnr_in_t                           rnr_i,
    input  thr_pair_t     [NUM_ENDPOINTS-1:0]     pair_i,
    input  logic          [NUM_ENDPOINTS-1:0]     restarting_i,
    input  logic                                  stream_clear_valid_i,
    input  logic          [     STREAM_W-1:0]     stream_clear_stream_i,
    input  logic                                  restart_valid_i,
    output logic                                  restart_ready_o,
    input  logic          [         EP_W-1:0]     restart_peer_i,
    output logic                                  restart_done_o,

    // stream skips for the control generator
    output logic          skip_valid_o,
    input  logic          skip_ready_i,
    output thr_skip_req_t skip_o,

    // status
    output logic         [SLOT_W:0] free_slots_o,
    output thr_close_gate_t         close_gate_o,
    input  logic     [STREAM_W-1:0] win_stream_i,
    input  logic                    win_keep_i,
    output logic                    win_open_o,
    output logic                    timeout_o,
    output logic                    paused_expiry_o,
    output logic      [NEVENTS_W-1:0] fail_drop_o,
    output logic                    stream_fail_o,
    output logic                    ep_silent_o,
    output logic                    ecc_cor_o,
    output logic                    ecc_unc_o,
    output logic                    err_valid_o,
    output thr_err_rec_t            err_rec_o,
    output logic [ERR_LOST_W-1:0]   err_lost_o,
    input  thr_inject_t             inject_i,
    output logic                    inject_done_o
);
  import thr_send_pkg::*;

  logic ctx_init_done;
  logic buf_init_done;
  logic wheel_init_done;

  assign init_done_o = ctx_init_done && buf_init_done && wheel_init_done;

  // directory and free list
  logic                          below_mark;
  logic                          slots_low;
  thr_close_wr_t                 close_wr;
  thr_match_req_t                match;
  logic                          admit_req;
  logic                          admit_resume;
  logic                          admit_wait;
  logic                          admit_paused;
  logic                          admit_exempt_hold;
  logic                          admit_exempt_ok;
  logic                          admit_first;
  logic                          hold;
  logic           [  SLOT_W-1:0] hold_slot;
  logic                          peer_evt;
  logic           [    EP_W-1:0] peer_evt_peer;
  logic                          peer_evt_blocked;
  logic                          peer_evt_exempt;
  thr_tick_evt_t                 tick_evt;
  logic      [NUM_ENDPOINTS-1:0][TICK_W-1:0] release_tick;
  logic      [NUM_ENDPOINTS-1:0] exempt_ok;
  logic      [NUM_ENDPOINTS-1:0] blocked;
  logic      [NUM_ENDPOINTS-1:0] paused;
  logic      [NUM_ENDPOINTS-1:0] quiet;
  logic      [NUM_ENDPOINTS-1:0] pair_up;
  logic      [NUM_ENDPOINTS-1:0] resume_pend;
  logic      [NUM_ENDPOINTS-1:0] ended;
  logic                          release_valid;
  logic           [  SLOT_W-1:0] release_slot;
  logic           [NFLITS_W-1:0] release_nflits;
  logic                          release_take;
  logic                          walk_resume;
  logic           [    EP_W-1:0] walk_peer;
  logic           [NUM_CORES-1:0] walk_left;
  logic                          resent_valid;
  logic           [STREAM_W-1:0] resent_stream;
  logic                          ack_drop;
  logic                          ctx_ack_ready;
  logic           [STREAM_W-1:0] admit_stream;
  logic           [   SEQ_W-1:0] admit_seq;
  logic                          admit_hit;
  logic           [  SLOT_W-1:0] admit_slot;
  logic           [NFLITS_W-1:0] admit_nflits;
  logic                          admit_exempt;
  logic                          admit_renew;
  logic                          admit_in_flight;
  logic                          admit_go;
  logic           [  SLOT_W-1:0] lookup_slot;
  thr_dir_entry_t                lookup;
  logic                          discard;
  logic           [  SLOT_W-1:0] discard_slot;
  logic                          done;
  logic           [  SLOT_W-1:0] done_slot;
  logic           [  SLOT_W-1:0] scan_slot;
  thr_dir_entry_t                scan;
  logic                          ack_free;
  logic           [    EP_W-1:0] ack_free_peer;

  thr_send_dir u_dir (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (init_done_i),
      .slot_valid_o  (slot_valid_o),
      .slot_id_o     (slot_id_o),
      .slot_take_i   (slot_take_i),
      .free_slots_o  (free_slots_o),
      .low_mark_i    (cfg_i.low_mark),
      .below_mark_o  (below_mark),
      .slots_low_o   (slots_low),
      .win_stream_i  (win_stream_i),
      .win_keep_i    (win_keep_i),
      .win_open_o    (win_open_o),
      .close_in_i    (close_valid_i && close_ready_o && !close_i.marker),
      .close_in_nflits_i(close_i.nflits),
      .close_new_i   (close_new_i),
      .close_wr_i    (close_wr),
      .match_i       (match),
      .admit_req_i   (admit_req),
      .admit_resume_i(admit_resume),
      .admit_stream_i(admit_stream),
      .admit_seq_i   (admit_seq),
      .admit_hit_o   (admit_hit),
      .admit_slot_o  (admit_slot),
      .admit_nflits_o(admit_nflits),
      .admit_exempt_o(admit_exempt),
      .admit_renew_o (admit_renew),
      .admit_in_flight_o(admit_in_flight),
      .admit_go_i    (admit_go),
      .admit_wait_i  (admit_wait),
      .admit_paused_i(admit_paused),
      .admit_exempt_hold_i(admit_exempt_hold),
      .admit_exempt_ok_i(admit_exempt_ok),
      .admit_first_i (admit_first),
      .hold_i        (hold),
      .hold_slot_i   (hold_slot),
      .peer_evt_i        (peer_evt),
      .peer_evt_peer_i   (peer_evt_peer),
      .peer_evt_blocked_i(peer_evt_blocked),
      .peer_evt_exempt_i (peer_evt_exempt),
      .tick_evt_i        (tick_evt),
      .release_ok_i      (blocked & pair_up),
      .release_valid_o   (release_valid),
      .release_slot_o    (release_slot),
      .release_nflits_o  (release_nflits),
      .release_take_i    (release_take),
      .retxq_valid_o (retxq_valid_o),
      .retxq_ready_i (retxq_ready_i),
      .retxq_o       (retxq_o),
      .lookup_slot_i (lookup_slot),
      .lookup_o      (lookup),
      .discard_i     (discard),
      .discard_slot_i(discard_slot),
      .done_i        (done),
      .done_slot_i   (done_slot),
      .scan_slot_i   (scan_slot),
      .scan_o        (scan),
      .ack_free_o    (ack_free),
      .ack_free_peer_o(ack_free_peer)
  );

  // send contexts
  logic       [  TIME_W-1:0] now;
  logic                      admit_push;
  thr_admit_t                admit_entry;
  logic       [         3:0] admit_count;
  logic                      ins_valid;
  logic       [STREAM_W-1:0] ins_stream;
  logic       [  TIME_W-1:0] ins_time;
  logic                      ins_space;
  logic                      due_valid;
  logic                      due_ready;
  logic       [STREAM_W-1:0] due_stream;
  logic                      ctx_cor;
  logic                      ctx_inject_done;
  logic                      ctx_unc;
  logic       [STREAM_W-1:0] ctx_err_stream;
  logic                      peer_op_valid;
  logic                      peer_op_ready;
  thr_peer_op_t              peer_op;
  logic                      wheel_cor;
  logic                      wheel_unc;
  logic                      wheel_head_unc;
  logic       [WHEEL_AW-1:0] wheel_head_addr;
  logic       [STREAM_W-1:0] wheel_link_addr;
  logic                      buf_err_valid;
  thr_err_rec_t              buf_err_rec;
  logic                      fail;
  logic                      ecc_fail;
  logic                      rebuild;
  logic                      buf_fail;
  logic       [STREAM_W-1:0] buf_fail_stream;
  logic                      drop_valid;
  logic       [  SLOT_W-1:0] drop_slot;
  logic                      op_err_valid;
  thr_err_rec_t              op_err_rec;

  // An acknowledgment from a peer whose pair is down may be from before its restart, and it is
  // taken and dropped so that it cannot free a slot of the new epoch.
  assign ack_drop = !pair_up[ack_i.stream[EP_W-1:0]];
  assign ack_ready_o = ack_drop ? init_done_i : ctx_ack_ready;

  // endpoint silence
  logic            silent_valid;
  logic [EP_W-1:0] silent_peer;
  logic            silent_take;
  logic            silent_log_q;
  logic [EP_W-1:0] silent_log_peer_q;
  logic            fail_q;

  thr_send_silence u_silence (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .cfg_i          (cfg_i),
      .paused_i       (paused),
      // the fail pulse is aligned with the directory's free, and a failure is no acknowledgment
      .ack_free_i     (ack_free && !fail_q),
      .ack_free_peer_i(ack_free_peer),
      .scan_slot_o    (scan_slot),
      .scan_i         (scan),
      .silent_valid_o (silent_valid),
      .silent_peer_o  (silent_peer),
      .silent_take_i  (silent_take)
  );

  // pauses, pair state and per-peer operations
  thr_send_peer u_peer (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .enable_i             (init_done_i),
      .cfg_i                (cfg_i),
      .rnr_valid_i          (rnr_valid_i),
      .rnr_i                (rnr_i),
      .pair_i               (pair_i),
      .stream_clear_valid_i (stream_clear_valid_i),
      .stream_clear_stream_i(stream_clear_stream_i),
      .restart_valid_i      (restart_valid_i),
      .restart_ready_o      (restart_ready_o),
      .restart_peer_i       (restart_peer_i),
      .fail_valid_i         (buf_fail),
      .fail_stream_i        (buf_fail_stream),
      .rebuild_req_i        (wheel_unc || ecc_fail),
      .rebuild_o            (rebuild),
      .silent_valid_i       (silent_valid),
      .silent_peer_i        (silent_peer),
      .silent_take_o        (silent_take),
      .silent_hold_i        (silent_log_q),
      .blocked_o            (blocked),
      .paused_o             (paused),
      .quiet_o              (quiet),
      .pair_up_o            (pair_up),
      .release_tick_o       (release_tick),
      .exempt_ok_o          (exempt_ok),
      .tick_evt_o           (tick_evt),
      .resume_pend_o        (resume_pend),
      .ended_o              (ended),
      .walk_resume_o        (walk_resume),
      .walk_peer_o          (walk_peer),
      .walk_left_o          (walk_left),
      .resent_valid_i       (resent_valid),
      .resent_stream_i      (resent_stream),
      .peer_evt_valid_o     (peer_evt),
      .peer_evt_peer_o      (peer_evt_peer),
      .peer_evt_blocked_o   (peer_evt_blocked),
      .peer_evt_exempt_o    (peer_evt_exempt),
      .op_valid_o           (peer_op_valid),
      .op_ready_i           (peer_op_ready),
      .op_o                 (peer_op)
  );

  thr_send_ctx u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .init_done_o    (ctx_init_done),
      .cfg_i          (cfg_i),
      .now_i          (now),
      .close_valid_i  (close_valid_i),
      .close_ready_o  (close_ready_o),
      .close_i        (close_i),
      .ack_valid_i    (ack_valid_i && !ack_drop),
      .ack_ready_o    (ctx_ack_ready),
      .ack_i          (ack_i),
      .seq_rd_valid_i (seq_rd_valid_i),
      .seq_rd_ready_o (seq_rd_ready_o),
      .seq_rd_stream_i(seq_rd_stream_i),
      .seq_rd_tick_i  (seq_rd_tick_i),
      .seq_rd_busy_i  (seq_rd_busy_i),
      .due_valid_i    (due_valid),
      .due_ready_o    (due_ready),
      .due_stream_i   (due_stream),
      .peer_op_valid_i(peer_op_valid),
      .peer_op_ready_o(peer_op_ready),
      .peer_op_i      (peer_op),
      .blocked_i      (blocked),
      .quiet_i        (quiet),
      .pair_up_i      (pair_up),
      .pair_i         (pair_i),
      .restarting_i   (restarting_i),
      .release_tick_i (release_tick),
      .exempt_ok_i    (exempt_ok),
      .rebuild_i      (rebuild),
      .resume_pend_i  (resume_pend),
      .walk_resume_i  (walk_resume),
      .walk_peer_i    (walk_peer),
      .walk_left_i    (walk_left),
      .close_wr_o     (close_wr),
      .match_o        (match),
      .admit_push_o   (admit_push),
      .admit_entry_o  (admit_entry),
      .admit_count_i  (admit_count),
      .ins_valid_o    (ins_valid),
      .ins_stream_o   (ins_stream),
      .ins_time_o     (ins_time),
      .ins_space_i    (ins_space),
      .chg_valid_o    (chg_valid_o),
      .chg_stream_o   (chg_stream_o),
      .mark_valid_o   (mark_valid_o),
      .mark_tick_o    (mark_tick_o),
      .seq_rsp_valid_o(seq_rsp_valid_o),
      .seq_rsp_seq_o  (seq_rsp_seq_o),
      .skip_valid_o   (skip_valid_o),
      .skip_ready_i   (skip_ready_i),
      .skip_o         (skip_o),
      .fail_o         (fail),
      .ecc_fail_o     (ecc_fail),
      .drop_valid_o   (drop_valid),
      .drop_slot_o    (drop_slot),
      .restart_done_o (restart_done_o),
      .op_err_valid_o (op_err_valid),
      .op_err_rec_o   (op_err_rec),
      .timeout_o      (timeout_o),
      .paused_expiry_o(paused_expiry_o),
      .ecc_cor_o      (ctx_cor),
      .ecc_unc_o      (ctx_unc),
      .ecc_stream_o   (ctx_err_stream),
      .inject_i       (inject_i),
      .inject_done_o  (ctx_inject_done)
  );

  // new data in close order
  thr_send_admit u_admit (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (admit_push),
      .push_entry_i(admit_entry),
      .count_o     (admit_count),
      .blocked_i   (blocked),
      .ended_i     (ended),
      .up_i        (pair_up),
      .release_valid_i (release_valid),
      .release_slot_i  (release_slot),
      .release_nflits_i(release_nflits),
      .release_take_o  (release_take),
      .exempt_ok_i (exempt_ok),
      .dir_req_o   (admit_req),
      .dir_resume_o(admit_resume),
      .dir_stream_o(admit_stream),
      .dir_seq_o   (admit_seq),
      .dir_hit_i   (admit_hit),
      .dir_slot_i  (admit_slot),
      .dir_nflits_i(admit_nflits),
      .dir_exempt_i(admit_exempt),
      .dir_renew_i (admit_renew),
      .dir_in_flight_i(admit_in_flight),
      .dir_go_o    (admit_go),
      .dir_wait_o  (admit_wait),
      .dir_paused_o(admit_paused),
      .dir_exempt_hold_o(admit_exempt_hold),
      .dir_exempt_ok_o(admit_exempt_ok),
      .dir_first_o (admit_first),
      .hold_o      (hold),
      .hold_slot_o (hold_slot),
      .newq_valid_o(newq_valid_o),
      .newq_ready_i(newq_ready_i),
      .newq_o      (newq_o),
      .resent_valid_o (resent_valid),
      .resent_stream_o(resent_stream)
  );

  // timer wheel
  logic wheel_inject_done;

  thr_timer_wheel u_wheel (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .init_done_o    (wheel_init_done),
      .now_o          (now),
      .flush_i        (rebuild),
      .ins_valid_i    (ins_valid),
      // the contexts reserve room before they insert
      // verilator lint_off PINCONNECTEMPTY
      .ins_ready_o    (),
      // verilator lint_on PINCONNECTEMPTY
      .ins_space_o    (ins_space),
      .ins_stream_i   (ins_stream),
      .ins_time_i     (ins_time),
      .due_valid_o    (due_valid),
      .due_ready_i    (due_ready),
      .due_stream_o   (due_stream),
      .ecc_cor_o      (wheel_cor),
      .ecc_unc_o      (wheel_unc),
      // uncorrectable word, for the log record
      .ecc_head_unc_o (wheel_head_unc),
      .ecc_head_addr_o(wheel_head_addr),
      .ecc_link_addr_o(wheel_link_addr),
      .inject_i       (inject_i),
      .inject_done_o  (wheel_inject_done)
  );

  // retransmit data and descriptors
  logic         buf_cor;
  logic         buf_inject_done;
  logic         buf_unc;

  thr_retx_buf u_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (init_done_i),
      .init_done_o    (buf_init_done),
      .row_wr_valid_i (row_wr_valid_i),
      .row_wr_ready_o (row_wr_ready_o),
      .row_wr_i       (row_wr_i),
      .desc_wr_valid_i(desc_wr_valid_i),
      .desc_wr_ready_o(desc_wr_ready_o),
      .desc_wr_i      (desc_wr_i),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready_o),
      .rd_req_slot_i  (rd_req_slot_i),
      .rd_info_valid_o(rd_info_valid_o),
      .rd_info_ready_i(rd_info_ready_i),
      .rd_info_o      (rd_info_o),
      .rd_flit_valid_o(rd_flit_valid_o),
      .rd_flit_ready_i(rd_flit_ready_i),
      .rd_flit_o      (rd_flit_o),
      .lookup_slot_o  (lookup_slot),
      .lookup_i       (lookup),
      .discard_o      (discard),
      .discard_slot_o (discard_slot),
      .done_o         (done),
      .done_slot_o    (done_slot),
      .ecc_cor_o      (buf_cor),
      .ecc_unc_o      (buf_unc),
      .err_valid_o    (buf_err_valid),
      .err_rec_o      (buf_err_rec),
      .inject_i       (inject_i),
      .inject_done_o  (buf_inject_done)
  );

  assign inject_done_o = ctx_inject_done || wheel_inject_done || buf_inject_done;

  // an uncorrectable descriptor or row fails the stream of its slot
  assign buf_fail = buf_err_valid && (buf_err_rec.cause == ERR_RETX_ECC);
  assign buf_fail_stream = STREAM_W'(buf_err_rec.id);

  // events of packets closed on failed streams
  logic [NUM_SLOTS-1:0][NEVENTS_W-1:0] nevents_q;
  logic [NEVENTS_W-1:0]                fail_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nevents_q <= '0;
      fail_drop_q <= '0;
    end else begin
      if (desc_wr_valid_i && desc_wr_ready_o) begin
        nevents_q[desc_wr_i.slot] <= desc_wr_i.desc.nevents;
      end
      fail_drop_q <= drop_valid ? nevents_q[drop_slot] : '0;
    end
  end

  assign fail_drop_o = fail_drop_q;

  // status and error log
  // Errors of several memories in one cycle are logged once, retransmit buffer first. Failure and
  // restart records wait behind them in a queue.
  localparam int unsigned OP_ERR_DEPTH = 4;
  localparam logic [LOG_ID_W-1:0] WheelLinkId = 16'h8000;

  logic         err_valid_q;
  thr_err_rec_t err_rec_q;
  logic         cor_q;
  logic         unc_q;
  logic         silent_q;
  logic         mem_err;
  logic         op_err_head_valid;
  thr_err_rec_t op_err_head;
  logic         op_err_pop;
  logic         op_err_push_ready;
  logic [ERR_LOST_W-1:0] lost_q;
  logic [ERR_LOST_W-1:0] mem_errors;

  logic         op_err_push;
  thr_err_rec_t op_err_push_rec;
  logic         silent_push;

  assign mem_err = buf_err_valid || ctx_unc || wheel_unc;
  assign mem_errors = ERR_LOST_W'(buf_err_valid) + ERR_LOST_W'(ctx_unc) + ERR_LOST_W'(wheel_unc);
  assign op_err_pop = op_err_head_valid && !mem_err;

  // An EP_SILENT record waits beside the queue for a cycle without a record from the contexts.
  // The next silence walk starts only after it has gone in, so none is lost.
  assign silent_push = silent_log_q && !op_err_valid && op_err_push_ready;
  assign op_err_push = op_err_valid || silent_log_q;

  always_comb begin
    op_err_push_rec = op_err_rec;
    if (!op_err_valid) begin
      op_err_push_rec = '0;
      op_err_push_rec.cause = ERR_EP_SILENT;
      op_err_push_rec.id = LOG_ID_W'(silent_log_peer_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silent_log_q <= 1'b0;
      silent_log_peer_q <= '0;
      silent_q <= 1'b0;
    end else begin
      silent_q <= silent_take;
      if (silent_take) begin
        silent_log_q <= 1'b1;
        silent_log_peer_q <= silent_peer;
      end else if (silent_push) begin
        silent_log_q <= 1'b0;
      end
    end
  end

  assign ep_silent_o = silent_q;

  thr_fifo #(
      .WIDTH($bits(thr_err_rec_t)),
      .DEPTH(OP_ERR_DEPTH)
  ) u_op_err_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(op_err_push),
      .push_ready_o(op_err_push_ready),
      .push_data_i (op_err_push_rec),
      .pop_valid_o (op_err_head_valid),
      .pop_ready_i (op_err_pop),
      .pop_data_o  (op_err_head),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_rec_q <= '0;
      cor_q <= 1'b0;
      unc_q <= 1'b0;
      fail_q <= 1'b0;
      lost_q <= '0;
    end else begin
      // one memory error is logged, the others of the cycle are lost
      lost_q <= ERR_LOST_W'(op_err_valid && !op_err_push_ready) + mem_errors
                - ERR_LOST_W'(mem_err);
      cor_q <= buf_cor || ctx_cor || wheel_cor;
      unc_q <= buf_unc || ctx_unc || wheel_unc;
      fail_q <= fail;
      err_valid_q <= mem_err || op_err_head_valid;
      if (buf_err_valid) begin
        err_rec_q <= buf_err_rec;
      end else if (ctx_unc) begin
        err_rec_q.cause <= ERR_CTX_ECC;
        err_rec_q.id <= LOG_ID_W'(ctx_err_stream);
        err_rec_q.tick <= '0;
      end else if (wheel_unc) begin
        err_rec_q.cause <= ERR_WHEEL_ECC;
        err_rec_q.id <= wheel_head_unc ? LOG_ID_W'(wheel_head_addr) :
                        LOG_ID_W'(WheelLinkId) | LOG_ID_W'(wheel_link_addr);
        err_rec_q.tick <= '0;
      end else begin
        err_rec_q <= op_err_head;
      end
    end
  end

  // age-close gate, every field from a flop
  assign close_gate_o.paused = blocked;
  assign close_gate_o.below_mark = below_mark;
  assign close_gate_o.slots_low = slots_low;

  assign ecc_cor_o = cor_q;
  assign ecc_unc_o = unc_q;
  assign err_valid_o = err_valid_q;
  assign err_rec_o = err_rec_q;
  assign err_lost_o = lost_q;
  assign stream_fail_o = fail_q;

  // checks
`ifndef SYNTHESIS
  // shadow owner of every slot, checks only: the assembler, the scheduler or the packet read
  logic [NUM_SLOTS-1:0]      slot_asm_q;
  logic [NUM_SLOTS-1:0][1:0] slot_sched_q;
  logic [NUM_SLOTS-1:0][1:0] slot_reading_q;
  logic                      slot_take;
  logic                      newq_take;
  logic                      retxq_take;
  logic                      read_take;

  assign slot_take = slot_valid_o && slot_take_i;
  assign newq_take = newq_valid_o && newq_ready_i;
  assign retxq_take = retxq_valid_o && retxq_ready_i;
  assign read_take = rd_req_valid_i && rd_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_asm_q <= '0;
      slot_sched_q <= '0;
      slot_reading_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
        slot_sched_q[i] <= slot_sched_q[i] + 2'(newq_take && (newq_o.slot == SLOT_W'(i)))
                           + 2'(retxq_take && (retxq_o.slot == SLOT_W'(i)))
                           - 2'(read_take && (rd_req_slot_i == SLOT_W'(i)));
        slot_reading_q[i] <= slot_reading_q[i] + 2'(read_take && (rd_req_slot_i == SLOT_W'(i)))
                             - 2'(done && (done_slot == SLOT_W'(i)))
                             - 2'(discard && (discard_slot == SLOT_W'(i)));
      end
      if (slot_take) begin
        slot_asm_q[slot_id_o] <= 1'b1;
      end
      if (close_wr.valid) begin
        slot_asm_q[close_wr.slot] <= 1'b0;
      end
    end
  end
`endif

  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(slot_offer_unowned,
              slot_valid_o |-> !slot_asm_q[slot_id_o] && (slot_sched_q[slot_id_o] == '0)
                               && (slot_reading_q[slot_id_o] == '0))
  `THR_ASSERT(slot_close_taken, close_wr.valid |-> slot_asm_q[close_wr.slot])
  `THR_ASSERT(slot_new_once,
              newq_take |-> (slot_sched_q[newq_o.slot] == '0) && (slot_reading_q[newq_o.slot] == '0))
  `THR_ASSERT(slot_retx_once,
              retxq_take |-> (slot_sched_q[retxq_o.slot] == '0)
                             && (slot_reading_q[retxq_o.slot] == '0)
                             && !(newq_take && (newq_o.slot == retxq_o.slot)))
  `THR_ASSUME(slot_read_handed,
              read_take |-> (slot_sched_q[rd_req_slot_i] != '0)
                            || (newq_take && (newq_o.slot == rd_req_slot_i))
                            || (retxq_take && (retxq_o.slot == rd_req_slot_i)))
  `THR_ASSERT(slot_done_of_read, done |-> slot_reading_q[done_slot] != '0)
  `THR_ASSERT(slot_discard_of_read, discard |-> slot_reading_q[discard_slot] != '0)
  `THR_ASSERT(slot_read_ends_once, done && discard |-> done_slot != discard_slot)
  `THR_ASSERT_HANDSHAKE(newq_handshake, newq_valid_o, newq_ready_i, newq_o)
  `THR_ASSERT_HANDSHAKE(retxq_handshake, retxq_valid_o, retxq_ready_i, retxq_o)
  `THR_ASSERT_HANDSHAKE(info_handshake, rd_info_valid_o, rd_info_ready_i, rd_info_o)
  `THR_ASSERT_HANDSHAKE(flit_handshake, rd_flit_valid_o, rd_flit_ready_i, rd_flit_o)
  `THR_ASSUME_PAST(close_stable, 1,
                   $past(close_valid_i && !close_ready_o) |-> close_valid_i && $stable(close_i))
  `THR_ASSUME_PAST(ack_stable, 1,
                   $past(ack_valid_i && !ack_ready_o) |-> ack_valid_i && $stable(ack_i))
  `THR_ASSUME_PAST(row_stable, 1,
                   $past(row_wr_valid_i && !row_wr_ready_o) |-> row_wr_valid_i && $stable(row_wr_i))
  `THR_ASSUME_PAST(desc_stable, 1,
                   $past(desc_wr_valid_i && !desc_wr_ready_o) |-> desc_wr_valid_i && $stable(desc_wr_i))
  `THR_ASSUME_PAST(req_stable, 1,
                   $past(rd_req_valid_i && !rd_req_ready_o) |-> rd_req_valid_i && $stable(rd_req_slot_i))
  `THR_ASSUME_PAST(seq_rd_stable, 1, $past(seq_rd_valid_i && !seq_rd_ready_o)
                   |-> seq_rd_valid_i && $stable({seq_rd_stream_i, seq_rd_tick_i}))
  `THR_ASSERT(silent_take_free, silent_take |-> !silent_log_q)
  `THR_ASSERT(
      nothing_before_init,
      !init_done_i |-> !slot_valid_o && !close_ready_o && !ack_ready_o && !rd_req_ready_o && !row_wr_ready_o && !desc_wr_ready_o && !seq_rd_ready_o)
  // verilator lint_on SYNCASYNCNET

endmodule
