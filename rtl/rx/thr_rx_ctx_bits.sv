`include "thr_assert.svh"

module thr_rx_ctx_bits
  import thr_pkg::*;
  import thr_rx_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared settings carry every unit's fields
    input  thr_cfg_t                             cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [        TICK_W-1:0]     rel_tick_i,

    // candidates for the control builder and the blocked-context recheck
    output logic                                 due_valid_o,
    output logic        [      RX_CTX_W-1:0]     due_ctx_o,
    output logic                                 due_likely_o,
    input  logic                                 due_take_i,
    input  logic                                 build_done_i,
    output logic                                 recheck_valid_o,
    output logic        [      RX_CTX_W-1:0]     recheck_ctx_o,
    output logic                                 recheck_likely_o,
    input  logic                                 recheck_take_i,

    // due bits of the context in the update stage and of the one being written
    input  logic        [      RX_CTX_W-1:0]     look_ctx_i,
    output logic                                 look_sack_due_o,
    output logic                                 look_nak_due_o,
    output logic                                 look_count_reset_o,
    output logic                                 write_sack_due_o,
    output logic                                 write_nak_due_o,

    // write back
    input  logic                                 write_valid_i,
    input  logic        [      RX_CTX_W-1:0]     write_ctx_i,
    input  thr_rx_ctx_t                          write_word_i,
    input  logic                                 sack_set_i,
    input  logic                                 age_set_i,
    input  logic                                 nak_set_i,
    input  logic                                 sack_clear_i,
    input  logic                                 nak_clear_i,
    input  logic                                 count_clear_i,

    // acknowledgment carried by a data header
    input  logic                                 covered_valid_i,
    input  logic        [      RX_CTX_W-1:0]     covered_ctx_i,

    // closure summary
    output logic        [ NUM_ENDPOINTS-1:0]     peer_blocked_o,
    output logic        [        TICK_W-1:0]     blocked_tick_o
);

  typedef logic [NUM_RX_CTX-1:0] ctx_bits_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic blocks_tick(input thr_rx_ctx_t ctx, input logic [TICK_W-1:0] tick);
    if (ctx.lost) return ctx.lost_wait;
    return seq_before(ctx.expected, ctx.required) &&
        !(ctx.refused_valid && tick_before(tick, ctx.refused_tick));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // status bitmaps, one bit per context
  ctx_bits_t sack_due_q;
  ctx_bits_t nak_due_q;
  ctx_bits_t age_q[3];
  ctx_bits_t blocked_q;
  ctx_bits_t guarded_q;
  ctx_bits_t recheck_q;
  ctx_bits_t count_reset_q;
  ctx_bits_t building_q;
  ctx_bits_t due_pending_q;

  thr_rx_scan #(
      .ENTRIES(NUM_RX_CTX)
  ) u_due_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pending_i    (due_pending_q),
      .cand_valid_o (due_valid_o),
      .cand_o       (due_ctx_o),
      .group_valid_o(due_likely_o),
      .take_i       (due_take_i)
  );

  thr_rx_scan #(
      .ENTRIES(NUM_RX_CTX)
  ) u_recheck_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pending_i    (recheck_q),
      .cand_valid_o (recheck_valid_o),
      .cand_o       (recheck_ctx_o),
      .group_valid_o(recheck_likely_o),
      .take_i       (recheck_take_i)
  );

  assign look_sack_due_o    = sack_due_q[look_ctx_i];
  assign look_nak_due_o     = nak_due_q[look_ctx_i];
  assign look_count_reset_o = count_reset_q[look_ctx_i];
  assign write_sack_due_o   = sack_due_q[write_ctx_i];
  assign write_nak_due_o    = nak_due_q[write_ctx_i];

  // acknowledgment aging in eighth phases
  localparam int unsigned AgeW = $bits(cfg_i.ack_age);

  logic [AgeW-1:0] phase_count_q;
  logic [AgeW-1:0] phase_length;
  logic            phase_end;

  assign phase_length = cfg_i.ack_age >> 3;
  assign phase_end = phase_count_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_count_q <= '0;
    end else begin
      if (phase_end) begin
        phase_count_q <= phase_length == '0 ? '0 : phase_length - 1'b1;
      end else begin
        phase_count_q <= phase_count_q - 1'b1;
      end
    end
  end

  // bitmap updates
  logic                   take_q;
  logic    [RX_CTX_W-1:0] take_ctx_q;
  logic      [TICK_W-1:0] tick_now_q;
  logic      [TICK_W-1:0] tick_now;
  logic      [TICK_W-1:0] tick_q;
  logic                   tick_changed;
  ctx_bits_t              write_onehot;
  ctx_bits_t              sack_set;
  ctx_bits_t              sack_clear;
  ctx_bits_t              nak_set;
  ctx_bits_t              nak_clear;
  ctx_bits_t              age_set;
  ctx_bits_t              age_clear;
  ctx_bits_t              covered;
  ctx_bits_t              count_clear;
  ctx_bits_t              newly_guarded;
  ctx_bits_t              sack_due_d;
  ctx_bits_t              nak_due_d;
  ctx_bits_t              building_d;
  logic                   write_blocks;
  logic                   write_guarded;

  // The tick under judgement is registered at the unit boundary, because the release tick
  // arrives late from the reorder buffer and fans out to every context bit. The tracker matches
  // the summary by the tick it carries, so the extra cycle only delays a release by one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_now_q <= '1;
    end else begin
      tick_now_q <= rel_tick_i - 1'b1;
    end
  end

  assign tick_now = tick_now_q;
  assign tick_changed = tick_now != tick_q;
  assign write_onehot = write_valid_i ? ctx_bits_t'(1) << write_ctx_i : '0;
  assign sack_set = sack_set_i ? write_onehot : '0;
  assign age_set = age_set_i ? write_onehot : '0;
  assign nak_set = nak_set_i ? write_onehot : '0;
  assign sack_clear = sack_clear_i ? write_onehot : '0;
  assign covered = covered_valid_i ? ctx_bits_t'(1) << covered_ctx_i : '0;
  assign age_clear = sack_clear | covered;
  assign nak_clear = nak_clear_i ? write_onehot : '0;
  assign count_clear = count_clear_i ? write_onehot : '0;
  assign write_blocks = blocks_tick(write_word_i, tick_now);
  assign write_guarded = !write_word_i.lost &&
      seq_before(write_word_i.expected, write_word_i.required) && write_word_i.refused_valid;
  assign newly_guarded = tick_changed ? guarded_q : '0;

  // A context is left out of the scan while its build is in flight, because a second build
  // would spend an issue slot and two cycles of its stream on nothing. The take is registered
  // before its decode, since the candidate comes late, and the scanner offers nothing in the
  // cycle after a take.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      take_ctx_q <= '0;
    end else begin
      take_q <= due_take_i;
      take_ctx_q <= due_ctx_o;
    end
  end

  // Each context counts the phase ends since its oldest packet not yet covered, in three
  // bitmaps as one count: 0 while nothing ages, 1 from the accept, due at the phase end that
  // finds 5.
  ctx_bits_t age_idle;
  ctx_bits_t age_last;
  ctx_bits_t age_step[3];
  ctx_bits_t age_held[3];
  ctx_bits_t age_d[3];

  assign age_idle = ~(age_q[0] | age_q[1] | age_q[2]);
  assign age_last = age_q[2] & ~age_q[1] & age_q[0];
  assign age_step[0] = ~age_q[0] & ~age_idle & ~age_last;
  assign age_step[1] = (age_q[1] ^ age_q[0]) & ~age_last;
  assign age_step[2] = (age_q[2] ^ (age_q[1] & age_q[0])) & ~age_last;

  for (genvar bit_index = 0; bit_index < 3; bit_index++) begin : g_age
    assign age_held[bit_index] = phase_end ? age_step[bit_index] : age_q[bit_index];
  end

  assign age_d[0] = (age_held[0] | (age_set & ~(age_held[1] | age_held[2]))) & ~age_clear;
  assign age_d[1] = age_held[1] & ~age_clear;
  assign age_d[2] = age_held[2] & ~age_clear;

  assign sack_due_d = (sack_due_q | sack_set | (phase_end ? age_last : '0)) & ~sack_clear;
  assign nak_due_d = (nak_due_q | nak_set) & ~nak_clear;
  assign building_d = (building_q | (take_q ? ctx_bits_t'(1) << take_ctx_q : '0)) &
      ~(build_done_i ? write_onehot : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sack_due_q <= '0;
      nak_due_q <= '0;
      age_q <= '{default: '0};
      blocked_q <= '0;
      guarded_q <= '0;
      recheck_q <= '0;
      count_reset_q <= '0;
      building_q <= '0;
      due_pending_q <= '0;
      tick_q <= '1;
    end else begin
      sack_due_q <= sack_due_d;
      nak_due_q <= nak_due_d;
      building_q <= building_d;
      due_pending_q <= (sack_due_d | nak_due_d) & ~building_d;
      age_q <= age_d;
      blocked_q <= ((blocked_q | newly_guarded) & ~write_onehot) |
          (write_blocks ? write_onehot : '0);
      guarded_q <= (guarded_q & ~write_onehot) | (write_guarded ? write_onehot : '0);
      recheck_q <= (recheck_q | newly_guarded) & ~write_onehot;
      count_reset_q <= (count_reset_q & ~count_clear) | covered;
      tick_q <= tick_now;
    end
  end

  // per-peer summary, one cycle behind the bitmap and carrying the tick it was judged for
  logic [NUM_ENDPOINTS-1:0] peer_blocked_q;
  logic [       TICK_W-1:0] blocked_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_blocked_q <= '1;
      blocked_tick_q <= '0;
    end else begin
      for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
        peer_blocked_q[peer] <= |blocked_q[peer*NUM_CORES+:NUM_CORES];
      end
      blocked_tick_q <= tick_q;
    end
  end

  assign peer_blocked_o = peer_blocked_q;
  assign blocked_tick_o = blocked_tick_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(due_take_pending, due_take_i |-> sack_due_q[due_ctx_o] || nak_due_q[due_ctx_o])
  `THR_ASSERT(one_build_per_context, due_take_i |-> !building_q[due_ctx_o])
  `THR_ASSERT(build_done_marked, build_done_i |-> write_valid_i && building_q[write_ctx_i])
  `THR_ASSERT(age_count_bound, (age_q[2] & age_q[1]) == '0)
  `THR_ASSERT(due_pending_kept, due_pending_q == ((sack_due_q | nak_due_q) & ~building_q))
  `THR_ASSERT(recheck_take_pending, recheck_take_i |-> recheck_q[recheck_ctx_o])
  `THR_ASSERT(set_apart_from_clear,
              !((sack_set_i || nak_set_i || age_set_i) && (sack_clear_i || nak_clear_i)))
  `THR_ASSERT(set_needs_write, sack_set_i || nak_set_i || age_set_i |-> write_valid_i)
  `THR_ASSERT(covered_not_written, covered_valid_i |-> !(write_valid_i && write_ctx_i == covered_ctx_i))
  `THR_ASSERT(count_clear_needs_write, count_clear_i |-> write_valid_i)
  // verilator lint_on SYNCASYNCNET

endmodule
