`include "thr_assert.svh"

module thr_framer
  import thr_pkg::*;
#(
    parameter int unsigned FLIT_DEPTH = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic      [    WIRE_EP_W-1:0] local_ep_i,
    input thr_pair_t [NUM_ENDPOINTS-1:0] pair_i,

    // packet read
    input  logic                              rd_info_valid_i,
    output logic                              rd_info_ready_o,
    input  thr_pkt_info_t                     rd_info_i,
    input  logic                              rd_flit_valid_i,
    output logic                              rd_flit_ready_o,
    input  logic          [       FLIT_W-1:0] rd_flit_i,
    input  thr_pb_ack_t   [NUM_ENDPOINTS-1:0] pb_ack_i,

    // chosen packets in read order
    input  logic                tag_valid_i,
    input  logic                tag_retx_i,
    input  logic [NFLITS_W-1:0] tag_nflits_i,
    output logic                tag_pop_o,
    output logic                discard_o,
    output logic                drop_o,

    // packet boundary
    output logic                boundary_o,
    output logic                data_ready_o,
    output logic                data_retx_o,
    output logic [NFLITS_W-1:0] data_nflits_o,
    input  logic                grant_data_i,
    input  logic                grant_ctrl_i,
    input  logic                grant_tclose_i,

    // control packets
    input  logic [  FLIT_W-1:0] ctrl_hdr_i,
    input  logic [  FLIT_W-1:0] tclose_hdr_i,
    input  logic [NFLITS_W-1:0] tclose_nflits_i,
    input  logic [  FLIT_W-1:0] tclose_flit_i,
    output logic [         1:0] tclose_index_o,
    output logic                tclose_done_o,

    // link transmit
    output logic              flit_load_o,
    output logic              flit_vc_o,
    output logic              link_tx_valid_o,
    output logic              link_tx_vc_o,
    output logic              link_tx_last_o,
    output logic [FLIT_W-1:0] link_tx_flit_o,

    // status
    output logic data_sent_o,
    output logic retx_sent_o,
    output logic ctrl_sent_o,
    output logic flit_sent_o,
    output logic sack_sent_o,
    output logic nak_sent_o,
    output logic tclose_sent_o,
    output logic rnr_sent_o,
    output logic skip_sent_o,

    // piggybacked acknowledgments that left on the link
    output logic                   ack_carried_valid_o,
    output logic [       EP_W-1:0] ack_carried_peer_o,
    output logic [WIRE_CORE_W-1:0] ack_carried_core_o,
    output logic [      SEQ_W-1:0] ack_carried_seq_o
);

  localparam int unsigned FlitCountW = $clog2(FLIT_DEPTH + 1);

  typedef enum logic [1:0] {
    SRC_DATA,
    SRC_TCLOSE,
    SRC_DROP
  } source_e;

  // header build
  thr_stream_t              info_stream;
  thr_pb_ack_t              info_ack;
  thr_data_hdr_t            hdr_fields;
  logic          [    31:0] hdr_crc_state;
  logic                     info_take;
  logic                     info_keep;
  logic                     info_ecc;

  logic                     hdr_valid_q;
  thr_data_hdr_t            hdr_q;
  logic                     hdr_retx_q;
  logic                     hdr_live_q;
  logic          [EP_W-1:0] hdr_peer_q;
  logic                     hdr_sendable;
  logic                     hdr_drop;

  assign info_stream = thr_stream_t'(rd_info_i.stream);
  assign info_ack = pb_ack_i[info_stream.ep];

  always_comb begin
    hdr_fields           = '0;
    hdr_fields.ptype     = PKT_DATA;
    hdr_fields.dst       = WIRE_EP_W'(info_stream.ep);
    hdr_fields.src       = local_ep_i;
    hdr_fields.epoch     = pair_i[info_stream.ep].epoch;
    hdr_fields.core      = WIRE_CORE_W'(info_stream.core);
    hdr_fields.seq       = rd_info_i.seq;
    hdr_fields.nflits    = rd_info_i.desc.nflits;
    hdr_fields.nevents   = rd_info_i.desc.nevents;
    hdr_fields.emit_tick = rd_info_i.desc.emit_tick;
    hdr_fields.ack_valid = info_ack.valid;
    hdr_fields.ack_core  = info_ack.core;
    hdr_fields.ack_seq   = info_ack.seq;
  end

  thr_crc32_step #(
      .BYTES(HDR_CRC_BYTES)
  ) u_hdr_crc (
      .crc_i (rd_info_i.desc.crc),
      .data_i(hdr_fields[8*HDR_CRC_BYTES-1:0]),
      .crc_o (hdr_crc_state)
  );

  assign rd_info_ready_o = !hdr_valid_q;
  assign info_take = rd_info_valid_i && rd_info_ready_o;
  assign info_keep = rd_info_i.live && !rd_info_i.ecc_err;
  assign info_ecc = rd_info_i.live && rd_info_i.ecc_err;
  assign tag_pop_o = info_take;
  assign discard_o = info_take && !info_keep;

  // A header leaves only while its pair stays up with the epoch it was built with. Once the
  // pair has gone down the packet belongs to the run before the restart, so it is dropped with
  // its payload even when the pair is up again by the time the link is free.
  assign hdr_sendable = hdr_live_q && pair_i[hdr_peer_q].up &&
      (pair_i[hdr_peer_q].epoch == hdr_q.epoch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_valid_q <= 1'b0;
      hdr_retx_q  <= 1'b0;
      hdr_live_q  <= 1'b0;
      hdr_peer_q  <= '0;
    end else if (info_take && info_keep) begin
      hdr_valid_q <= 1'b1;
      hdr_retx_q  <= tag_retx_i;
      hdr_live_q  <= pair_i[info_stream.ep].up;
      hdr_peer_q  <= info_stream.ep;
    end else begin
      hdr_live_q <= hdr_sendable;
      if (grant_data_i || hdr_drop) begin
        hdr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (info_take && info_keep) begin
      hdr_q     <= hdr_fields;
      hdr_q.crc <= ~hdr_crc_state;
    end
  end

  // payload flits
  logic                  flit_valid;
  logic                  flit_pop;
  logic [    FLIT_W-1:0] flit_head;
  logic [FlitCountW-1:0] flit_count;

  thr_fifo #(
      .WIDTH(FLIT_W),
      .DEPTH(FLIT_DEPTH)
  ) u_flit_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rd_flit_valid_i),
      .push_ready_o(rd_flit_ready_o),
      .push_data_i (rd_flit_i),
      .pop_valid_o (flit_valid),
      .pop_ready_i (flit_pop),
      .pop_data_o  (flit_head),
      .count_o     (flit_count)
  );

  // A data packet starts only with its first payload flit at hand, so that a slow read
  // stalls the header rather than opening a gap inside the packet.
  assign data_ready_o  = hdr_valid_q && hdr_sendable && (flit_valid || rd_flit_valid_i);
  assign data_retx_o   = hdr_retx_q;
  assign data_nflits_o = hdr_q.nflits;

  // link sequencing
  logic          [NFLITS_W-1:0] remaining_q;
  logic          [NFLITS_W-1:0] remaining_d;
  source_e                      source_q;
  source_e                      source_d;
  logic          [         1:0] index_q;
  logic          [         1:0] index_d;
  logic                         load;
  logic                         load_vc;
  logic                         load_last;
  logic          [  FLIT_W-1:0] load_flit;
  thr_pkt_type_e                ctrl_type;

  assign boundary_o = remaining_q == '0;
  assign hdr_drop = boundary_o && hdr_valid_q && !hdr_sendable && !grant_ctrl_i && !grant_tclose_i;
  assign drop_o = hdr_drop;
  assign ctrl_type = thr_pkt_type_e'(ctrl_hdr_i[3:0]);

  always_comb begin
    remaining_d   = remaining_q;
    source_d      = source_q;
    index_d       = index_q;
    load          = 1'b0;
    load_vc       = 1'(VC_DATA);
    load_last     = 1'b0;
    load_flit     = flit_head;
    flit_pop      = 1'b0;
    tclose_done_o = 1'b0;

    if (remaining_q != '0) begin
      if (source_q == SRC_DATA) begin
        if (flit_valid) begin
          load        = 1'b1;
          flit_pop    = 1'b1;
          load_last   = remaining_q == NFLITS_W'(1);
          remaining_d = remaining_q - 1'b1;
        end
      end else if (source_q == SRC_DROP) begin
        flit_pop    = flit_valid;
        remaining_d = remaining_q - NFLITS_W'(flit_valid);
      end else begin
        load          = 1'b1;
        load_vc       = 1'(VC_CTRL);
        load_flit     = tclose_flit_i;
        load_last     = remaining_q == NFLITS_W'(1);
        tclose_done_o = load_last;
        remaining_d   = remaining_q - 1'b1;
        index_d       = index_q + 1'b1;
      end
    end else if (grant_ctrl_i) begin
      load      = 1'b1;
      load_vc   = 1'(VC_CTRL);
      load_flit = ctrl_hdr_i;
      load_last = 1'b1;
    end else if (grant_tclose_i) begin
      load          = 1'b1;
      load_vc       = 1'(VC_CTRL);
      load_flit     = tclose_hdr_i;
      load_last     = tclose_nflits_i == '0;
      tclose_done_o = load_last;
      remaining_d   = tclose_nflits_i;
      source_d      = SRC_TCLOSE;
      index_d       = '0;
    end else if (grant_data_i) begin
      load        = 1'b1;
      load_flit   = hdr_q;
      remaining_d = hdr_q.nflits;
      source_d    = SRC_DATA;
    end else if (hdr_drop) begin
      remaining_d = hdr_q.nflits;
      source_d    = SRC_DROP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
      source_q    <= SRC_DATA;
      index_q     <= '0;
    end else begin
      remaining_q <= remaining_d;
      source_q    <= source_d;
      index_q     <= index_d;
    end
  end

  assign tclose_index_o = index_q;
  assign flit_load_o = load;
  assign flit_vc_o = load_vc;

  // link and statistics registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_tx_valid_o     <= 1'b0;
      link_tx_vc_o        <= 1'b0;
      link_tx_last_o      <= 1'b0;
      data_sent_o         <= 1'b0;
      retx_sent_o         <= 1'b0;
      ctrl_sent_o         <= 1'b0;
      flit_sent_o         <= 1'b0;
      sack_sent_o         <= 1'b0;
      nak_sent_o          <= 1'b0;
      tclose_sent_o       <= 1'b0;
      rnr_sent_o          <= 1'b0;
      skip_sent_o         <= 1'b0;
      ack_carried_valid_o <= 1'b0;
      ack_carried_peer_o  <= '0;
      ack_carried_core_o  <= '0;
      ack_carried_seq_o   <= '0;
    end else begin
      link_tx_valid_o     <= load;
      link_tx_vc_o        <= load_vc;
      link_tx_last_o      <= load && load_last;
      data_sent_o         <= grant_data_i && !hdr_retx_q;
      retx_sent_o         <= grant_data_i && hdr_retx_q;
      ctrl_sent_o         <= grant_ctrl_i || grant_tclose_i;
      flit_sent_o         <= load;
      sack_sent_o         <= grant_ctrl_i && (ctrl_type == PKT_SACK);
      nak_sent_o          <= grant_ctrl_i && (ctrl_type == PKT_NAK);
      tclose_sent_o       <= grant_tclose_i;
      rnr_sent_o          <= grant_ctrl_i && (ctrl_type == PKT_RNR);
      skip_sent_o         <= grant_ctrl_i && (ctrl_type == PKT_SKIP);
      ack_carried_valid_o <= grant_data_i && hdr_q.ack_valid;
      if (grant_data_i) begin
        ack_carried_peer_o <= EP_W'(hdr_q.dst);
        ack_carried_core_o <= hdr_q.ack_core;
        ack_carried_seq_o  <= hdr_q.ack_seq;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      link_tx_flit_o <= load_flit;
    end
  end

  // checks
  logic in_packet_q;
  logic packet_vc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      packet_vc_q <= 1'b0;
    end else if (link_tx_valid_o) begin
      in_packet_q <= !link_tx_last_o;
      packet_vc_q <= link_tx_vc_o;
    end
  end

  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(rd_info_handshake, rd_info_valid_i, rd_info_ready_o, rd_info_i)
  `THR_ASSERT_HANDSHAKE(rd_flit_handshake, rd_flit_valid_i, rd_flit_ready_o, rd_flit_i)
  `THR_ASSERT(info_has_tag, rd_info_valid_i |-> tag_valid_i)
  `THR_ASSERT(
      info_length,
      info_take && info_keep |-> rd_info_i.desc.nflits == tag_nflits_i && rd_info_i.desc.nflits != '0)
  `THR_ASSERT(grant_at_boundary, (grant_data_i || grant_ctrl_i || grant_tclose_i) |-> boundary_o)
  `THR_ASSERT(data_grant_ready, grant_data_i |-> data_ready_o)
  `THR_ASSERT(packet_contiguous, in_packet_q && link_tx_valid_o |-> link_tx_vc_o == packet_vc_q)
  `THR_ASSERT(
      grant_outside_packet,
      (grant_data_i || grant_ctrl_i || grant_tclose_i) |-> (link_tx_valid_o ? link_tx_last_o : !in_packet_q))
  `THR_ASSERT_KNOWN(link_valid_known, link_tx_valid_o)
  `THR_COVER(payload_gap, !boundary_o && source_q == SRC_DATA && !flit_valid)
  `THR_COVER(flit_queue_full, flit_count == FlitCountW'(FLIT_DEPTH))
  `THR_ASSERT(drop_alone, hdr_drop |-> !grant_data_i && !grant_ctrl_i && !grant_tclose_i)
  `THR_ASSERT(drop_sends_nothing, source_q == SRC_DROP && remaining_q != '0 |-> !load)
  `THR_COVER(ecc_drop, info_take && info_ecc)
  `THR_COVER(pair_down_drop, hdr_drop)
  `THR_COVER(pair_down_at_take, info_take && info_keep && !pair_i[info_stream.ep].up)
  // verilator lint_on SYNCASYNCNET

endmodule
