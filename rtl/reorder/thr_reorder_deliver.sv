`include "thr_assert.svh"

module thr_reorder_deliver
  import thr_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH  = 4,
    localparam int unsigned RowW       = ROW_EVENTS * EVENT_W,
    localparam int unsigned StageSlots = ROW_EVENTS - 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       enable_i,
    input  logic          [TICK_W-1:0] cur_tick_i,
    input  logic                       tick_seen_i,
    input  thr_tick_opt_t              closed_i,
    input  logic                       closed_error_i,
    input  logic                       skip_flag_i,
    output logic          [TICK_W-1:0] rel_tick_o,
    output thr_rel_step_e              rel_step_o,
    output logic          [TICK_W-1:0] read_tick_o,
    output logic                       released_o,

    // bin store and staging
    input  logic                        bin_busy_i,
    output logic                        drain_start_o,
    input  logic                        drain_idle_i,
    output logic                        drain_mark_last_o,
    input  logic                        drain_has_rows_i,
    output logic                        drain_credit_o,
    input  logic                        drain_done_i,
    input  logic                        row_valid_i,
    input  logic       [      RowW-1:0] row_data_i,
    input  logic                        row_last_i,
    input  logic                        row_err_i,
    input  thr_event_t [StageSlots-1:0] stage_events_i,
    input  logic       [           1:0] stage_count_i,

    // stream
    output logic                  m_axis_tvalid_o,
    input  logic                  m_axis_tready_i,
    output logic [    FLIT_W-1:0] m_axis_tdata_o,
    output logic [FLIT_BYTES-1:0] m_axis_tkeep_o,
    output logic                  m_axis_tlast_o,
    output logic [      TICK_W:0] m_axis_tuser_o,

    output logic       tick_released_o,
    output logic [1:0] delivered_o,
    output logic       tick_error_o
);

  localparam int unsigned CountW = $clog2(ROW_EVENTS + 1);
  localparam int unsigned FifoCountW = $clog2(OUT_DEPTH + 1);
  localparam int unsigned BeatEvents = FLIT_W / EVENT_W;

  typedef enum logic {
    REL_IDLE,
    REL_WAIT
  } rel_state_e;

  typedef struct packed {
    logic [TICK_W-1:0] tick;
    logic              err;
    logic              last;
    logic [CountW-1:0] count;
    logic [RowW-1:0]   data;
  } out_entry_t;

  localparam int unsigned EntryW = $bits(out_entry_t);

  rel_state_e state_d, state_q;
  logic started_q;
  logic [TICK_W-1:0] rel_tick_d, rel_tick_q;
  thr_rel_step_e rel_step_d, rel_step_q;
  logic [TICK_W-1:0] tick_ahead;
  logic reached;
  logic gate_closed;
  logic release_now;

  // error flags of the bins not yet handed to the drain, and of the bin released last
  logic [NUM_BINS-1:0] bin_err_q;
  logic [NUM_BINS-1:0] rel_bin;
  logic rel_err_q;

  // the bin whose rows are being read, and its staged events
  logic pending_q;
  logic pending_err_q;
  logic armed_q;
  logic [TICK_W-1:0] pending_tick_q;
  logic [RowW-1:0] stage_row_q;
  logic [1:0] stage_count_q;
  logic has_rows_q;
  logic need_stage;
  logic stage_push;
  logic pending_done;

  logic [1:0] push_valid;
  out_entry_t [1:0] push_entry;
  out_entry_t head;
  logic head_valid;
  logic head_pop;
  logic [FifoCountW-1:0] fifo_count;

  typedef struct packed {
    logic [FLIT_W-1:0]     data;
    logic [FLIT_BYTES-1:0] keep;
    logic                  last;
    logic [TICK_W:0]       user;
    logic [1:0]            events;
  } beat_t;

  logic half_q;
  logic err_seen_q;
  logic [1:0] beat_events;
  logic final_beat;
  logic load;
  logic [1:0] port_events;
  beat_t beat;
  logic port_valid_q;
  beat_t port_q;
  logic skid_valid_q;
  beat_t skid_q;
  logic [FLIT_W-1:0] beat_data;
  logic [FLIT_W-1:0] lane_mask;

  // release conditions
  assign tick_ahead = cur_tick_i - rel_tick_q;
  assign reached = !tick_ahead[TICK_W-1];
  assign gate_closed = closed_i.valid && closed_i.tick == rel_tick_q - TICK_W'(1);
  assign release_now = state_q == REL_IDLE && enable_i && started_q && tick_seen_i && reached &&
      gate_closed;

  // The bin is handed to the drain once no row of it waits in the row queue and the previous bin
  // has been read. R moves on at that point, so the next release overlaps the reading.
  assign drain_start_o = state_q == REL_WAIT && !bin_busy_i && drain_idle_i &&
      (!pending_q || pending_done);

  always_comb begin
    state_d    = state_q;
    rel_tick_d = rel_tick_q;
    rel_step_d = REL_HELD;
    unique case (state_q)
      REL_IDLE: begin
        if (!started_q) begin
          rel_tick_d = cur_tick_i + TICK_W'(1);
          rel_step_d = REL_PRESET;
        end
        if (release_now) begin
          state_d = REL_WAIT;
        end
      end
      REL_WAIT: begin
        if (drain_start_o) begin
          state_d    = REL_IDLE;
          rel_tick_d = rel_tick_q + TICK_W'(1);
          rel_step_d = REL_ADVANCE;
        end
      end
      default: state_d = REL_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= REL_IDLE;
      started_q  <= 1'b0;
      rel_tick_q <= '0;
      rel_step_q <= REL_HELD;
    end else begin
      state_q    <= state_d;
      started_q  <= started_q || tick_seen_i;
      rel_tick_q <= rel_tick_d;
      rel_step_q <= rel_step_d;
    end
  end

  assign rel_tick_o = rel_tick_q;
  assign rel_step_o = rel_step_q;
  assign released_o = state_q == REL_WAIT;

  // An applied SKIP flags every bin that is not released yet. The released bin waiting for the
  // drain keeps the flag it had.
  assign rel_bin = NUM_BINS'(1) << rel_tick_q[BIN_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_err_q <= '0;
      rel_err_q <= 1'b0;
    end else begin
      if (release_now) begin
        rel_err_q <= closed_error_i;
      end
      bin_err_q <= (bin_err_q & ~(drain_start_o ? rel_bin : '0)) |
          (skip_flag_i ? ~(state_q == REL_WAIT ? rel_bin : '0) : '0);
    end
  end
  assign read_tick_o = pending_tick_q;
  assign tick_released_o = release_now;

  // The last RAM row carries TLAST only when no staged events follow it.
  assign drain_mark_last_o = stage_count_i == '0;

  // Staged events follow the last row into the queue in the same cycle, or on their own once the
  // queue has room when the bin had no rows.
  assign need_stage = stage_count_q != '0 || !has_rows_q;
  assign stage_push = pending_q && need_stage && (drain_done_i || armed_q) &&
      32'(fifo_count) + 32'(row_valid_i) < OUT_DEPTH;
  assign pending_done = pending_q && (drain_done_i || armed_q) && (!need_stage || stage_push);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= 1'b0;
      pending_err_q  <= 1'b0;
      armed_q        <= 1'b0;
      pending_tick_q <= '0;
      stage_row_q    <= '0;
      stage_count_q  <= '0;
      has_rows_q     <= 1'b0;
    end else if (drain_start_o) begin
      pending_q      <= 1'b1;
      pending_err_q  <= rel_err_q || bin_err_q[rel_tick_q[BIN_W-1:0]];
      armed_q        <= 1'b0;
      pending_tick_q <= rel_tick_q;
      stage_row_q    <= {EVENT_W'(0), stage_events_i};
      stage_count_q  <= stage_count_i;
      has_rows_q     <= drain_has_rows_i;
    end else if (pending_done) begin
      pending_q <= 1'b0;
      armed_q   <= 1'b0;
    end else if (drain_done_i) begin
      armed_q <= 1'b1;
    end
  end

  // output queue
  always_comb begin
    push_entry          = '0;
    push_valid          = {stage_push, row_valid_i};
    push_entry[0].tick  = pending_tick_q;
    push_entry[0].err   = row_err_i || pending_err_q;
    push_entry[0].last  = row_last_i;
    push_entry[0].count = CountW'(ROW_EVENTS);
    push_entry[0].data  = row_data_i;
    push_entry[1].tick  = pending_tick_q;
    push_entry[1].err   = pending_err_q;
    push_entry[1].last  = 1'b1;
    push_entry[1].count = CountW'(stage_count_q);
    push_entry[1].data  = stage_row_q;
  end

  thr_reorder_pushq #(
      .WIDTH (EntryW),
      .DEPTH (OUT_DEPTH),
      .PUSHES(2)
  ) u_out_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid),
      .push_data_i  (push_entry),
      .pop_valid_o  (head_valid),
      .pop_ready_i  (head_pop),
      .pop_data_o   (head),
      .count_o      (fifo_count),
      // the output queue is never searched
      // verilator lint_off PINCONNECTEMPTY
      .entry_valid_o(),
      .entry_data_o ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // a read is issued only when its row, and the staged events that may follow it, have room
  assign drain_credit_o = 32'(fifo_count) + 2 * 32'(row_valid_i) + 2 <= OUT_DEPTH;

  // beats
  always_comb begin
    if (head.count == '0) begin
      beat_events = 2'd0;
    end else if (half_q) begin
      beat_events = 32'(head.count) > 3 ? 2'd2 : 2'd1;
    end else begin
      beat_events = 32'(head.count) > 1 ? 2'd2 : 2'd1;
    end
    final_beat = half_q || 32'(head.count) <= BeatEvents;
    lane_mask = beat_events == 2'd2 ? '1 : beat_events == 2'd1 ? FLIT_W'({EVENT_W{1'b1}}) : '0;
    beat_data = (half_q ? head.data[RowW-1:FLIT_W] : head.data[FLIT_W-1:0]) & lane_mask;
    load = head_valid && !skid_valid_q;
    head_pop = load && final_beat;
    beat.data = beat_data;
    beat.keep   = beat_events == 2'd2 ? '1 :
                  beat_events == 2'd1 ? FLIT_BYTES'({(FLIT_BYTES / 2){1'b1}}) : '0;
    beat.last = head.last && final_beat;
    beat.user = {err_seen_q || head.err, head.tick};
    beat.events = beat_events;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q     <= 1'b0;
      err_seen_q <= 1'b0;
    end else if (load) begin
      half_q     <= !final_beat;
      err_seen_q <= (err_seen_q || head.err) && !(head.last && final_beat);
    end
  end

  // Port register with a skid entry. The ready input only steers these two registers, so it
  // reaches neither an output nor the queues and RAM reads behind them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      port_q       <= '0;
      skid_valid_q <= 1'b0;
      skid_q       <= '0;
    end else if (!port_valid_q || m_axis_tready_i) begin
      port_valid_q <= skid_valid_q || load;
      port_q       <= skid_valid_q ? skid_q : beat;
      skid_valid_q <= 1'b0;
    end else if (load) begin
      skid_valid_q <= 1'b1;
      skid_q       <= beat;
    end
  end

  assign m_axis_tvalid_o = port_valid_q;
  assign m_axis_tdata_o = port_q.data;
  assign m_axis_tkeep_o = port_q.keep;
  assign m_axis_tlast_o = port_q.last;
  assign m_axis_tuser_o = port_q.user;
  assign port_events = port_q.events;

  // accepted beats are counted a cycle late, so that TREADY enters a register before the
  // occupancy adder and the statistics
  logic [1:0] delivered_q;
  logic       tick_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delivered_q  <= '0;
      tick_error_q <= 1'b0;
    end else begin
      delivered_q  <= m_axis_tvalid_o && m_axis_tready_i ? port_events : 2'd0;
      tick_error_q <= m_axis_tvalid_o && m_axis_tready_i && m_axis_tlast_o &&
          m_axis_tuser_o[TICK_W];
    end
  end

  assign delivered_o  = delivered_q;
  assign tick_error_o = tick_error_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(axis, m_axis_tvalid_o, m_axis_tready_i, {m_axis_tdata_o, m_axis_tkeep_o,
                                                                 m_axis_tlast_o, m_axis_tuser_o})
  `THR_ASSERT(release_when_closed, tick_released_o |-> gate_closed && reached && tick_seen_i)
  `THR_ASSERT_PAST(rel_step_told, 1,
                   rel_tick_q == (rel_step_q == REL_ADVANCE ? $past(rel_tick_q) + TICK_W'(1) :
                                  rel_step_q == REL_PRESET ? $past(cur_tick_i) + TICK_W'(1) :
                                  $past(rel_tick_q)))
  `THR_ASSERT(rows_only_while_pending, row_valid_i |-> pending_q)
  `THR_ASSERT(done_only_while_pending, drain_done_i |-> pending_q && !armed_q)
  `THR_ASSERT(no_stream_before_enable, !enable_i |-> !m_axis_tvalid_o)
  `THR_ASSERT_KNOWN(
      stream_known,
      m_axis_tvalid_o ? {m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o} : '0)
  `THR_ASSERT(
      empty_lanes_zero,
      m_axis_tvalid_o |-> (m_axis_tdata_o[FLIT_W-1:EVENT_W] == '0 || m_axis_tkeep_o == '1) && (m_axis_tdata_o[EVENT_W-1:0] == '0 || m_axis_tkeep_o != '0))
  `THR_COVER(skip_flags_bins, skip_flag_i)
  `THR_COVER(released_with_error, release_now && closed_error_i)
  `THR_COVER(empty_tick, stage_push && !has_rows_q && stage_count_q == '0)
  `THR_COVER(stage_with_last_row, stage_push && row_valid_i)
  `THR_COVER(release_during_read, release_now && pending_q)
  `THR_COVER(stalled_beat, m_axis_tvalid_o && !m_axis_tready_i)
  `THR_COVER(skid_used, skid_valid_q)
  `THR_ASSERT(skid_only_when_stalled, skid_valid_q |-> port_valid_q)
  // verilator lint_on SYNCASYNCNET

endmodule
