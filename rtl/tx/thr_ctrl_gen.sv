`include "thr_assert.svh"

module thr_ctrl_gen
  import thr_pkg::*;
#(
    parameter int unsigned ITEM_DEPTH = 4,
    parameter int unsigned SKIP_DEPTH = 2,
    parameter int unsigned RS_DEPTH   = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic      [    WIRE_EP_W-1:0] local_ep_i,
    input thr_pair_t [NUM_ENDPOINTS-1:0] pair_i,
    input logic      [NUM_ENDPOINTS-1:0] restarting_i,

    // requests from the receive side
    input  logic                               ctrl_valid_i,
    output logic                               ctrl_ready_o,
    input  thr_ctrl_item_t                     ctrl_i,
    input  thr_tick_opt_t  [NUM_ENDPOINTS-1:0] tc_newest_i,
    input  logic           [NUM_ENDPOINTS-1:0] tc_ack_due_i,
    output logic           [NUM_ENDPOINTS-1:0] tc_ack_clear_o,

    // stream-skip requests from the send side
    input  logic          skip_valid_i,
    output logic          skip_ready_o,
    input  thr_skip_req_t skip_i,

    // resync messages
    input  logic        rs_tx_valid_i,
    output logic        rs_tx_ready_o,
    input  thr_rs_msg_t rs_tx_i,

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
  localparam int unsigned SkipCountW = $clog2(SKIP_DEPTH + 1);
  localparam int unsigned RsCountW = $clog2(RS_DEPTH + 1);

  typedef enum logic [1:0] {
    SRC_ITEM,
    SRC_SKIP,
    SRC_RS,
    SRC_ACK
  } source_e;

  // request queues
  logic                            item_valid;
  logic                            item_pop;
  thr_ctrl_item_t                  item;
  logic           [ItemCountW-1:0] item_count;
  logic                            skip_valid;
  logic                            skip_pop;
  thr_skip_req_t                   skip;
  logic           [SkipCountW-1:0] skip_count;
  logic                            rs_valid;
  logic                            rs_pop;
  thr_rs_msg_t                     rs;
  logic           [  RsCountW-1:0] rs_count;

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

  thr_fifo #(
      .WIDTH($bits(thr_skip_req_t)),
      .DEPTH(SKIP_DEPTH)
  ) u_skip_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(skip_valid_i),
      .push_ready_o(skip_ready_o),
      .push_data_i (skip_i),
      .pop_valid_o (skip_valid),
      .pop_ready_i (skip_pop),
      .pop_data_o  (skip),
      .count_o     (skip_count)
  );

  thr_fifo #(
      .WIDTH($bits(thr_rs_msg_t)),
      .DEPTH(RS_DEPTH)
  ) u_rs_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rs_tx_valid_i),
      .push_ready_o(rs_tx_ready_o),
      .push_data_i (rs_tx_i),
      .pop_valid_o (rs_valid),
      .pop_ready_i (rs_pop),
      .pop_data_o  (rs),
      .count_o     (rs_count)
  );

  // output register
  logic                              out_valid_q;
  logic          [       FLIT_W-1:0] out_hdr_q;
  logic          [         EP_W-1:0] out_peer_q;
  logic          [NUM_ENDPOINTS-1:0] out_onehot_q;
  logic                              out_ack_q;
  logic                              out_carries_q;
  logic                              out_stale_q;
  thr_tick_opt_t                     out_carried_q;
  logic          [NUM_ENDPOINTS-1:0] out_peer_mask;
  logic                              out_free;
  logic                              load;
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

  assign ack_eligible = tc_ack_due_i & ~tclose_pending_i & ~cleared_q & ~restarting_i;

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
  // for the same reason, one cycle after its due bit falls, so that the grant does not
  // wait for a select by peer.
  assign out_peer_mask = out_valid_q ? out_onehot_q : '0;
  assign ack_candidates = ack_eligible & ~out_peer_mask;
  assign ack_ready = ack_pick_valid_q && ack_eligible[ack_pick_q] && !out_peer_mask[ack_pick_q];
  // A header to a pair that has begun a restart is of the old run. It is held back from the
  // cycle the restart begins and dropped in the next one. The peer is kept one-hot beside the
  // header, so that the restart bit reaches the grant through an AND-OR rather than a select.
  logic out_restarting;

  assign out_restarting = out_carries_q && ((restarting_i & out_onehot_q) != '0);
  assign out_free = !out_valid_q || pop_i || out_stale_q;
  assign hdr_valid_o = out_valid_q && !out_stale_q && !out_restarting;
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

  // source of the next header, rotating among the three queues
  source_e last_q;
  source_e source;
  logic    any_request;

  always_comb begin
    source = SRC_ACK;
    unique case (last_q)
      SRC_ITEM: begin
        if (skip_valid) source = SRC_SKIP;
        else if (rs_valid) source = SRC_RS;
        else if (item_valid) source = SRC_ITEM;
      end
      SRC_SKIP: begin
        if (rs_valid) source = SRC_RS;
        else if (item_valid) source = SRC_ITEM;
        else if (skip_valid) source = SRC_SKIP;
      end
      default: begin
        if (item_valid) source = SRC_ITEM;
        else if (skip_valid) source = SRC_SKIP;
        else if (rs_valid) source = SRC_RS;
      end
    endcase
  end

  assign any_request = item_valid || skip_valid || rs_valid;
  assign load_ack = out_free && !any_request && ack_ready;
  assign load = out_free && (any_request || ack_ready);
  assign item_pop = out_free && (source == SRC_ITEM);
  assign skip_pop = out_free && (source == SRC_SKIP);
  assign rs_pop = out_free && (source == SRC_RS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= SRC_RS;
    end else if (out_free && any_request) begin
      last_q <= source;
    end
  end

  // header
  thr_ctrl_hdr_t               hdr;
  thr_ack_body_t               ack_body;
  thr_rnr_body_t               rnr_body;
  thr_skip_body_t              skip_body;
  thr_resync_body_t            rs_body;
  thr_stream_t                 skip_stream;
  thr_tick_opt_t               newest;
  logic             [EP_W-1:0] peer;
  logic                        carries;
  logic             [    31:0] crc_state;

  assign skip_stream = thr_stream_t'(skip.stream);

  always_comb begin
    unique case (source)
      SRC_ITEM: peer = item.peer;
      SRC_SKIP: peer = skip_stream.ep;
      SRC_RS:   peer = rs.peer;
      default:  peer = ack_pick_q;
    endcase
  end

  // a SKIP names the stream of the request, a SKIP_ACK echoes the item
  logic [WIRE_CORE_W-1:0] skip_core;
  logic [      SEQ_W-1:0] skip_seq;

  assign skip_core = (source == SRC_SKIP) ? WIRE_CORE_W'(skip_stream.core) : WIRE_CORE_W'(item.core);
  assign skip_seq = (source == SRC_SKIP) ? skip.seq : item.seq;

  // resync messages carry no tick-close acknowledgment, because their epoch is not checked
  assign newest = tc_newest_i[peer];
  assign carries = source != SRC_RS;

  // An item or SKIP built in an earlier pair epoch, or for a pair that is restarting, is of the
  // run before the restart. It is loaded as stale and dropped unsent.
  logic old_run;

  always_comb begin
    unique case (source)
      SRC_ITEM: old_run = item.epoch != pair_i[peer].epoch;
      SRC_SKIP: old_run = skip.epoch != pair_i[peer].epoch;
      default:  old_run = 1'b0;
    endcase
    if (carries && restarting_i[peer]) begin
      old_run = 1'b1;
    end
  end

  always_comb begin
    ack_body         = '0;
    ack_body.core    = WIRE_CORE_W'(item.core);
    ack_body.seq     = item.seq;
    ack_body.bitmap  = item.bitmap;
    rnr_body         = '0;
    rnr_body.pause   = item.pause;
    rnr_body.release_tick = item.release_tick;
    skip_body        = '0;
    skip_body.core   = skip_core;
    skip_body.seq    = skip_seq;
    rs_body          = '0;
    rs_body.reset_id = rs.reset_id;
    rs_body.epoch    = rs.epoch;
    rs_body.kept     = rs.kept;

    hdr              = '0;
    hdr.dst          = WIRE_EP_W'(peer);
    hdr.src          = local_ep_i;
    hdr.epoch        = pair_i[peer].epoch;
    hdr.tc_ack_valid = newest.valid;
    hdr.tc_ack_tick  = newest.tick;
    unique case (source)
      SRC_ITEM: begin
        hdr.ptype = item.ptype;
        unique case (item.ptype)
          PKT_SACK, PKT_NAK: hdr.body = CTRL_BODY_W'(ack_body);
          PKT_RNR: hdr.body = CTRL_BODY_W'(rnr_body);
          PKT_SKIP_ACK: hdr.body = CTRL_BODY_W'(skip_body);
          default: hdr.body = '0;
        endcase
      end
      SRC_SKIP: begin
        hdr.ptype = PKT_SKIP;
        hdr.body  = CTRL_BODY_W'(skip_body);
      end
      SRC_RS: begin
        hdr.ptype        = rs.ptype;
        hdr.epoch        = rs.epoch;
        hdr.tc_ack_valid = 1'b0;
        hdr.tc_ack_tick  = '0;
        hdr.body         = CTRL_BODY_W'(rs_body);
      end
      default: hdr.ptype = PKT_TC_ACK;
    endcase
  end

  thr_crc32_step #(
      .BYTES(HDR_CRC_BYTES)
  ) u_crc (
      .crc_i (32'hFFFF_FFFF),
      .data_i(hdr[8*HDR_CRC_BYTES-1:0]),
      .crc_o (crc_state)
  );

  // acknowledgment carried away
  thr_tick_opt_t out_newest;
  thr_tick_opt_t tclose_newest;
  logic          tclose_clears;

  assign out_newest = tc_newest_i[out_peer_q];
  assign tclose_newest = tc_newest_i[tclose_dst_i];
  assign tclose_clears = tclose_start_i && tclose_newest.valid &&
      (tclose_carried_i == tclose_newest);

  always_comb begin
    tc_ack_clear_o = '0;
    if (pop_i && out_carries_q && out_newest.valid && (out_carried_q == out_newest)) begin
      tc_ack_clear_o[out_peer_q] = 1'b1;
    end
    if (tclose_clears) begin
      tc_ack_clear_o[tclose_dst_i] = 1'b1;
    end
  end

  // A loaded PKT_TC_ACK turns stale when a tick-close to its peer carries the
  // acknowledgment, or when the due bit falls for any other reason.
  logic out_stale_d;

  always_comb begin
    out_stale_d = out_stale_q || out_restarting;
    if (out_ack_q && (!tc_ack_due_i[out_peer_q] ||
                      (tclose_clears && (tclose_dst_i == out_peer_q)))) begin
      out_stale_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q   <= 1'b0;
      out_peer_q    <= '0;
      out_onehot_q  <= '0;
      out_ack_q     <= 1'b0;
      out_carries_q <= 1'b0;
      out_stale_q   <= 1'b0;
      out_carried_q <= '0;
    end else if (out_free) begin
      out_valid_q <= load;
      out_stale_q <= load && old_run;
      if (load) begin
        out_peer_q    <= peer;
        out_onehot_q  <= NUM_ENDPOINTS'(1) << peer;
        out_ack_q     <= !any_request;
        out_carries_q <= carries;
        out_carried_q <= newest;
      end
    end else begin
      out_stale_q <= out_stale_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_hdr_q                  <= hdr;
      out_hdr_q[FLIT_W-1-:CRC_W] <= ~crc_state;
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(ctrl_handshake, ctrl_valid_i, ctrl_ready_o, ctrl_i)
  `THR_ASSERT_HANDSHAKE(skip_handshake, skip_valid_i, skip_ready_o, skip_i)
  `THR_ASSERT_HANDSHAKE(rs_handshake, rs_tx_valid_i, rs_tx_ready_o, rs_tx_i)
  `THR_ASSERT(pop_when_valid, pop_i |-> hdr_valid_o)
  `THR_ASSERT(onehot_of_peer, out_valid_q |-> out_onehot_q == NUM_ENDPOINTS'(1) << out_peer_q)
  `THR_ASSERT(one_leaves, !(pop_i && tclose_start_i))
  `THR_ASSERT(ack_only_when_due, load_ack |-> tc_ack_due_i[ack_pick_q])
  `THR_ASSERT(rs_type, rs_valid |-> rs.ptype inside {PKT_RS_REQ, PKT_RS_ACK, PKT_RS_CONF})
  `THR_ASSERT(skip_ack_type,
              item_valid |-> item.ptype inside {PKT_SACK, PKT_NAK, PKT_RNR, PKT_SKIP_ACK})
  `THR_COVER(item_queue_full, item_count == ItemCountW'(ITEM_DEPTH))
  `THR_COVER(skip_queue_full, skip_count == SkipCountW'(SKIP_DEPTH))
  `THR_COVER(rs_queue_full, rs_count == RsCountW'(RS_DEPTH))
  `THR_COVER(three_sources, item_valid && skip_valid && rs_valid && out_free)
  `THR_COVER(ack_loaded, load_ack)
  `THR_COVER(ack_dropped, out_valid_q && out_stale_q)
  `THR_COVER(ack_suppressed_by_tclose, |(tc_ack_due_i & tclose_pending_i))
  `THR_COVER(old_run_loaded, load && old_run)
  `THR_COVER(old_run_held, out_valid_q && !out_stale_q && out_restarting)
  // verilator lint_on SYNCASYNCNET

endmodule
