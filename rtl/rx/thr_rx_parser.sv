`include "thr_assert.svh"

module thr_rx_parser
  import thr_pkg::*;
  import thr_rx_pkg::*;
#(
    localparam int unsigned Vc0PtrW  = $clog2(VC0_CREDITS),
    localparam int unsigned Vc0FreeW = $clog2(MAX_PAYLOAD_FLITS + 2)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  init_done_i,
    input thr_cfg_t              cfg_i,
    input logic     [TICK_W-1:0] cur_tick_i,
    input thr_pair_t [NUM_ENDPOINTS-1:0] pair_i,

    // link receive
    input  logic              link_rx_valid_i,
    input  logic              link_rx_vc_i,
    input  logic              link_rx_last_i,
    input  logic [FLIT_W-1:0] link_rx_flit_i,
    output logic [NUM_VC-1:0] link_rx_credit_o,

    // data packets, read in place
    output logic                data_good_o,
    output logic [ AHEAD_W-1:0] data_ahead_min_o,
    output logic [ AHEAD_W-1:0] data_ahead_max_o,
    output logic [   Vc0PtrW:0] data_commit_ptr_o,
    input  logic [ Vc0PtrW-1:0] data_rd_addr_a_i,
    output logic [  FLIT_W-1:0] data_rd_data_a_o,
    input  logic [ Vc0PtrW-1:0] data_rd_addr_b_i,
    output logic [  FLIT_W-1:0] data_rd_data_b_o,
    input  logic [Vc0FreeW-1:0] data_free_i,

    // sack, nak and skip acknowledgments for the send contexts
    output logic               ack_valid_o,
    input  logic               ack_ready_i,
    output thr_ack_in_t        ack_o,
    output logic [EPOCH_W-1:0] ack_epoch_o,

    // peer requests
    output logic         rnr_valid_o,
    output thr_rnr_in_t  rnr_o,
    output logic         rs_rx_valid_o,
    output thr_rs_msg_t  rs_rx_o,
    output logic         skip_valid_o,
    input  logic         skip_ready_i,
    output thr_rx_skip_t skip_o,

    // tick-close records
    output logic                        tc_hdr_valid_o,
    output thr_rx_tc_hdr_t              tc_hdr_o,
    output logic                        tc_row_valid_o,
    output thr_rx_tc_row_t              tc_row_o,
    input  logic                        tc_lock_valid_i,
    input  logic           [  EP_W-1:0] tc_lock_peer_i,
    output logic                        tc_acked_valid_o,
    output logic           [  EP_W-1:0] tc_acked_ep_o,
    output logic           [TICK_W-1:0] tc_acked_tick_o,

    // status
    output logic           pkt_rcvd_o,
    output logic           flit_rcvd_o,
    output logic           drop_valid_o,
    output thr_err_cause_e drop_cause_o,
    output thr_err_rec_t   err_rec_o,
    output logic           sack_rcvd_o,
    output logic           nak_rcvd_o,
    output logic           tclose_rcvd_o,
    output logic           rnr_rcvd_o,
    output logic           skip_rcvd_o,
    output logic           epoch_drop_valid_o,
    input  logic           epoch_drop_ready_i
);

  localparam int unsigned Vc1PtrW = $clog2(VC1_CREDITS);
  localparam int unsigned Vc1MaxFlits = 1 + MAX_TC_FLITS;

  // channel split
  // The link is registered first, because the crc step takes most of a cycle.
  logic              link_valid_q;
  logic              link_vc_q;
  logic              link_last_q;
  logic [FLIT_W-1:0] link_flit_q;
  logic              vc0_valid;
  logic              vc1_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_vc_q <= 1'b0;
      link_last_q <= 1'b0;
      link_flit_q <= '0;
    end else begin
      link_valid_q <= link_rx_valid_i;
      link_vc_q <= link_rx_vc_i;
      link_last_q <= link_rx_last_i;
      link_flit_q <= link_rx_flit_i;
    end
  end

  assign vc0_valid = link_valid_q && link_vc_q == 1'(VC_DATA);
  assign vc1_valid = link_valid_q && link_vc_q == 1'(VC_CTRL);

  logic                           vc0_bad;
  thr_err_cause_e                 vc0_cause;
  logic           [WIRE_EP_W-1:0] vc0_src;
  logic                           vc1_good;
  logic                           vc1_bad;
  thr_err_cause_e                 vc1_cause;
  logic           [WIRE_EP_W-1:0] vc1_src;
  logic           [    Vc1PtrW:0] vc1_commit_ptr;
  logic           [   FLIT_W-1:0] vc1_flit;
  logic                           vc1_free;

  thr_rx_inbuf #(
      .CTRL_VC  (0),
      .DEPTH    (VC0_CREDITS),
      .MAX_FLITS(1 + MAX_PAYLOAD_FLITS)
  ) u_vc0 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .cfg_i           (cfg_i),
      .flit_valid_i    (vc0_valid),
      .flit_last_i     (link_last_q),
      .flit_i          (link_flit_q),
      .credit_o        (link_rx_credit_o[VC_DATA]),
      .good_o          (data_good_o),
      .good_ahead_min_o(data_ahead_min_o),
      .good_ahead_max_o(data_ahead_max_o),
      .bad_o           (vc0_bad),
      .bad_cause_o     (vc0_cause),
      .bad_src_o       (vc0_src),
      .commit_ptr_o    (data_commit_ptr_o),
      .rd_addr_a_i     (data_rd_addr_a_i),
      .rd_data_a_o     (data_rd_data_a_o),
      .rd_addr_b_i     (data_rd_addr_b_i),
      .rd_data_b_o     (data_rd_data_b_o),
      .free_i          (data_free_i)
  );

  logic [Vc1PtrW:0] vc1_rd_ptr_q;

  thr_rx_inbuf #(
      .CTRL_VC  (1),
      .DEPTH    (VC1_CREDITS),
      .MAX_FLITS(Vc1MaxFlits)
  ) u_vc1 (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .cfg_i           (cfg_i),
      .flit_valid_i    (vc1_valid),
      .flit_last_i     (link_last_q),
      .flit_i          (link_flit_q),
      .credit_o        (link_rx_credit_o[VC_CTRL]),
      .good_o          (vc1_good),
      // control packets carry no events, and the drain reads one flit at a time
      // verilator lint_off PINCONNECTEMPTY
      .good_ahead_min_o(),
      .good_ahead_max_o(),
      // verilator lint_on PINCONNECTEMPTY
      .bad_o           (vc1_bad),
      .bad_cause_o     (vc1_cause),
      .bad_src_o       (vc1_src),
      .commit_ptr_o    (vc1_commit_ptr),
      .rd_addr_a_i     (vc1_rd_ptr_q[Vc1PtrW-1:0]),
      .rd_data_a_o     (vc1_flit),
      .rd_addr_b_i     (vc1_rd_ptr_q[Vc1PtrW-1:0]),
      // verilator lint_off PINCONNECTEMPTY
      .rd_data_b_o     (),
      // verilator lint_on PINCONNECTEMPTY
      .free_i          ($clog2(Vc1MaxFlits + 1)'(vc1_free))
  );

  // verdicts, at most one per cycle since tails arrive on distinct cycles
  logic pkt_rcvd_q;
  logic flit_rcvd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_rcvd_q  <= 1'b0;
      flit_rcvd_q <= 1'b0;
    end else begin
      pkt_rcvd_q  <= data_good_o || vc1_good;
      flit_rcvd_q <= link_valid_q && init_done_i;
    end
  end

  assign pkt_rcvd_o  = pkt_rcvd_q;
  assign flit_rcvd_o = flit_rcvd_q;
  // The verdict is registered once more, because the crc is finished in the check cycle.
  logic         drop_valid_q;
  thr_err_rec_t drop_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= 1'b0;
      drop_rec_q   <= '0;
    end else begin
      drop_valid_q <= vc0_bad || vc1_bad;
      drop_rec_q.cause <= vc0_bad ? vc0_cause : vc1_cause;
      drop_rec_q.id <= LOG_ID_W'(vc0_bad ? vc0_src : vc1_src);
      drop_rec_q.tick <= cur_tick_i;
    end
  end

  assign drop_valid_o = drop_valid_q;
  assign drop_cause_o = drop_rec_q.cause;
  assign err_rec_o = drop_rec_q;

  // control drain, one flit per cycle
  // verilator lint_off UNUSEDSIGNAL
  // views of a checked flit, each read for its own fields
  thr_ctrl_hdr_t                   ctrl_hdr;
  thr_ack_body_t                   ack_body;
  thr_rnr_body_t                   rnr_body;
  thr_tclose_body_t                tclose_body;
  thr_resync_body_t                resync_body;
  // verilator lint_on UNUSEDSIGNAL
  logic             [ EPOCH_W-1:0] pair_epoch;
  logic                            vc1_avail;
  logic                            in_header;
  logic                            is_ack;
  logic                            is_tclose;
  logic                            is_resync;
  logic                            is_skip;
  logic                            stale;
  logic                            locked;
  logic                            stall;
  logic             [    EP_W-1:0] hdr_peer;
  logic             [         2:0] rows_left_q;
  logic             [TC_ROW_W-1:0] row_q;
  logic             [    EP_W-1:0] row_peer_q;
  logic                            discard_q;
  logic                            ack_valid_q;
  thr_ack_in_t                     ack_q;
  logic             [ EPOCH_W-1:0] ack_epoch_q;
  logic                            ack_free;
  logic                            skip_valid_q;
  thr_rx_skip_t                    skip_q;
  logic                            skip_full;
  logic                            epoch_drop_q;
  logic                            epoch_full;

  assign ctrl_hdr = vc1_flit;
  assign ack_body = ctrl_hdr.body;
  assign rnr_body = ctrl_hdr.body;
  assign tclose_body = ctrl_hdr.body;
  assign resync_body = ctrl_hdr.body;
  assign hdr_peer = ctrl_hdr.src[EP_W-1:0];
  assign pair_epoch = pair_i[hdr_peer].epoch;
  assign vc1_avail = vc1_rd_ptr_q != vc1_commit_ptr;
  assign in_header = rows_left_q == '0;
  assign is_ack = ctrl_hdr.ptype inside {PKT_SACK, PKT_NAK, PKT_SKIP_ACK};
  assign is_tclose = ctrl_hdr.ptype == PKT_TCLOSE;
  assign is_resync = ctrl_hdr.ptype inside {PKT_RS_REQ, PKT_RS_ACK, PKT_RS_CONF};
  assign is_skip = ctrl_hdr.ptype == PKT_SKIP;
  assign ack_free = !ack_valid_q || ack_ready_i;
  assign skip_full = skip_valid_q && !skip_ready_i;
  assign epoch_full = epoch_drop_q && !epoch_drop_ready_i;

  // The epoch is compared as the header is taken, so a header that waited here across a
  // restart of the pair is judged by the new epoch.
  assign stale = !is_resync && ctrl_hdr.epoch != pair_epoch;

  // A tick-close waits while the tracker loads a record of the same peer, because the rows
  // it would overwrite are still being read.
  always_comb begin
    if (in_header) begin
      locked = tc_lock_valid_i && tc_lock_peer_i == hdr_peer;
      if (stale) begin
        stall = epoch_full;
      end else begin
        stall = (is_ack && !ack_free) || (is_tclose && locked) || (is_skip && skip_full);
      end
    end else begin
      locked = !discard_q && tc_lock_valid_i && tc_lock_peer_i == row_peer_q;
      stall  = locked;
    end
  end

  assign vc1_free = vc1_avail && !stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vc1_rd_ptr_q <= '0;
      rows_left_q <= '0;
      row_q <= '0;
      row_peer_q <= '0;
      discard_q <= 1'b0;
    end else if (vc1_free) begin
      vc1_rd_ptr_q <= vc1_rd_ptr_q + 1'b1;
      if (in_header) begin
        rows_left_q <= is_tclose ? tclose_body.nflits : '0;
        row_q <= '0;
        row_peer_q <= hdr_peer;
        discard_q <= stale;
      end else begin
        rows_left_q <= rows_left_q - 1'b1;
        row_q <= row_q + 1'b1;
      end
    end
  end

  logic header_taken;
  logic header_good;

  assign header_taken = vc1_free && in_header;
  assign header_good = header_taken && !stale;

  assign tc_hdr_valid_o = header_good && is_tclose;
  assign tc_hdr_o.peer  = hdr_peer;
  assign tc_hdr_o.tick  = tclose_body.tick;
  assign tc_hdr_o.mask  = tclose_body.mask;
  assign tc_hdr_o.last  = tclose_body.nflits == '0;
  assign tc_row_valid_o = vc1_free && !in_header && !discard_q;
  assign tc_row_o.row   = row_q;
  assign tc_row_o.data  = vc1_flit;
  assign tc_row_o.last  = rows_left_q == 3'd1;

  // Registered, so that nothing the send side returns on ack_ready_i reaches these outputs in
  // the same cycle.
  logic              tc_acked_valid_q;
  logic [  EP_W-1:0] tc_acked_ep_q;
  logic [TICK_W-1:0] tc_acked_tick_q;
  logic              sack_rcvd_q;
  logic              nak_rcvd_q;
  logic              tclose_rcvd_q;
  logic              skip_rcvd_q;
  logic              rnr_valid_q;
  thr_rnr_in_t       rnr_q;
  logic              rs_valid_q;
  thr_rs_msg_t       rs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tc_acked_valid_q <= 1'b0;
      tc_acked_ep_q <= '0;
      tc_acked_tick_q <= '0;
      sack_rcvd_q <= 1'b0;
      nak_rcvd_q <= 1'b0;
      tclose_rcvd_q <= 1'b0;
      skip_rcvd_q <= 1'b0;
      rnr_valid_q <= 1'b0;
      rnr_q <= '0;
      rs_valid_q <= 1'b0;
      rs_q <= '0;
    end else begin
      tc_acked_valid_q <= header_good && !is_resync && ctrl_hdr.tc_ack_valid;
      tc_acked_ep_q <= hdr_peer;
      tc_acked_tick_q <= ctrl_hdr.tc_ack_tick;
      sack_rcvd_q <= header_good && ctrl_hdr.ptype == PKT_SACK;
      nak_rcvd_q <= header_good && ctrl_hdr.ptype == PKT_NAK;
      tclose_rcvd_q <= tc_hdr_valid_o;
      skip_rcvd_q <= header_good && is_skip;
      rnr_valid_q <= header_good && ctrl_hdr.ptype == PKT_RNR;
      rnr_q.peer <= hdr_peer;
      rnr_q.pause <= rnr_body.pause;
      rnr_q.release_tick <= rnr_body.release_tick;
      rs_valid_q <= header_good && is_resync;
      rs_q.ptype <= ctrl_hdr.ptype;
      rs_q.peer <= hdr_peer;
      rs_q.reset_id <= resync_body.reset_id;
      rs_q.epoch <= resync_body.epoch;
      rs_q.kept <= resync_body.kept;
    end
  end

  assign tc_acked_valid_o = tc_acked_valid_q;
  assign tc_acked_ep_o = tc_acked_ep_q;
  assign tc_acked_tick_o = tc_acked_tick_q;
  assign sack_rcvd_o = sack_rcvd_q;
  assign nak_rcvd_o = nak_rcvd_q;
  assign tclose_rcvd_o = tclose_rcvd_q;
  assign skip_rcvd_o = skip_rcvd_q;
  assign rnr_valid_o = rnr_valid_q;
  assign rnr_o = rnr_q;
  assign rnr_rcvd_o = rnr_valid_q;
  assign rs_rx_valid_o = rs_valid_q;
  assign rs_rx_o = rs_q;

  // acknowledgment register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_q <= '0;
      ack_epoch_q <= '0;
    end else if (ack_free) begin
      ack_valid_q <= header_good && is_ack;
      unique case (ctrl_hdr.ptype)
        PKT_NAK: ack_q.kind <= ACK_NAK;
        PKT_SKIP_ACK: ack_q.kind <= ACK_SKIP;
        default: ack_q.kind <= ACK_SACK;
      endcase
      ack_q.stream <= {ack_body.core[CORE_W-1:0], hdr_peer};
      ack_q.seq <= ack_body.seq;
      ack_q.bitmap <= ctrl_hdr.ptype == PKT_SKIP_ACK ? '0 : ack_body.bitmap;
      ack_epoch_q <= ctrl_hdr.epoch;
    end
  end

  assign ack_valid_o = ack_valid_q;
  assign ack_o = ack_q;
  assign ack_epoch_o = ack_epoch_q;

  // stream-skip register and epoch drop report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_valid_q <= 1'b0;
      skip_q <= '0;
      epoch_drop_q <= 1'b0;
    end else begin
      if (skip_ready_i) skip_valid_q <= 1'b0;
      if (header_good && is_skip) begin
        skip_valid_q <= 1'b1;
        skip_q.peer <= hdr_peer;
        skip_q.core <= ack_body.core[CORE_W-1:0];
        skip_q.seq <= ack_body.seq;
      end
      if (epoch_drop_ready_i) epoch_drop_q <= 1'b0;
      if (header_taken && stale) epoch_drop_q <= 1'b1;
    end
  end

  assign skip_valid_o = skip_valid_q;
  assign skip_o = skip_q;
  assign epoch_drop_valid_o = epoch_drop_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(one_verdict_per_cycle, !((data_good_o || vc0_bad) && (vc1_good || vc1_bad)))
  `THR_ASSERT_HANDSHAKE(ack_handshake, ack_valid_o, ack_ready_i, ack_o)
  `THR_ASSERT_HANDSHAKE(skip_handshake, skip_valid_o, skip_ready_i, skip_o)
  `THR_ASSERT_PAST(epoch_drop_held, 1,
                   $past(epoch_drop_valid_o && !epoch_drop_ready_i) |-> epoch_drop_valid_o)
  `THR_ASSERT(row_only_in_tclose, tc_row_valid_o |-> rows_left_q <= 3'(MAX_TC_FLITS))
  `THR_COVER(ack_backpressure, ack_valid_o && !ack_ready_i && vc1_avail)
  `THR_COVER(tclose_locked, vc1_avail && locked)
  `THR_COVER(stale_tclose_rows, tc_row_valid_o == 1'b0 && vc1_free && !in_header && discard_q)
  // verilator lint_on SYNCASYNCNET

endmodule
