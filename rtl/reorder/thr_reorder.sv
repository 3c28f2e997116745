`include "thr_assert.svh"

module thr_reorder
  import thr_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  init_done_i,
    input  logic                  init_done_d_i,
    output logic                  init_done_o,
    // only the reserve and the not-ready threshold are read here
    // verilator lint_off UNUSEDSIGNAL
    input  thr_cfg_t              cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [TICK_W-1:0] cur_tick_i,
    input  logic                  tick_seen_i,

    // admission and events from the receive contexts
    input  logic                  adm_valid_i,
    output logic                  adm_ready_o,
    input  thr_rob_adm_t          adm_i,
    output logic                  adm_rsp_valid_o,
    output thr_adm_result_e       adm_rsp_o,
    input  logic            [1:0] ev_valid_i,
    output logic            [1:0] ev_ready_o,
    input  thr_event_t      [1:0] ev_i,

    // release
    input  thr_tick_opt_t              closed_i,
    input  logic                       closed_error_i,
    input  logic                       skip_flag_i,
    output logic          [TICK_W-1:0] rel_tick_o,
    output logic                       rob_low_o,
    output logic          [FREE_W-1:0] rob_free_o,

    // delivery stream
    output logic                  m_axis_tvalid_o,
    input  logic                  m_axis_tready_i,
    output logic [    FLIT_W-1:0] m_axis_tdata_o,
    output logic [FLIT_BYTES-1:0] m_axis_tkeep_o,
    output logic                  m_axis_tlast_o,
    output logic [      TICK_W:0] m_axis_tuser_o,

    // status
    output logic         [1:0] delivered_o,
    output logic               late_event_o,
    output logic               tick_released_o,
    output logic               tick_error_o,
    output logic               ecc_cor_o,
    output logic               ecc_unc_o,
    output logic               err_valid_o,
    output thr_err_rec_t       err_rec_o,
    input  thr_inject_t        inject_i,
    output logic               inject_done_o
);

  localparam int unsigned RowW = ROW_EVENTS * EVENT_W;
  localparam int unsigned StageSlots = ROW_EVENTS - 1;
  localparam int unsigned OccW = $clog2(ROB_BLOCKS * BLOCK_EVENTS + 1);
  localparam int unsigned ErrDepth = 16;
  localparam int unsigned ErrPushes = 4;
  localparam int unsigned ErrCountW = $clog2(ErrDepth + 1);
  localparam int unsigned LostW = $clog2(BLOCK_EVENTS + 1);
  localparam int unsigned LeaveW = $clog2(BLOCK_EVENTS + 2 * ROW_EVENTS + 1);

  logic enable_q;
  logic enable;
  logic init_done_q;
  logic store_init_done;
  logic [TICK_W-1:0] rel_tick;
  thr_rel_step_e rel_step;
  logic [TICK_W-1:0] read_tick;
  logic released;

  logic row_valid;
  logic row_pop;
  logic [BIN_W-1:0] row_bin;
  logic [RowW-1:0] row_data;
  logic bin_busy;
  thr_event_t [StageSlots-1:0] stage_events;
  logic [1:0] stage_count;
  logic [1:0] late;
  thr_event_t [1:0] late_event;

  logic drain_start;
  logic drain_mark_last;
  logic drain_has_rows;
  logic drain_idle;
  logic drain_credit;
  logic drain_done;
  logic out_valid;
  logic [RowW-1:0] out_data;
  logic out_last;
  logic out_err;

  logic [FREE_W-1:0] free_count;
  logic data_cor;
  logic data_unc;
  logic [ROB_ROW_AW-1:0] data_err_addr;
  logic link_cor;
  logic link_unc;
  logic [BLOCK_W-1:0] link_err_addr;

  logic [LeaveW-1:0] leave;
  logic [LostW-1:0] lost;
  logic [OccW-1:0] occupancy;
  logic [ErrPushes-1:0] err_push;
  thr_err_rec_t [ErrPushes-1:0] err_push_rec;
  logic err_pop_valid;
  thr_err_rec_t err_head;
  logic [ErrCountW-1:0] err_count;
  logic [3:0] cor_pending_q;
  logic rob_low_q;

  // enable after every sweep
  // The enable has a register of its own, loaded from the next values of both init flags,
  // because the top's flag reaches every unit and is too slow for the admission handshake.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      enable_q    <= 1'b0;
    end else begin
      init_done_q <= store_init_done;
      enable_q    <= init_done_d_i && store_init_done;
    end
  end

  assign init_done_o = init_done_q;
  assign enable = enable_q;

  // admission
  thr_reorder_admit u_admit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .reserve_i      (cfg_i.rob_reserve),
      .cur_tick_i     (cur_tick_i),
      .rel_tick_i     (rel_tick),
      .rel_step_i     (rel_step),
      .adm_valid_i    (adm_valid_i),
      .adm_ready_o    (adm_ready_o),
      .adm_i          (adm_i),
      .adm_rsp_valid_o(adm_rsp_valid_o),
      .adm_rsp_o      (adm_rsp_o),
      .leave_i        (leave),
      .occupancy_o    (occupancy)
  );

  // events of blocks lost behind a bad link leave the count as their blocks are returned
  assign leave = LeaveW'(delivered_o) + LeaveW'(late[0]) + LeaveW'(late[1]) + LeaveW'(lost);

  // staging and row queue
  thr_reorder_stage u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable),
      .hold_i       (32'(err_count) + 2 * ErrPushes > ErrDepth),
      .rel_tick_i   (rel_tick),
      .released_i   (released),
      .ev_valid_i   (ev_valid_i),
      .ev_ready_o   (ev_ready_o),
      .ev_i         (ev_i),
      .row_valid_o  (row_valid),
      .row_pop_i    (row_pop),
      .row_bin_o    (row_bin),
      .row_data_o   (row_data),
      .bin_busy_o   (bin_busy),
      .take_i       (drain_start),
      .take_events_o(stage_events),
      .take_count_o (stage_count),
      .late_o       (late),
      .late_event_o (late_event)
  );

  // bin lists and RAMs
  thr_reorder_store u_store (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable),
      .init_done_o      (store_init_done),
      .rel_tick_i       (rel_tick[BIN_W:0]),
      .row_valid_i      (row_valid),
      .row_pop_o        (row_pop),
      .row_bin_i        (row_bin),
      .row_data_i       (row_data),
      .drain_start_i    (drain_start),
      .drain_bin_i      (rel_tick[BIN_W-1:0]),
      .drain_mark_last_i(drain_mark_last),
      .drain_has_rows_o (drain_has_rows),
      .drain_idle_o     (drain_idle),
      .drain_credit_i   (drain_credit),
      .drain_done_o     (drain_done),
      .out_valid_o      (out_valid),
      .out_data_o       (out_data),
      .out_last_o       (out_last),
      .out_err_o        (out_err),
      .free_count_o     (free_count),
      .data_cor_o       (data_cor),
      .data_unc_o       (data_unc),
      .data_err_addr_o  (data_err_addr),
      .link_cor_o       (link_cor),
      .link_unc_o       (link_unc),
      .link_err_addr_o  (link_err_addr),
      .lost_o           (lost),
      .inject_i         (inject_i),
      .inject_done_o    (inject_done_o)
  );

  // release and stream
  thr_reorder_deliver u_deliver (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable),
      .cur_tick_i       (cur_tick_i),
      .tick_seen_i      (tick_seen_i),
      .closed_i         (closed_i),
      .closed_error_i   (closed_error_i),
      .skip_flag_i      (skip_flag_i),
      .rel_tick_o       (rel_tick),
      .rel_step_o       (rel_step),
      .read_tick_o      (read_tick),
      .released_o       (released),
      .bin_busy_i       (bin_busy),
      .drain_start_o    (drain_start),
      .drain_idle_i     (drain_idle),
      .drain_mark_last_o(drain_mark_last),
      .drain_has_rows_i (drain_has_rows),
      .drain_credit_o   (drain_credit),
      .drain_done_i     (drain_done),
      .row_valid_i      (out_valid),
      .row_data_i       (out_data),
      .row_last_i       (out_last),
      .row_err_i        (out_err),
      .stage_events_i   (stage_events),
      .stage_count_i    (stage_count),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tkeep_o   (m_axis_tkeep_o),
      .m_axis_tlast_o   (m_axis_tlast_o),
      .m_axis_tuser_o   (m_axis_tuser_o),
      .tick_released_o  (tick_released_o),
      .delivered_o      (delivered_o),
      .tick_error_o     (tick_error_o)
  );

  assign rel_tick_o = rel_tick;
  assign rob_free_o = free_count;

  // receiver-not-ready level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_low_q <= 1'b0;
    end else begin
      rob_low_q <= enable && free_count < cfg_i.rnr_threshold;
    end
  end

  assign rob_low_o = rob_low_q;

  // error records
  always_comb begin
    err_push = {link_unc, data_unc, late};
    for (int unsigned l = 0; l < 2; l++) begin
      err_push_rec[l].cause = ERR_LATE_EVENT;
      err_push_rec[l].id    = LOG_ID_W'({late_event[l].chip, late_event[l].core});
      err_push_rec[l].tick  = late_event[l].tick;
    end
    err_push_rec[2].cause = ERR_ROB_ECC;
    err_push_rec[2].id    = LOG_ID_W'(data_err_addr);
    err_push_rec[2].tick  = read_tick;
    // link RAM errors are told apart by the top bit of the id
    err_push_rec[3].cause = ERR_ROB_ECC;
    err_push_rec[3].id    = {1'b1, (LOG_ID_W - 1)'(link_err_addr)};
    err_push_rec[3].tick  = read_tick;
  end

  thr_reorder_pushq #(
      .WIDTH ($bits(thr_err_rec_t)),
      .DEPTH (ErrDepth),
      .PUSHES(ErrPushes)
  ) u_err_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (err_push),
      .push_data_i  (err_push_rec),
      .pop_valid_o  (err_pop_valid),
      .pop_ready_i  (1'b1),
      .pop_data_o   (err_head),
      .count_o      (err_count),
      // the error queue is never searched
      // verilator lint_off PINCONNECTEMPTY
      .entry_valid_o(),
      .entry_data_o ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign err_valid_o  = err_pop_valid;
  assign err_rec_o    = err_head;
  assign late_event_o = err_pop_valid && err_head.cause == ERR_LATE_EVENT;
  assign ecc_unc_o    = err_pop_valid && err_head.cause == ERR_ROB_ECC;

  // corrected errors from both RAMs, one pulse each
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cor_pending_q <= '0;
    end else begin
      cor_pending_q <= cor_pending_q + 4'(data_cor) + 4'(link_cor) - 4'(cor_pending_q != '0);
    end
  end

  assign ecc_cor_o = cor_pending_q != '0;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(stream_idle_until_enabled, !enable |-> !m_axis_tvalid_o)
  `THR_ASSERT(nothing_accepted_before_init, !init_done_i |-> !adm_ready_o && ev_ready_o == '0)
  `THR_ASSERT(enable_follows_init, enable == (init_done_i && init_done_q))
  `THR_ASSERT_KNOWN(adm_valid_known, adm_valid_i)
  `THR_ASSERT_KNOWN(ev_valid_known, ev_valid_i)
  `THR_ASSERT_KNOWN(tready_known, m_axis_tready_i)
  `THR_ASSERT(no_event_without_admission, 32'(occupancy) >= 32'(leave))
  `THR_ASSERT(corrections_counted, cor_pending_q != '1)
  // verilator lint_on SYNCASYNCNET

endmodule
