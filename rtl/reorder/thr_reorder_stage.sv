`include "thr_assert.svh"

module thr_reorder_stage
  import thr_pkg::*;
#(
    parameter  int unsigned ROWQ_DEPTH = 8,
    localparam int unsigned RowW       = ROW_EVENTS * EVENT_W,
    localparam int unsigned StageSlots = ROW_EVENTS - 1
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              enable_i,
    input logic              hold_i,
    input logic [TICK_W-1:0] rel_tick_i,
    input logic              released_i,

    // events
    input  logic       [1:0] ev_valid_i,
    output logic       [1:0] ev_ready_o,
    input  thr_event_t [1:0] ev_i,

    // whole rows for the bin store
    output logic             row_valid_o,
    input  logic             row_pop_i,
    output logic [BIN_W-1:0] row_bin_o,
    output logic [ RowW-1:0] row_data_o,
    output logic             bin_busy_o,

    // staging of the bin being released
    input  logic                        take_i,
    output thr_event_t [StageSlots-1:0] take_events_o,
    output logic       [           1:0] take_count_o,

    // late events
    output logic       [1:0] late_o,
    output thr_event_t [1:0] late_event_o
);

  localparam int unsigned EntryW = BIN_W + RowW;
  localparam int unsigned RowqCountW = $clog2(ROWQ_DEPTH + 1);

  typedef struct packed {
    logic [BIN_W-1:0] bin;
    logic [RowW-1:0]  data;
  } row_entry_t;

  // Bin staging is a flop array of 64 x 192 bits, above the 4,096-bit rule. The two lanes can
  // write two different bins in one cycle, and no RAM macro takes two writes.
  thr_event_t [NUM_BINS-1:0][StageSlots-1:0] stage_q;
  logic [NUM_BINS-1:0][1:0] count_q;

  logic [1:0] valid_q;
  thr_event_t [1:0] event_q;
  logic [1:0] late;
  logic [1:0] keep;
  logic [1:0][BIN_W-1:0] bin;
  logic [1:0][1:0] count;
  thr_event_t [1:0][StageSlots-1:0] stage;
  logic same_bin;

  logic [1:0] write_en;
  logic [1:0][BIN_W-1:0] write_bin;
  logic [1:0][1:0] write_slot;
  logic [1:0] count_en;
  logic [1:0][1:0] count_value;
  logic [1:0] row_push;
  row_entry_t [1:0] row_entry;

  logic [RowqCountW-1:0] rowq_count;
  logic [ROWQ_DEPTH-1:0] rowq_valid;
  row_entry_t [ROWQ_DEPTH-1:0] rowq_entry;
  row_entry_t rowq_head;
  logic [ROWQ_DEPTH-1:0] rowq_match;

  // input register
  assign ev_ready_o = {2{enable_i && !hold_i && 32'(rowq_count) + 4 <= ROWQ_DEPTH}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      event_q <= '0;
    end else begin
      valid_q <= ev_valid_i & ev_ready_o;
      if (ev_valid_i[0] && ev_ready_o[0]) begin
        event_q <= ev_i;
      end
    end
  end

  // lateness and bins
  always_comb begin
    for (int unsigned l = 0; l < 2; l++) begin
      late[l] = valid_q[l] && (tick_before(event_q[l].tick, rel_tick_i) ||
                               (event_q[l].tick == rel_tick_i && released_i));
      keep[l] = valid_q[l] && !late[l];
      bin[l] = event_q[l].tick[BIN_W-1:0];
      count[l] = count_q[bin[l]];
      stage[l] = stage_q[bin[l]];
    end
    same_bin = keep[0] && keep[1] && bin[0] == bin[1];
  end

  assign late_o       = late;
  assign late_event_o = event_q;

  // staging writes and full rows
  always_comb begin
    write_en    = '0;
    write_bin   = bin;
    write_slot  = count;
    count_en    = '0;
    count_value = '0;
    row_push    = '0;
    row_entry   = '0;
    for (int unsigned l = 0; l < 2; l++) begin
      row_entry[l].bin = bin[l];
    end

    if (same_bin) begin
      count_en[0] = 1'b1;
      unique case (count[0])
        2'd2: begin
          row_push[0]       = 1'b1;
          row_entry[0].data = {event_q[1], event_q[0], stage[0][1], stage[0][0]};
          count_value[0]    = 2'd0;
        end
        2'd3: begin
          row_push[0]       = 1'b1;
          row_entry[0].data = {event_q[0], stage[0][2], stage[0][1], stage[0][0]};
          write_en[1]       = 1'b1;
          write_bin[1]      = bin[0];
          write_slot[1]     = 2'd0;
          count_value[0]    = 2'd1;
        end
        default: begin
          write_en       = 2'b11;
          write_bin[1]   = bin[0];
          write_slot[1]  = count[0] + 2'd1;
          count_value[0] = count[0] + 2'd2;
        end
      endcase
    end else begin
      for (int unsigned l = 0; l < 2; l++) begin
        if (keep[l]) begin
          count_en[l] = 1'b1;
          if (count[l] == 2'd3) begin
            row_push[l]       = 1'b1;
            row_entry[l].data = {event_q[l], stage[l][2], stage[l][1], stage[l][0]};
            count_value[l]    = 2'd0;
          end else begin
            write_en[l]    = 1'b1;
            count_value[l] = count[l] + 2'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NUM_BINS; b++) begin
      for (int unsigned s = 0; s < StageSlots; s++) begin
        if (write_en[0] && write_bin[0] == BIN_W'(b) && write_slot[0] == 2'(s)) begin
          stage_q[b][s] <= event_q[0];
        end else if (write_en[1] && write_bin[1] == BIN_W'(b) && write_slot[1] == 2'(s)) begin
          stage_q[b][s] <= event_q[1];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BINS; b++) begin
        if (count_en[0] && bin[0] == BIN_W'(b)) begin
          count_q[b] <= count_value[0];
        end else if (count_en[1] && bin[1] == BIN_W'(b)) begin
          count_q[b] <= count_value[1];
        end else if (take_i && rel_tick_i[BIN_W-1:0] == BIN_W'(b)) begin
          count_q[b] <= '0;
        end
      end
    end
  end

  // staging handed to delivery
  assign take_events_o = stage_q[rel_tick_i[BIN_W-1:0]];
  assign take_count_o  = count_q[rel_tick_i[BIN_W-1:0]];

  // row queue, with a registered head because the store indexes its bin lists by it
  thr_reorder_pushq #(
      .WIDTH          (EntryW),
      .DEPTH          (ROWQ_DEPTH),
      .PUSHES         (2),
      .REGISTERED_HEAD(1'b1)
  ) u_rowq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (row_push),
      .push_data_i  (row_entry),
      .pop_valid_o  (row_valid_o),
      .pop_ready_i  (row_pop_i),
      .pop_data_o   (rowq_head),
      .count_o      (rowq_count),
      .entry_valid_o(rowq_valid),
      .entry_data_o (rowq_entry)
  );

  assign row_bin_o  = rowq_head.bin;
  assign row_data_o = rowq_head.data;

  // rows of the released bin still on their way to the store
  always_comb begin
    for (int unsigned e = 0; e < ROWQ_DEPTH; e++) begin
      rowq_match[e] = rowq_valid[e] && rowq_entry[e].bin == rel_tick_i[BIN_W-1:0];
    end
  end

  assign bin_busy_o = |rowq_match;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(lanes_in_order, ev_valid_i[1] |-> ev_valid_i[0])
  `THR_ASSERT(ready_in_order, ev_ready_o[1] |-> ev_ready_o[0])
  `THR_ASSERT(row_room, row_push != '0 |-> 32'(rowq_count) + 2 <= ROWQ_DEPTH)
  `THR_ASSERT(no_write_to_taken_bin, take_i |-> !(count_en[0] && bin[0] == rel_tick_i[BIN_W-1:0]))
  `THR_ASSERT(no_write_to_taken_bin_lane1,
              take_i |-> !(count_en[1] && bin[1] == rel_tick_i[BIN_W-1:0]))
  `THR_ASSERT(event_in_window, keep[0] |-> 32'(TICK_W'(event_q[0].tick - rel_tick_i)) <= TICK_AHEAD)
  `THR_ASSERT(event_in_window_lane1,
              keep[1] |-> 32'(TICK_W'(event_q[1].tick - rel_tick_i)) <= TICK_AHEAD)
  `THR_COVER(two_rows, row_push == 2'b11)
  `THR_COVER(same_bin_split, same_bin && count[0] == 2'd3)
  `THR_COVER(late_pair, late == 2'b11)
  // verilator lint_on SYNCASYNCNET

endmodule
