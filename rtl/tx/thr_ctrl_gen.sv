`include "thr_assert.svh"

module thr_ctrl_gen
  import thr_pkg::*;
#(
    parameter int unsigned ITEM_DEPTH = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [WIRE_EP_W-1:0] local_ep_i,
    input logic [  EPOCH_W-1:0] epoch_i,

    // requests from the receive side
    input  logic                               ctrl_valid_i,
    output logic                               ctrl_ready_o,
    input  thr_ctrl_item_t                     ctrl_i,
    input  thr_tick_opt_t  [NUM_ENDPOINTS-1:0] tc_newest_i,
    input  logic           [NUM_ENDPOINTS-1:0] tc_ack_due_i,
    output logic           [NUM_ENDPOINTS-1:0] tc_ack_clear_o,

    // peers with a tick-close on its way
    input logic [NUM_ENDPOINTS-1:0] tclose_pending_i,

    // one-flit control packet to the link
    output logic              hdr_valid_o,
    output logic [FLIT_W-1:0] hdr_o,
    input  logic              pop_i,

    // tick-close leaving
    input logic                     tclose_start_i,
    input logic          [EP_W-1:0] tclose_dst_i,
    input thr_tick_opt_t            tclose_carried_i
);

  localparam int unsigned ItemCountW = $clog2(ITEM_DEPTH + 1);

  // request queue
  logic                            item_valid;
  logic                            item_pop;
  thr_ctrl_item_t                  item;
  logic           [ItemCountW-1:0] item_count;

  thr_fifo #(
      .WIDTH($bits(thr_ctrl_item_t)),
      .DEPTH(ITEM_DEPTH)
  ) u_item_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ctrl_valid_i),
      .push_ready_o(ctrl_ready_o),
      .push_data_i (ctrl_i),
      .pop_valid_o (item_valid),
      .pop_ready_i (item_pop),
      .pop_data_o  (item),
      .count_o     (item_count)
  );

  // output register
  logic                              out_valid_q;
  logic          [       FLIT_W-1:0] out_hdr_q;
  logic          [         EP_W-1:0] out_peer_q;
  logic                              out_ack_q;
  thr_tick_opt_t                     out_carried_q;
  logic          [NUM_ENDPOINTS-1:0] out_peer_mask;
  logic                              out_stale;
  logic                              out_free;
  logic                              load_ack;

  // tick-close acknowledgment candidate
  logic          [NUM_ENDPOINTS-1:0] cleared_q;
  logic          [NUM_ENDPOINTS-1:0] ack_eligible;
  logic          [NUM_ENDPOINTS-1:0] ack_candidates;
  logic          [         EP_W-1:0] next_peer_q;
  logic                              ack_pick_valid_q;
  logic          [         EP_W-1:0] ack_pick_q;
  logic                              ack_found;
  logic          [         EP_W-1:0] ack_found_peer;
  logic                              ack_ready;

  assign ack_eligible = tc_ack_due_i & ~tclose_pending_i & ~cleared_q;

  // round robin from next_peer_q
  always_comb begin
    logic [NUM_ENDPOINTS-1:0] upper;
    upper          = ack_candidates & ({NUM_ENDPOINTS{1'b1}} << next_peer_q);
    ack_found      = |ack_candidates;
    ack_found_peer = '0;
    for (int e = NUM_ENDPOINTS - 1; e >= 0; e--) begin
      if (ack_candidates[e]) begin
        ack_found_peer = EP_W'(e);
      end
    end
    for (int e = NUM_ENDPOINTS - 1; e >= 0; e--) begin
      if (upper[e]) begin
        ack_found_peer = EP_W'(e);
      end
    end
  end

  // The pick is registered and checked again when it loads, because a packet to the same
  // peer may have carried the acknowledgment in between. A loaded PKT_TC_ACK is dropped
  // for the same reason.
  assign out_peer_mask = out_valid_q ? (NUM_ENDPOINTS'(1) << out_peer_q) : '0;
  assign ack_candidates = ack_eligible & ~out_peer_mask;
  assign ack_ready = ack_pick_valid_q && ack_eligible[ack_pick_q] && !out_peer_mask[ack_pick_q];
  assign out_stale = out_valid_q && out_ack_q && !tc_ack_due_i[out_peer_q];
  assign out_free = !out_valid_q || pop_i || out_stale;
  assign item_pop = out_free && item_valid;
  assign load_ack = out_free && !item_valid && ack_ready;
  assign hdr_valid_o = out_valid_q && !out_stale;
  assign hdr_o = out_hdr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_pick_valid_q <= 1'b0;
      ack_pick_q       <= '0;
      next_peer_q      <= '0;
      cleared_q        <= '0;
    end else begin
      ack_pick_valid_q <= ack_found;
      ack_pick_q       <= ack_found_peer;
      cleared_q        <= tc_ack_clear_o;
      if (load_ack) begin
        next_peer_q <= ack_pick_q + 1'b1;
      end
    end
  end

  // header
  thr_ctrl_hdr_t            hdr;
  thr_ack_body_t            ack_body;
  thr_rnr_body_t            rnr_body;
  thr_tick_opt_t            newest;
  logic          [EP_W-1:0] peer;
  logic          [    31:0] crc_state;

  assign peer   = item_valid ? item.peer : ack_pick_q;
  assign newest = tc_newest_i[peer];

  always_comb begin
    ack_body         = '0;
    ack_body.core    = WIRE_CORE_W'(item.core);
    ack_body.seq     = item.seq;
    ack_body.bitmap  = item.bitmap;
    rnr_body         = '0;
    rnr_body.pause   = item.pause;

    hdr              = '0;
    hdr.dst          = WIRE_EP_W'(peer);
    hdr.src          = local_ep_i;
    hdr.epoch        = epoch_i;
    hdr.tc_ack_valid = newest.valid;
    hdr.tc_ack_tick  = newest.tick;
    if (item_valid) begin
      hdr.ptype = item.ptype;
      unique case (item.ptype)
        PKT_SACK, PKT_NAK: hdr.body = CTRL_BODY_W'(ack_body);
        PKT_RNR: hdr.body = CTRL_BODY_W'(rnr_body);
        default: hdr.body = '0;
      endcase
    end else begin
      hdr.ptype = PKT_TC_ACK;
    end
  end

  thr_crc32_step #(
      .BYTES(HDR_CRC_BYTES)
  ) u_crc (
      .crc_i (32'hFFFF_FFFF),
      .data_i(hdr[8*HDR_CRC_BYTES-1:0]),
      .crc_o (crc_state)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_peer_q    <= '0;
      out_ack_q     <= 1'b0;
      out_carried_q <= '0;
    end else if (out_free) begin
      out_valid_q <= item_valid || ack_ready;
      if (item_valid || ack_ready) begin
        out_peer_q    <= peer;
        out_ack_q     <= !item_valid;
        out_carried_q <= newest;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && (item_valid || ack_ready)) begin
      out_hdr_q                  <= hdr;
      out_hdr_q[FLIT_W-1-:CRC_W] <= ~crc_state;
    end
  end

  // acknowledgment carried away
  thr_tick_opt_t out_newest;
  thr_tick_opt_t tclose_newest;

  assign out_newest    = tc_newest_i[out_peer_q];
  assign tclose_newest = tc_newest_i[tclose_dst_i];

  always_comb begin
    tc_ack_clear_o = '0;
    if (pop_i && out_newest.valid && (out_carried_q == out_newest)) begin
      tc_ack_clear_o[out_peer_q] = 1'b1;
    end
    if (tclose_start_i && tclose_newest.valid && (tclose_carried_i == tclose_newest)) begin
      tc_ack_clear_o[tclose_dst_i] = 1'b1;
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(ctrl_handshake, ctrl_valid_i, ctrl_ready_o, ctrl_i)
  `THR_ASSERT(pop_when_valid, pop_i |-> hdr_valid_o)
  `THR_ASSERT(one_leaves, !(pop_i && tclose_start_i))
  `THR_ASSERT(ack_only_when_due, load_ack |-> tc_ack_due_i[ack_pick_q])
  `THR_COVER(item_queue_full, item_count == ItemCountW'(ITEM_DEPTH))
  `THR_COVER(ack_loaded, load_ack)
  `THR_COVER(ack_dropped, out_stale)
  `THR_COVER(ack_suppressed_by_tclose, |(tc_ack_due_i & tclose_pending_i))
  // verilator lint_on SYNCASYNCNET

endmodule
