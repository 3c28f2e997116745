`include "thr_assert.svh"

module thr_reorder_admit
  import thr_pkg::*;
#(
    localparam int unsigned OccW   = $clog2(ROB_BLOCKS * BLOCK_EVENTS + 1),
    localparam int unsigned LeaveW = $clog2(BLOCK_EVENTS + 2 * ROW_EVENTS + 1)
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         enable_i,
    input  logic            [FREE_W-1:0] reserve_i,
    input  logic            [TICK_W-1:0] cur_tick_i,
    input  logic            [TICK_W-1:0] rel_tick_i,
    input  thr_rel_step_e                rel_step_i,
    input  logic                         adm_valid_i,
    output logic                         adm_ready_o,
    input  thr_rob_adm_t                 adm_i,
    output logic                         adm_rsp_valid_o,
    output thr_adm_result_e              adm_rsp_o,
    input  logic            [LeaveW-1:0] leave_i,
    output logic            [  OccW-1:0] occupancy_o
);

  // Every bin can hold one partly filled block, so the last NUM_BINS blocks are never promised.
  localparam int unsigned Capacity = (ROB_BLOCKS - NUM_BINS) * BLOCK_EVENTS;
  localparam int unsigned ReserveLimit = ROB_BLOCKS - NUM_BINS;
  localparam int unsigned Steps = 3;

  function automatic logic beyond_window(input logic [TICK_W-1:0] last_tick,
                                         input logic [TICK_W-1:0] rel_tick);
    logic [TICK_W-1:0] beyond;
    beyond = last_tick - rel_tick;
    return !beyond[TICK_W-1] && beyond > TICK_W'(TICK_AHEAD);
  endfunction

  function automatic logic [OccW-1:0] limit_of(input logic [FREE_W-1:0] reserve);
    if (32'(reserve) >= ReserveLimit) begin
      return '0;
    end
    return OccW'(Capacity) - OccW'({reserve, 4'b0000});
  endfunction

  logic pending_q;
  logic [NEVENTS_W-1:0] nevents_q;
  logic [TICK_W-1:0] last_tick;
  logic [Steps-1:0][TICK_W-1:0] rel_next;
  logic [Steps-1:0] too_far_next, too_far_q;
  logic [Steps-1:0] gating_next, gating_q;
  logic [OccW-1:0] room_gating_q;
  logic [OccW:0] room_later_next, room_later_q;
  logic [OccW-1:0] occupancy_d, occupancy_q;
  logic too_far;
  logic gating;
  logic fits;
  logic admit;

  assign adm_ready_o = enable_i;

  // The answer is judged against R of the next cycle, which is the R held now, R + 1 or the local
  // tick plus one. Both flags are found here for each of the three, and the answer picks one set
  // by the step that the release reports, to keep the tick adders out of the answer path.
  always_comb begin
    rel_next[REL_HELD]    = rel_tick_i;
    rel_next[REL_ADVANCE] = rel_tick_i + TICK_W'(1);
    rel_next[REL_PRESET]  = cur_tick_i + TICK_W'(1);
    last_tick = adm_i.emit_tick + TICK_W'(adm_i.ahead_max);
    for (int unsigned step = 0; step < Steps; step++) begin
      too_far_next[step] = beyond_window(last_tick, rel_next[step]);
      gating_next[step]  = tick_before(adm_i.emit_tick, rel_next[step]);
    end
  end

  // Room is kept as the largest occupancy that still admits the packet, so the answer compares
  // the occupancy without an adder. The top bit of the later room marks a packet larger than the
  // limit without the reserve.
  assign room_later_next = {1'b0, limit_of(reserve_i)} - (OccW + 1)'(adm_i.nevents);

  // request capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= 1'b0;
      nevents_q     <= '0;
      too_far_q     <= '0;
      gating_q      <= '0;
      room_gating_q <= '0;
      room_later_q  <= '0;
    end else begin
      pending_q <= adm_valid_i && adm_ready_o;
      if (adm_valid_i && adm_ready_o) begin
        nevents_q     <= adm_i.nevents;
        too_far_q     <= too_far_next;
        gating_q      <= gating_next;
        room_gating_q <= OccW'(Capacity) - OccW'(adm_i.nevents);
        room_later_q  <= room_later_next;
      end
    end
  end

  // decision
  always_comb begin
    unique case (rel_step_i)
      REL_ADVANCE: begin
        too_far = too_far_q[REL_ADVANCE];
        gating  = gating_q[REL_ADVANCE];
      end
      REL_PRESET: begin
        too_far = too_far_q[REL_PRESET];
        gating  = gating_q[REL_PRESET];
      end
      default: begin
        too_far = too_far_q[REL_HELD];
        gating  = gating_q[REL_HELD];
      end
    endcase
    fits = gating ? occupancy_q <= room_gating_q :
        !room_later_q[OccW] && occupancy_q <= room_later_q[OccW-1:0];
    admit = pending_q && !too_far && fits;
  end

  assign adm_rsp_valid_o = pending_q;
  assign adm_rsp_o = too_far ? ADM_WINDOW : fits ? ADM_OK : ADM_ROOM;

  // events promised and not yet delivered or dropped
  always_comb begin
    occupancy_d = occupancy_q + (admit ? OccW'(nevents_q) : '0) - OccW'(leave_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_d;
    end
  end

  assign occupancy_o = occupancy_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(adm_handshake, adm_valid_i, adm_ready_o, adm_i)
  `THR_ASSERT(no_leave_underflow, 32'(occupancy_q) + (admit ? 32'(nevents_q) : 0) >= 32'(leave_i))
  `THR_ASSERT(occupancy_bounded, 32'(occupancy_q) <= Capacity)
  `THR_ASSERT(ahead_ordered, adm_valid_i |-> adm_i.ahead_min <= adm_i.ahead_max)
  `THR_COVER(room_refused, pending_q && !too_far && !fits)
  `THR_COVER(window_refused, pending_q && too_far)
  `THR_COVER(window_moved_by_advance,
             pending_q && rel_step_i == REL_ADVANCE && too_far != too_far_q[REL_HELD])
  `THR_COVER(gating_moved_by_advance,
             pending_q && rel_step_i == REL_ADVANCE && gating != gating_q[REL_HELD])
  `THR_COVER(flags_moved_by_preset, pending_q && rel_step_i == REL_PRESET &&
             {too_far, gating} != {too_far_q[REL_HELD], gating_q[REL_HELD]})

`ifndef SYNTHESIS
  // The request's ticks and the limit as the answering cycle sees them, for the plain form of
  // each rule.
  logic [TICK_W-1:0] emit_tick_q;
  logic [TICK_W-1:0] last_tick_q;
  logic [OccW-1:0] limit_q;
  logic [OccW:0] needed;
  logic direct_too_far;
  logic direct_gating;
  logic direct_fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_tick_q <= '0;
      last_tick_q <= '0;
      limit_q     <= '0;
    end else begin
      limit_q <= limit_of(reserve_i);
      if (adm_valid_i && adm_ready_o) begin
        emit_tick_q <= adm_i.emit_tick;
        last_tick_q <= adm_i.emit_tick + TICK_W'(adm_i.ahead_max);
      end
    end
  end

  always_comb begin
    needed = {1'b0, occupancy_q} + (OccW + 1)'(nevents_q);
    direct_too_far = beyond_window(last_tick_q, rel_tick_i);
    direct_gating = tick_before(emit_tick_q, rel_tick_i);
    direct_fits = direct_gating ? needed <= (OccW + 1)'(Capacity) : needed <= {1'b0, limit_q};
  end

  `THR_ASSERT(window_flag_exact, pending_q |-> too_far == direct_too_far)
  `THR_ASSERT(gating_flag_exact, pending_q |-> gating == direct_gating)
  `THR_ASSERT(room_exact, pending_q |-> fits == direct_fits)
  `THR_COVER(reserve_used, admit && gating && needed > {1'b0, limit_q})
`endif
  // verilator lint_on SYNCASYNCNET

endmodule
