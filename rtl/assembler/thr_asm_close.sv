`include "thr_assert.svh"

// Close queue, the two close stages, the row and descriptor write queues and
// the done queue that holds each close until its writes are accepted.
module thr_asm_close
  import thr_pkg::*;
  import thr_asm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // append stage
    input logic            [1:0] push_valid_i,
    input thr_close_item_t [1:0] push_item_i,
    input logic            [1:0] row_valid_i,
    input thr_row_wr_t     [1:0] row_i,

    // entry state
    input logic         [OPEN_ASM-1:0][ STREAM_W-1:0] stream_i,
    input logic         [OPEN_ASM-1:0][   SLOT_W-1:0] slot_i,
    input logic         [OPEN_ASM-1:0][NEVENTS_W-1:0] count_i,
    input logic         [OPEN_ASM-1:0][   TICK_W-1:0] tick_i,
    input thr_staging_t [OPEN_ASM-1:0]                staging_i,
    input logic         [OPEN_ASM-1:0][    CRC_W-1:0] crc_i,

    output logic [CLOSE_COUNT_W-1:0] close_count_o,
    output logic [  ROW_COUNT_W-1:0] row_count_o,
    output logic [     OPEN_ASM-1:0] free_set_o,

    // packet read out of its entry, for the checks
    output logic                 released_o,
    output logic [  ENTRY_W-1:0] released_entry_o,
    output logic [   SLOT_W-1:0] released_slot_o,
    output logic [NEVENTS_W-1:0] released_count_o,

    output logic         row_wr_valid_o,
    input  logic         row_wr_ready_i,
    output thr_row_wr_t  row_wr_o,
    output logic         desc_wr_valid_o,
    input  logic         desc_wr_ready_i,
    output thr_desc_wr_t desc_wr_o,

    output logic       close_valid_o,
    input  logic       close_ready_i,
    output thr_close_t close_o,

    output logic pkt_closed_o
);

  localparam int unsigned DescQueueDepth = 4;
  localparam int unsigned DescCountWidth = $clog2(DescQueueDepth + 1);
  localparam int unsigned DoneQueueDepth = 8;
  localparam int unsigned DoneCountWidth = $clog2(DoneQueueDepth + 1);

  // packet waiting until its rows and descriptor are accepted
  typedef struct packed {
    thr_close_t       close;
    logic [TAG_W-1:0] row_tag;
    logic [TAG_W-1:0] desc_tag;
  } done_item_t;

  localparam int unsigned CloseItemWidth = $bits(thr_close_item_t);
  localparam int unsigned DoneItemWidth = $bits(done_item_t);
  localparam int unsigned RowWriteWidth = $bits(thr_row_wr_t);
  localparam int unsigned DescWriteWidth = $bits(thr_desc_wr_t);

  function automatic logic tag_passed(input logic [TAG_W-1:0] done, input logic [TAG_W-1:0] tag);
    logic [TAG_W-1:0] distance;
    distance = done - tag;
    return !distance[TAG_W-1];
  endfunction

  // close stage one: read the entry
  logic                                 close_pop_valid;
  thr_close_item_t                      close_head;
  logic                                 c1_take;
  logic            [      OPEN_ASM-1:0] c1_entry;
  logic            [      STREAM_W-1:0] c1_stream;
  logic            [        SLOT_W-1:0] c1_slot;
  logic            [     NEVENTS_W-1:0] c1_count;
  logic            [        TICK_W-1:0] c1_tick;
  thr_staging_t                         c1_staging;
  logic            [         CRC_W-1:0] c1_crc;
  logic                                 c1_room;
  logic            [               1:0] row_push_ready;
  logic            [DescCountWidth-1:0] desc_count;
  logic            [DoneCountWidth-1:0] done_count;
  logic                                 c2_valid_q;
  logic            [         TAG_W-1:0] rows_pushed_q;

  always_comb begin
    c1_entry = '0;
    c1_entry[close_head.value[ENTRY_W-1:0]] = close_pop_valid && !close_head.marker;
    c1_stream = '0;
    c1_slot = '0;
    c1_count = '0;
    c1_tick = '0;
    c1_staging = '0;
    c1_crc = '0;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      c1_stream |= c1_entry[entry] ? stream_i[entry] : '0;
      c1_slot |= c1_entry[entry] ? slot_i[entry] : '0;
      c1_count |= c1_entry[entry] ? count_i[entry] : '0;
      c1_tick |= c1_entry[entry] ? tick_i[entry] : '0;
      c1_staging |= c1_entry[entry] ? staging_i[entry] : '0;
      c1_crc |= c1_entry[entry] ? crc_i[entry] : '0;
    end
  end

  assign c1_room = (DoneCountWidth + 1)'(done_count) + (DoneCountWidth + 1)'(c2_valid_q) <
                   (DoneCountWidth + 1)'(DoneQueueDepth) &&
                   (DescCountWidth + 1)'(desc_count) + (DescCountWidth + 1)'(c2_valid_q) <
                   (DescCountWidth + 1)'(DescQueueDepth);
  assign c1_take = close_pop_valid && c1_room;
  assign free_set_o = c1_take ? c1_entry : '0;
  assign released_o = c1_take && !close_head.marker;
  assign released_entry_o = close_head.value[ENTRY_W-1:0];
  assign released_slot_o = c1_slot;
  assign released_count_o = c1_count;

  // close queue
  logic            [1:0] close_push_ready;
  // verilator lint_off UNUSEDSIGNAL
  // the closer takes one item per cycle, so lane 1 of the queue output is not read
  logic            [1:0] close_pop_valid_lanes;
  thr_close_item_t [1:0] close_heads;
  // verilator lint_on UNUSEDSIGNAL

  thr_lane_fifo #(
      .WIDTH     (CloseItemWidth),
      .BANK_DEPTH(CLOSE_BANK_DEPTH)
  ) u_close_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(close_push_ready),
      .push_data_i (push_item_i),
      .pop_valid_o (close_pop_valid_lanes),
      .pop_ready_i ({1'b0, c1_take}),
      .pop_data_o  (close_heads),
      .count_o     (close_count_o)
  );

  assign close_pop_valid = close_pop_valid_lanes[0];
  assign close_head = close_heads[0];

  // row write queue, two in and one out per cycle
  // verilator lint_off UNUSEDSIGNAL
  // rows leave one per cycle, so lane 1 of the queue output is not read
  logic        [1:0] row_pop_valid;
  thr_row_wr_t [1:0] row_heads;
  // verilator lint_on UNUSEDSIGNAL

  thr_lane_fifo #(
      .WIDTH     (RowWriteWidth),
      .BANK_DEPTH(ROW_QUEUE_DEPTH / 2)
  ) u_row_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(row_valid_i),
      .push_ready_o(row_push_ready),
      .push_data_i (row_i),
      .pop_valid_o (row_pop_valid),
      .pop_ready_i ({1'b0, row_wr_ready_i}),
      .pop_data_o  (row_heads),
      .count_o     (row_count_o)
  );

  assign row_wr_valid_o = row_pop_valid[0];
  assign row_wr_o = row_heads[0];

  // close stage two: finish the CRC and write the descriptor
  logic                         c2_marker_q;
  logic         [   TICK_W-1:0] c2_tick_q;
  logic         [ STREAM_W-1:0] c2_stream_q;
  logic         [   SLOT_W-1:0] c2_slot_q;
  logic         [NEVENTS_W-1:0] c2_count_q;
  logic         [    CRC_W-1:0] c2_crc_q;
  logic         [  EVENT_W-1:0] c2_last_q;
  logic         [    TAG_W-1:0] c2_row_tag_q;
  logic         [    CRC_W-1:0] c2_crc_last;
  logic         [    CRC_W-1:0] c2_crc;
  logic         [    TAG_W-1:0] rows_done_q;
  logic         [    TAG_W-1:0] descs_pushed_q;
  logic         [    TAG_W-1:0] descs_done_q;
  logic         [    TAG_W-1:0] rows_pushed_d;
  thr_desc_wr_t                 c2_desc;
  done_item_t                   c2_done;
  logic                         c2_desc_push;
  logic                         desc_push_ready;
  logic                         done_push_ready;

  assign rows_pushed_d = rows_pushed_q + TAG_W'(row_valid_i[0]) + TAG_W'(row_valid_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c2_valid_q <= 1'b0;
    end else begin
      c2_valid_q <= c1_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c1_take) begin
      c2_marker_q <= close_head.marker;
      c2_tick_q <= close_head.marker ? close_head.value : c1_tick;
      c2_stream_q <= c1_stream;
      c2_slot_q <= c1_slot;
      c2_count_q <= c1_count;
      c2_crc_q <= c1_crc;
      c2_last_q <= c1_staging[{c1_count[POS_W-1], 1'b0}];
      c2_row_tag_q <= rows_pushed_d;
    end
  end

  thr_crc32_step #(
      .BYTES(FLIT_BYTES)
  ) u_last_crc (
      .crc_i (c2_crc_q),
      .data_i({{(FLIT_W - EVENT_W) {1'b0}}, c2_last_q}),
      .crc_o (c2_crc_last)
  );

  assign c2_crc = c2_count_q[0] ? c2_crc_last : c2_crc_q;
  assign c2_desc_push = c2_valid_q && !c2_marker_q;

  always_comb begin
    c2_desc.slot = c2_slot_q;
    c2_desc.desc.nflits = NFLITS_W'((c2_count_q + 1'b1) >> 1);
    c2_desc.desc.nevents = c2_count_q;
    c2_desc.desc.crc = c2_crc;
    c2_desc.desc.emit_tick = c2_tick_q;
    c2_done.close.marker = c2_marker_q;
    c2_done.close.tick = c2_tick_q;
    c2_done.close.stream = c2_marker_q ? '0 : c2_stream_q;
    c2_done.close.slot = c2_marker_q ? '0 : c2_slot_q;
    c2_done.close.nflits = c2_marker_q ? '0 : c2_desc.desc.nflits;
    c2_done.row_tag = c2_row_tag_q;
    c2_done.desc_tag = descs_pushed_q + TAG_W'(c2_desc_push);
  end

  thr_fifo #(
      .WIDTH(DescWriteWidth),
      .DEPTH(DescQueueDepth)
  ) u_desc_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(c2_desc_push),
      .push_ready_o(desc_push_ready),
      .push_data_i (c2_desc),
      .pop_valid_o (desc_wr_valid_o),
      .pop_ready_i (desc_wr_ready_i),
      .pop_data_o  (desc_wr_o),
      .count_o     (desc_count)
  );

  // closes wait here until their rows and descriptor are accepted
  logic       done_valid;
  done_item_t done_head;

  thr_fifo #(
      .WIDTH(DoneItemWidth),
      .DEPTH(DoneQueueDepth)
  ) u_done_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(c2_valid_q),
      .push_ready_o(done_push_ready),
      .push_data_i (c2_done),
      .pop_valid_o (done_valid),
      .pop_ready_i (close_ready_i && close_valid_o),
      .pop_data_o  (done_head),
      .count_o     (done_count)
  );

  assign close_valid_o = done_valid && (done_head.close.marker || (tag_passed(
      rows_done_q, done_head.row_tag
  ) && tag_passed(
      descs_done_q, done_head.desc_tag
  )));
  assign close_o = done_head.close;
  assign pkt_closed_o = close_valid_o && close_ready_i && !close_o.marker;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_pushed_q <= '0;
      rows_done_q <= '0;
      descs_pushed_q <= '0;
      descs_done_q <= '0;
    end else begin
      rows_pushed_q <= rows_pushed_d;
      rows_done_q <= rows_done_q + TAG_W'(row_wr_valid_o && row_wr_ready_i);
      descs_pushed_q <= descs_pushed_q + TAG_W'(c2_desc_push);
      descs_done_q <= descs_done_q + TAG_W'(desc_wr_valid_o && desc_wr_ready_i);
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(close_queue_room, push_valid_i[1] |-> close_push_ready[1])
  `THR_ASSERT(close_queue_room_single, push_valid_i[0] |-> close_push_ready[0])
  `THR_ASSERT(row_queue_room, row_valid_i[0] |-> row_push_ready[0])
  `THR_ASSERT(row_queue_room_pair, row_valid_i[1] |-> row_push_ready[1])
  `THR_ASSERT(desc_queue_room, c2_desc_push |-> desc_push_ready)
  `THR_ASSERT(done_queue_room, c2_valid_q |-> done_push_ready)
  `THR_ASSERT(closed_not_empty, released_o |-> c1_count != '0)
  `THR_ASSERT(count_in_range, c1_count <= NEVENTS_W'(MAX_EVENTS))
  `THR_ASSERT_HANDSHAKE(row_wr, row_wr_valid_o, row_wr_ready_i, row_wr_o)
  `THR_ASSERT_HANDSHAKE(desc_wr, desc_wr_valid_o, desc_wr_ready_i, desc_wr_o)
  `THR_ASSERT_HANDSHAKE(close, close_valid_o, close_ready_i, close_o)
  `THR_ASSERT_KNOWN(row_ready_known, row_wr_ready_i)
  `THR_ASSERT_KNOWN(close_valid_known, close_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
