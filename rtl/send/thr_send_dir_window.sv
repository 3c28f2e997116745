`include "thr_assert.svh"

module thr_send_dir_window
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // directory entries and the changes of this cycle
    input thr_dir_entry_t [NUM_SLOTS-1:0] dir_i,
    input logic                           close_valid_i,
    input logic                           close_drop_i,
    input logic           [ STREAM_W-1:0] close_stream_i,
    input logic                           match_valid_i,
    input logic           [ STREAM_W-1:0] match_stream_i,
    input logic           [NUM_SLOTS-1:0] ack_hit_i,

    // window query
    input  logic [STREAM_W-1:0] win_stream_i,
    input  logic                win_keep_i,
    output logic                win_open_o
);

  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned GROUP = 32;
  localparam int unsigned NUM_GROUPS = NUM_SLOTS / GROUP;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP + 1);

  // Live slots per stream: parked, queued, in flight or held and not acknowledged. The array stays
  // in flops because every cycle reads it at three streams (the update, the new query and the
  // kept one) and writes one.
  logic [ NUM_SLOTS-1:0]                  live;
  logic [ NUM_SLOTS-1:0]                  freed;
  logic [   COUNT_W-1:0]                  count_q      [NUM_STREAMS];

  // update of the operation in S3, registered
  logic                                   upd_valid_q;
  logic                                   upd_add_q;
  logic [  STREAM_W-1:0]                  upd_stream_q;
  logic [NUM_GROUPS-1:0][GROUP_CNT_W-1:0] upd_freed_q;
  logic [   COUNT_W-1:0]                  upd_count;

  always_comb begin
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      live[i] = !dir_i[i].acked
                && (dir_i[i].state inside {SLOT_PARKED, SLOT_QUEUED, SLOT_IN_FLIGHT, SLOT_HELD});
    end
  end

  // every slot that an acknowledgment covers is of the match's stream
  assign freed = ack_hit_i & live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q  <= 1'b0;
      upd_add_q    <= 1'b0;
      upd_stream_q <= '0;
      upd_freed_q  <= '0;
    end else begin
      upd_valid_q  <= close_valid_i || match_valid_i;
      upd_add_q    <= close_valid_i && !close_drop_i;
      upd_stream_q <= close_valid_i ? close_stream_i : match_stream_i;
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        upd_freed_q[g] <= GROUP_CNT_W'($countones(freed[g*GROUP+:GROUP]));
      end
    end
  end

  always_comb begin
    upd_count = count_q[upd_stream_q] + COUNT_W'(upd_add_q);
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      upd_count -= COUNT_W'(upd_freed_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stream = 0; stream < NUM_STREAMS; stream++) begin
        count_q[stream] <= '0;
      end
    end else if (upd_valid_q) begin
      count_q[upd_stream_q] <= upd_count;
    end
  end

  // Window query: a stream is open while it has fewer than 32 live slots, so that its next close
  // would not park. The update not yet written is forwarded, which makes the answer exact for the
  // directory of the query's cycle.
  // With win_keep_i the query is for the stream of the cycle before, which is kept here as well.
  // Both streams are answered and the choice is made after the registers, because the keep flag
  // is late.
  logic [STREAM_W-1:0] win_kept_q;
  logic                win_keep_q;
  logic                win_open_new_q;
  logic                win_open_kept_q;

  logic                hit_new;
  logic                hit_kept;
  logic                open_new;
  logic                open_kept;
  logic                open_update;

  assign open_update = upd_count < COUNT_W'(WINDOW);
  assign hit_new = upd_valid_q && (upd_stream_q == win_stream_i);
  assign hit_kept = upd_valid_q && (upd_stream_q == win_kept_q);
  assign open_new = hit_new ? open_update : count_q[win_stream_i] < COUNT_W'(WINDOW);
  assign open_kept = hit_kept ? open_update : count_q[win_kept_q] < COUNT_W'(WINDOW);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_kept_q      <= '0;
      win_keep_q      <= 1'b0;
      win_open_new_q  <= 1'b0;
      win_open_kept_q <= 1'b0;
    end else begin
      win_kept_q      <= win_keep_i ? win_kept_q : win_stream_i;
      win_keep_q      <= win_keep_i;
      win_open_new_q  <= open_new;
      win_open_kept_q <= open_kept;
    end
  end

  assign win_open_o = win_keep_q ? win_open_kept_q : win_open_new_q;

  // checks
  // verilator lint_off SYNCASYNCNET
`ifndef SYNTHESIS
  function automatic logic [COUNT_W-1:0] live_slots(input logic [STREAM_W-1:0] stream);
    logic [COUNT_W-1:0] sum;
    sum = '0;
    for (int unsigned i = 0; i < NUM_SLOTS; i++) begin
      sum += COUNT_W'(live[i] && (dir_i[i].stream == stream));
    end
    return sum;
  endfunction

  function automatic logic [COUNT_W-1:0] stream_count(input logic [STREAM_W-1:0] stream);
    return (upd_valid_q && (upd_stream_q == stream)) ? upd_count : count_q[stream];
  endfunction
`endif

  `THR_ASSERT(close_and_match_one_stream,
              close_valid_i && match_valid_i |-> close_stream_i == match_stream_i)
  `THR_ASSERT(freed_of_match_stream, freed == '0 || match_valid_i)
  `THR_ASSERT(count_no_wrap, !upd_valid_q || (upd_count <= COUNT_W'(NUM_SLOTS)))
  `THR_ASSERT(count_is_live_query, stream_count(win_stream_i) == live_slots(win_stream_i))
  `THR_ASSERT(count_is_live_kept, stream_count(win_kept_q) == live_slots(win_kept_q))
  `THR_ASSERT(count_is_live_update, stream_count(upd_stream_q) == live_slots(upd_stream_q))
  // verilator lint_on SYNCASYNCNET

endmodule
