`include "thr_assert.svh"

module thr_send_dir_backlog
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input thr_dir_entry_t [NUM_SLOTS-1:0] dir_i,
    input logic           [          9:0] low_mark_i,

    output logic backlog_full_o,
    output logic below_mark_o
);

  localparam int unsigned GROUP = 32;
  localparam int unsigned NUM_GROUPS = NUM_SLOTS / GROUP;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP + 1);

  // unsent backlog in three steps, flits of parked and queued packets not yet read once
  localparam int unsigned PART = 8;
  localparam int unsigned NUM_PARTS = NUM_SLOTS / PART;
  localparam int unsigned PARTS_PER_GROUP = GROUP / PART;
  localparam int unsigned PART_FLITS_W = $clog2(PART + 1) + NFLITS_W;
  localparam int unsigned GROUP_FLITS_W = GROUP_CNT_W + NFLITS_W;
  logic [ NUM_PARTS-1:0][ PART_FLITS_W-1:0] part_backlog_q;
  logic [NUM_GROUPS-1:0][GROUP_FLITS_W-1:0] group_backlog_q;
  logic [ NUM_PARTS-1:0][ PART_FLITS_W-1:0] part_ready_q;
  logic [NUM_GROUPS-1:0][GROUP_FLITS_W-1:0] group_ready_q;
  logic                                     backlog_full_q;
  logic                                     below_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_backlog_q <= '0;
      group_backlog_q <= '0;
      backlog_full_q <= 1'b0;
      part_ready_q <= '0;
      group_ready_q <= '0;
      below_mark_q <= 1'b1;
    end else begin
      for (int unsigned k = 0; k < NUM_PARTS; k++) begin
        logic [PART_FLITS_W-1:0] sum;
        logic [PART_FLITS_W-1:0] ready;
        sum   = '0;
        ready = '0;
        for (int unsigned i = k * PART; i < (k + 1) * PART; i++) begin
          if ((dir_i[i].state inside {SLOT_PARKED, SLOT_QUEUED}) && dir_i[i].fresh
              && !dir_i[i].excused) begin
            sum += PART_FLITS_W'(dir_i[i].nflits) + 1'b1;
          end
          // new data that can leave now
          if ((dir_i[i].state == SLOT_QUEUED) && dir_i[i].fresh && !dir_i[i].excused) begin
            ready += PART_FLITS_W'(dir_i[i].nflits) + 1'b1;
          end
        end
        part_backlog_q[k] <= sum;
        part_ready_q[k]   <= ready;
      end
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        logic [GROUP_FLITS_W-1:0] sum;
        logic [GROUP_FLITS_W-1:0] ready;
        sum   = '0;
        ready = '0;
        for (int unsigned k = g * PARTS_PER_GROUP; k < (g + 1) * PARTS_PER_GROUP; k++) begin
          sum += GROUP_FLITS_W'(part_backlog_q[k]);
          ready += GROUP_FLITS_W'(part_ready_q[k]);
        end
        group_backlog_q[g] <= sum;
        group_ready_q[g]   <= ready;
      end
      backlog_full_q <= sum_backlog(group_backlog_q) >= BACKLOG_LIMIT;
      below_mark_q   <= sum_backlog(group_ready_q) < BACKLOG_W'(low_mark_i);
    end
  end

  function automatic logic [BACKLOG_W-1:0] sum_backlog(
      input logic [NUM_GROUPS-1:0][GROUP_FLITS_W-1:0] groups);
    logic [BACKLOG_W-1:0] sum;
    sum = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      sum += BACKLOG_W'(groups[g]);
    end
    return sum;
  endfunction

  assign backlog_full_o = backlog_full_q;
  assign below_mark_o   = below_mark_q;

endmodule
