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
    input  logic            [TICK_W-1:0] rel_tick_i,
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

  logic pending_q;
  logic [NEVENTS_W-1:0] nevents_q;
  logic [TICK_W-1:0] emit_tick_q;
  logic [TICK_W-1:0] last_tick_q;
  logic [OccW-1:0] occupancy_d, occupancy_q;
  logic [OccW-1:0] limit_q;
  logic [TICK_W-1:0] beyond;
  logic [OccW:0] needed;
  logic too_far;
  logic gating;
  logic fits;
  logic admit;

  assign adm_ready_o = enable_i;

  // request capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      nevents_q   <= '0;
      emit_tick_q <= '0;
      last_tick_q <= '0;
    end else begin
      pending_q <= adm_valid_i && adm_ready_o;
      if (adm_valid_i && adm_ready_o) begin
        nevents_q   <= adm_i.nevents;
        emit_tick_q <= adm_i.emit_tick;
        last_tick_q <= adm_i.emit_tick + TICK_W'(adm_i.ahead_max);
      end
    end
  end

  // limit without the reserve
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else if (32'(reserve_i) >= ReserveLimit) begin
      limit_q <= '0;
    end else begin
      limit_q <= OccW'(Capacity) - OccW'({reserve_i, 4'b0000});
    end
  end

  // decision
  always_comb begin
    beyond  = last_tick_q - rel_tick_i;
    too_far = !beyond[TICK_W-1] && beyond > TICK_W'(TICK_AHEAD);
    gating  = tick_before(emit_tick_q, rel_tick_i);
    needed  = {1'b0, occupancy_q} + (OccW + 1)'(nevents_q);
    fits    = gating ? needed <= (OccW + 1)'(Capacity) : needed <= {1'b0, limit_q};
    admit   = pending_q && !too_far && fits;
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
  `THR_COVER(reserve_used, admit && gating && needed > {1'b0, limit_q})
  `THR_COVER(room_refused, pending_q && !too_far && !fits)
  `THR_COVER(window_refused, pending_q && too_far)
  // verilator lint_on SYNCASYNCNET

endmodule
