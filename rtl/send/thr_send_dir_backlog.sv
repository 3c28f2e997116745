`include "thr_assert.svh"

module thr_send_dir_backlog
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input thr_dir_entry_t [NUM_SLOTS-1:0] dir_i,
    input logic           [          9:0] low_mark_i,

    // closes taken at the send side's port and written to the directory
    input logic                close_in_i,
    input logic [NFLITS_W-1:0] close_in_nflits_i,
    input logic                close_wr_i,
    input logic [NFLITS_W-1:0] close_wr_nflits_i,

    // closes queued in the assembler in the cycle before, markers left out
    input logic [1:0] close_new_i,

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
  localparam int unsigned SUM_LAG = 3;
  logic [ NUM_PARTS-1:0][ PART_FLITS_W-1:0] part_backlog_q;
  logic [NUM_GROUPS-1:0][GROUP_FLITS_W-1:0] group_backlog_q;
  logic [ NUM_PARTS-1:0][ PART_FLITS_W-1:0] part_ready_q;
  logic [NUM_GROUPS-1:0][GROUP_FLITS_W-1:0] group_ready_q;
  logic [ BACKLOG_W-1:0]                    backlog_q;
  logic                                     below_mark_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_backlog_q <= '0;
      group_backlog_q <= '0;
      backlog_q <= '0;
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
      backlog_q    <= sum_backlog(group_backlog_q);
      below_mark_q <= sum_backlog(group_ready_q) < BACKLOG_W'(low_mark_i);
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

  // Flits of the closes taken at the port that the registered sum does not show yet. A close
  // written to the directory reaches the sum three cycles later, and leaves this count then.
  logic [ BACKLOG_W-1:0]                  transit_q;
  logic [   SUM_LAG-1:0]                  written_q;
  logic [   SUM_LAG-1:0][NFLITS_W-1:0]    written_nflits_q;
  logic [ BACKLOG_W-1:0]                  close_in_flits;
  logic [ BACKLOG_W-1:0]                  written_flits;

  assign close_in_flits = close_in_i ? BACKLOG_W'(close_in_nflits_i) + 1'b1 : '0;
  assign written_flits = written_q[SUM_LAG-1] ? BACKLOG_W'(written_nflits_q[SUM_LAG-1]) + 1'b1 : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transit_q <= '0;
      written_q <= '0;
      written_nflits_q <= '0;
    end else begin
      transit_q <= transit_q + close_in_flits - written_flits;
      written_q <= {written_q[SUM_LAG-2:0], close_wr_i};
      written_nflits_q <= {written_nflits_q[SUM_LAG-2:0], close_wr_nflits_i};
    end
  end

  // Closes that the assembler has queued and not yet handed to the port count as full packets,
  // so that a close decided in one cycle holds back every open from the next. A close queued in
  // this cycle is added after the register, through the three flags.
  localparam int unsigned PACKET_MAX = 1 << NFLITS_W;
  localparam int unsigned ESTIMATE_W = BACKLOG_W + 2;
  logic [      SLOT_W:0] queued_q;
  logic [      SLOT_W:0] queued_d;
  logic [           1:0] new_count;
  logic [ESTIMATE_W-1:0] estimate;
  logic [           2:0] full_q;

  assign new_count = 2'(close_new_i[0]) + 2'(close_new_i[1]);
  assign queued_d = queued_q + (SLOT_W + 1)'(new_count) - (SLOT_W + 1)'(close_in_i);
  assign estimate = ESTIMATE_W'(backlog_q) + ESTIMATE_W'(transit_q) + ESTIMATE_W'(close_in_flits)
                    + ESTIMATE_W'(queued_d) * ESTIMATE_W'(PACKET_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
      full_q   <= '0;
    end else begin
      queued_q <= queued_d;
      for (int unsigned k = 0; k < 3; k++) begin
        full_q[k] <= estimate + ESTIMATE_W'(k * PACKET_MAX) >= ESTIMATE_W'(BACKLOG_LIMIT);
      end
    end
  end

  logic backlog_full;

  assign backlog_full = full_q[0] || (close_new_i != '0 && full_q[1]) || (&close_new_i && full_q[2]);

  assign backlog_full_o = backlog_full;
  assign below_mark_o   = below_mark_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(transit_covers_writes, transit_q + close_in_flits >= written_flits)
  `THR_ASSERT(queued_covers_closes, !close_in_i || queued_q != '0 || new_count != '0)
  // verilator lint_on SYNCASYNCNET

endmodule
