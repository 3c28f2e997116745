`include "thr_assert.svh"

module thr_rx_data
  import thr_pkg::*;
  import thr_rx_pkg::*;
#(
    parameter int unsigned STREAM_DEPTH = 8,
    localparam int unsigned PtrW = $clog2(VC0_CREDITS),
    localparam int unsigned FreeW = $clog2(MAX_PAYLOAD_FLITS + 2),
    localparam int unsigned StreamCountW = $clog2(STREAM_DEPTH + 1)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input thr_pair_t       [NUM_ENDPOINTS-1:0] pair_i,
    input logic                                restart_valid_i,
    input logic            [         EP_W-1:0] restart_peer_i,

    // data channel buffer
    input  logic               good_i,
    input  logic [AHEAD_W-1:0] ahead_min_i,
    input  logic [AHEAD_W-1:0] ahead_max_i,
    input  logic [     PtrW:0] commit_ptr_i,
    output logic [   PtrW-1:0] rd_addr_a_o,
    input  logic [ FLIT_W-1:0] rd_data_a_i,
    output logic [   PtrW-1:0] rd_addr_b_o,
    input  logic [ FLIT_W-1:0] rd_data_b_i,
    output logic [  FreeW-1:0] free_o,

    // headers to the context pipeline
    output logic       op_valid_o,
    input  logic       op_ready_i,
    output thr_rx_op_t op_o,

    // verdicts back in packet order
    input  logic                              stream_valid_i,
    input  thr_rx_stream_t                    stream_i,
    output logic           [StreamCountW-1:0] stream_count_o,
    output logic                              stream_done_o,

    // piggybacked acknowledgments
    output logic        pb_valid_o,
    input  logic        pb_ready_i,
    output thr_ack_in_t pb_o,

    // events to the reorder buffer
    output logic       [1:0] ev_valid_o,
    input  logic       [1:0] ev_ready_i,
    output thr_event_t [1:0] ev_o
);

  localparam int unsigned MetaDepth = VC0_CREDITS / 2;
  localparam int unsigned PbDepth = 4;

  typedef logic [PtrW:0] ptr_t;

  // ahead range of each committed packet
  logic                 meta_valid;
  logic [2*AHEAD_W-1:0] meta_data;
  logic                 meta_push_ready;
  logic                 header_pop;
  logic                 hdr_read;

  thr_fifo #(
      .WIDTH(2 * AHEAD_W),
      .DEPTH(MetaDepth)
  ) u_meta (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(good_i),
      .push_ready_o(meta_push_ready),
      .push_data_i ({ahead_max_i, ahead_min_i}),
      .pop_valid_o (meta_valid),
      .pop_ready_i (hdr_read),
      .pop_data_o  (meta_data),
      // one entry per committed packet, bounded by the buffer
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // header read
  // The header is registered before the piggyback filter, because the buffer read and the
  // per-peer lookup do not fit one cycle together.
  ptr_t          hdr_ptr_q;
  // verilator lint_off UNUSEDSIGNAL
  // the crc and the checked fields are not needed past the parser
  thr_data_hdr_t hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic          hdr_avail;
  logic          hdr_valid_q;
  thr_rx_op_t    hdr_op_q;
  thr_pb_ack_t   hdr_pb_q;

  assign hdr = rd_data_a_i;
  assign rd_addr_a_o = hdr_ptr_q[PtrW-1:0];
  assign hdr_avail = hdr_ptr_q != commit_ptr_i;
  assign hdr_read = hdr_avail && (!hdr_valid_q || header_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_ptr_q <= '0;
      hdr_valid_q <= 1'b0;
      hdr_op_q <= '0;
      hdr_pb_q <= '0;
    end else begin
      if (header_pop) begin
        hdr_valid_q <= 1'b0;
      end
      if (hdr_read) begin
        hdr_ptr_q <= hdr_ptr_q + ptr_t'(hdr.nflits) + 1'b1;
        hdr_valid_q <= 1'b1;
        hdr_op_q.kind <= OP_DATA;
        hdr_op_q.ctx <= {hdr.src[EP_W-1:0], hdr.core[CORE_W-1:0]};
        hdr_op_q.seq <= hdr.seq;
        hdr_op_q.epoch <= hdr.epoch;
        hdr_op_q.emit_tick <= hdr.emit_tick;
        hdr_op_q.nflits <= hdr.nflits;
        hdr_op_q.nevents <= hdr.nevents;
        hdr_op_q.ahead_min <= meta_data[AHEAD_W-1:0];
        hdr_op_q.ahead_max <= meta_data[2*AHEAD_W-1:AHEAD_W];
        hdr_pb_q.valid <= hdr.ack_valid;
        hdr_pb_q.core <= hdr.ack_core;
        hdr_pb_q.seq <= hdr.ack_seq;
      end
    end
  end

  // header pop and piggyback filter
  logic        [         EP_W-1:0] src;
  logic                            op_valid_q;
  thr_rx_op_t                      op_q;
  thr_pb_ack_t [NUM_ENDPOINTS-1:0] last_pb_q;
  thr_pb_ack_t                     seen_pb;
  logic                            pb_new;
  logic                            pb_push_ready;

  assign src = hdr_op_q.ctx[RX_CTX_W-1:CORE_W];
  assign seen_pb.valid = 1'b1;
  assign seen_pb.core = hdr_pb_q.core;
  assign seen_pb.seq = hdr_pb_q.seq;
  assign pb_new = hdr_pb_q.valid && pair_i[src].up && hdr_op_q.epoch == pair_i[src].epoch &&
      last_pb_q[src] != seen_pb;
  assign header_pop = hdr_valid_q && (!op_valid_q || op_ready_i) && (!pb_new || pb_push_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
      op_q <= '0;
      last_pb_q <= '0;
    end else begin
      if (op_ready_i) begin
        op_valid_q <= 1'b0;
      end
      if (header_pop) begin
        op_valid_q <= 1'b1;
        op_q <= hdr_op_q;
        if (pb_new) begin
          last_pb_q[src] <= seen_pb;
        end
      end
      if (restart_valid_i) begin
        last_pb_q[restart_peer_i] <= '0;
      end
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o = op_q;

  thr_ack_in_t pb_entry;

  assign pb_entry.kind = ACK_CUM;
  assign pb_entry.stream = {hdr_pb_q.core[CORE_W-1:0], src};
  assign pb_entry.seq = hdr_pb_q.seq;
  assign pb_entry.bitmap = '0;

  thr_fifo #(
      .WIDTH($bits(thr_ack_in_t)),
      .DEPTH(PbDepth)
  ) u_pb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(header_pop && pb_new),
      .push_ready_o(pb_push_ready),
      .push_data_i (pb_entry),
      .pop_valid_o (pb_valid_o),
      .pop_ready_i (pb_ready_i),
      .pop_data_o  (pb_o),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // verdicts in packet order
  logic           head_valid;
  thr_rx_stream_t head;
  logic           head_pop;

  thr_fifo #(
      .WIDTH($bits(thr_rx_stream_t)),
      .DEPTH(STREAM_DEPTH)
  ) u_stream (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(stream_valid_i),
      // the context pipeline counts its own entries in flight against the depth
      // verilator lint_off PINCONNECTEMPTY
      .push_ready_o(),
      // verilator lint_on PINCONNECTEMPTY
      .push_data_i (stream_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head),
      .count_o     (stream_count_o)
  );

  // event streamer, two events per flit
  ptr_t                 pos_q;
  logic                 active_q;
  logic [ NFLITS_W-1:0] flits_left_q;
  logic [NEVENTS_W-1:0] events_left_q;
  logic                 half_q;
  logic                 take0;
  logic                 take1;
  logic                 flit_done;

  assign rd_addr_b_o = pos_q[PtrW-1:0];
  assign head_pop = !active_q && head_valid;

  always_comb begin
    ev_valid_o = '0;
    ev_o[0] = half_q ? rd_data_b_i[2*EVENT_W-1:EVENT_W] : rd_data_b_i[EVENT_W-1:0];
    ev_o[1] = rd_data_b_i[2*EVENT_W-1:EVENT_W];
    if (active_q) begin
      ev_valid_o[0] = 1'b1;
      ev_valid_o[1] = !half_q && events_left_q > NEVENTS_W'(1);
    end
  end

  assign take0 = ev_valid_o[0] && ev_ready_i[0];
  assign take1 = ev_valid_o[1] && ev_ready_i[1] && take0;
  assign flit_done = take0 && (half_q || !ev_valid_o[1] || take1);

  // last events of an accepted packet taken
  assign stream_done_o = flit_done && flits_left_q == NFLITS_W'(1);

  always_comb begin
    free_o = '0;
    if (head_pop) begin
      free_o = head.accept ? FreeW'(1) : FreeW'(head.nflits) + 1'b1;
    end else if (flit_done) begin
      free_o = FreeW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
      active_q <= 1'b0;
      flits_left_q <= '0;
      events_left_q <= '0;
      half_q <= 1'b0;
    end else begin
      pos_q <= pos_q + ptr_t'(free_o);
      if (head_pop) begin
        active_q <= head.accept;
        flits_left_q <= head.nflits;
        events_left_q <= head.nevents;
        half_q <= 1'b0;
      end else if (flit_done) begin
        half_q <= 1'b0;
        flits_left_q <= flits_left_q - 1'b1;
        events_left_q <= events_left_q - (half_q || !ev_valid_o[1] ? NEVENTS_W'(1) : NEVENTS_W'(2));
        if (flits_left_q == NFLITS_W'(1)) begin
          active_q <= 1'b0;
        end
      end else if (take0) begin
        half_q <= 1'b1;
        events_left_q <= events_left_q - 1'b1;
      end
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(meta_never_full, good_i |-> meta_push_ready)
  `THR_ASSERT(meta_with_header, hdr_read |-> meta_valid)
  `THR_ASSERT(stream_never_full, stream_valid_i |-> stream_count_o < StreamCountW'(STREAM_DEPTH))
  `THR_ASSERT(lane_order, ev_valid_o[1] |-> ev_valid_o[0])
  `THR_ASSERT(lane_ready_order, ev_valid_o[1] && ev_ready_i[1] |-> ev_ready_i[0])
  `THR_ASSERT(events_only_accepted, ev_valid_o[0] |-> active_q && events_left_q != '0)
  `THR_ASSERT(stream_behind_headers, ptr_t'(hdr_ptr_q - pos_q) <= ptr_t'(VC0_CREDITS))
  `THR_ASSERT_HANDSHAKE(ev_lane0, ev_valid_o[0], ev_ready_i[0], ev_o[0])
  `THR_ASSERT_HANDSHAKE(op_handshake, op_valid_o, op_ready_i, op_o)
  `THR_COVER(half_flit, active_q && half_q)
  `THR_COVER(pb_filtered, header_pop && hdr_pb_q.valid && !pb_new)
  `THR_COVER(header_waits, hdr_valid_q && !header_pop && hdr_avail)
  // verilator lint_on SYNCASYNCNET

endmodule
