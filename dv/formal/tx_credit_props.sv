module tx_credit_props
  import thr_pkg::*;
#(
    parameter int unsigned ADVERTISE_DATA = 32,
    parameter int unsigned ADVERTISE_CTRL = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // send side and control sources, free
    input logic                               newq_valid_i,
    input thr_txq_entry_t                     newq_i,
    input logic                               retxq_valid_i,
    input thr_txq_entry_t                     retxq_i,
    input logic                               rd_req_ready_i,
    input logic                               rd_info_valid_i,
    input thr_pkt_info_t                      rd_info_i,
    input logic                               rd_flit_valid_i,
    input logic           [       FLIT_W-1:0] rd_flit_i,
    input thr_pb_ack_t    [NUM_ENDPOINTS-1:0] pb_ack_i,
    input thr_pair_t      [NUM_ENDPOINTS-1:0] pair_i,
    input logic           [    WIRE_EP_W-1:0] local_ep_i,
    input logic                               ctrl_valid_i,
    input logic           [       FLIT_W-1:0] ctrl_hdr_i,
    input logic                               tclose_valid_i,
    input logic           [       FLIT_W-1:0] tclose_hdr_i,
    input logic           [     NFLITS_W-1:0] tclose_nflits_i,
    input logic           [       FLIT_W-1:0] tclose_flit_i,

    // router, free within its rules
    input logic [NUM_VC-1:0] credit_i,
    input logic [NUM_VC-1:0] drain_i
);

  localparam int unsigned CountW = CREDIT_W + 2;
  localparam logic [CountW-1:0] Advertise[NUM_VC] = '{
      CountW'(ADVERTISE_DATA),
      CountW'(ADVERTISE_CTRL)
  };

  logic                   newq_ready;
  logic                   retxq_ready;
  logic                   rd_req_valid;
  logic [     SLOT_W-1:0] rd_req_slot;
  logic                   rd_info_ready;
  logic                   rd_flit_ready;
  logic                   tag_valid;
  logic                   tag_retx;
  logic [   NFLITS_W-1:0] tag_nflits;
  logic                   tag_pop;
  logic                   discard;
  logic                   drop;
  logic                   boundary;
  logic                   data_ready;
  logic                   data_retx;
  logic [   NFLITS_W-1:0] data_nflits;
  logic                   grant_data;
  logic                   grant_ctrl;
  logic                   grant_tclose;
  logic                   flit_load;
  logic                   flit_vc;
  logic [     CREDIT_W:0] credits       [NUM_VC];
  logic [            1:0] tclose_index;
  logic                   tclose_done;
  logic                   link_valid;
  logic                   link_vc;
  logic                   link_last;
  logic [     FLIT_W-1:0] link_flit;
  logic [            8:0] sent;
  logic                   carried_valid;
  logic [       EP_W-1:0] carried_peer;
  logic [WIRE_CORE_W-1:0] carried_core;
  logic [      SEQ_W-1:0] carried_seq;

  thr_tx_sched #(
      .QUEUE_DEPTH(4)
  ) u_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_i),
      .newq_valid_i   (newq_valid_i),
      .newq_ready_o   (newq_ready),
      .newq_i         (newq_i),
      .retxq_valid_i  (retxq_valid_i),
      .retxq_ready_o  (retxq_ready),
      .retxq_i        (retxq_i),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready_i),
      .rd_req_slot_o  (rd_req_slot),
      .tag_valid_o    (tag_valid),
      .tag_retx_o     (tag_retx),
      .tag_nflits_o   (tag_nflits),
      .tag_pop_i      (tag_pop),
      .discard_i      (discard),
      .drop_i         (drop),
      .boundary_i     (boundary),
      .data_ready_i   (data_ready),
      .data_retx_i    (data_retx),
      .data_nflits_i  (data_nflits),
      .ctrl_ready_i   (ctrl_valid_i),
      .tclose_ready_i (tclose_valid_i),
      .tclose_nflits_i(tclose_nflits_i),
      .grant_data_o   (grant_data),
      .grant_ctrl_o   (grant_ctrl),
      .grant_tclose_o (grant_tclose),
      .flit_load_i    (flit_load),
      .flit_vc_i      (flit_vc),
      .credit_i       (credit_i),
      .vc0_credits_o  (credits[VC_DATA]),
      .vc1_credits_o  (credits[VC_CTRL])
  );

  thr_framer u_framer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .local_ep_i         (local_ep_i),
      .pair_i             (pair_i),
      .rd_info_valid_i    (rd_info_valid_i),
      .rd_info_ready_o    (rd_info_ready),
      .rd_info_i          (rd_info_i),
      .rd_flit_valid_i    (rd_flit_valid_i),
      .rd_flit_ready_o    (rd_flit_ready),
      .rd_flit_i          (rd_flit_i),
      .pb_ack_i           (pb_ack_i),
      .tag_valid_i        (tag_valid),
      .tag_retx_i         (tag_retx),
      .tag_nflits_i       (tag_nflits),
      .tag_pop_o          (tag_pop),
      .discard_o          (discard),
      .drop_o             (drop),
      .boundary_o         (boundary),
      .data_ready_o       (data_ready),
      .data_retx_o        (data_retx),
      .data_nflits_o      (data_nflits),
      .grant_data_i       (grant_data),
      .grant_ctrl_i       (grant_ctrl),
      .grant_tclose_i     (grant_tclose),
      .ctrl_hdr_i         (ctrl_hdr_i),
      .tclose_hdr_i       (tclose_hdr_i),
      .tclose_nflits_i    (tclose_nflits_i),
      .tclose_flit_i      (tclose_flit_i),
      .tclose_index_o     (tclose_index),
      .tclose_done_o      (tclose_done),
      .flit_load_o        (flit_load),
      .flit_vc_o          (flit_vc),
      .link_tx_valid_o    (link_valid),
      .link_tx_vc_o       (link_vc),
      .link_tx_last_o     (link_last),
      .link_tx_flit_o     (link_flit),
      .data_sent_o        (sent[0]),
      .retx_sent_o        (sent[1]),
      .ctrl_sent_o        (sent[2]),
      .flit_sent_o        (sent[3]),
      .sack_sent_o        (sent[4]),
      .nak_sent_o         (sent[5]),
      .tclose_sent_o      (sent[6]),
      .rnr_sent_o         (sent[7]),
      .skip_sent_o        (sent[8]),
      .ack_carried_valid_o(carried_valid),
      .ack_carried_peer_o (carried_peer),
      .ack_carried_core_o (carried_core),
      .ack_carried_seq_o  (carried_seq)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // the send side answers read requests in order, so information comes only with a tag
  always_comb assume (!rd_info_valid_i || tag_valid);

  // Router model per channel: flits it holds and credits it still owes. It advertises its
  // whole buffer after reset and returns a credit only for a flit that has left its buffer.
  logic [CountW-1:0] held_q[NUM_VC];
  logic [CountW-1:0] owed_q[NUM_VC];
  logic [NUM_VC-1:0] take;
  logic [NUM_VC-1:0] leave;

  for (genvar v = 0; v < NUM_VC; v++) begin : g_router
    assign take[v]  = flit_load && (flit_vc == 1'(v));
    assign leave[v] = drain_i[v] && (held_q[v] != '0);

    always_comb assume (!credit_i[v] || (owed_q[v] != '0));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[v] <= '0;
        owed_q[v] <= Advertise[v];
      end else begin
        held_q[v] <= held_q[v] + CountW'(take[v]) - CountW'(leave[v]);
        owed_q[v] <= owed_q[v] + CountW'(leave[v]) - CountW'(credit_i[v]);
      end
    end
  end

  // previous cycle, for the counting check
  logic              past_q;
  logic [CREDIT_W:0] past_credits_q[NUM_VC];
  logic [NUM_VC-1:0] past_credit_q;
  logic [NUM_VC-1:0] past_take_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q <= 1'b0;
      past_credit_q <= '0;
      past_take_q <= '0;
      past_credits_q[0] <= '0;
      past_credits_q[1] <= '0;
    end else begin
      past_q <= 1'b1;
      past_credit_q <= credit_i;
      past_take_q <= take;
      past_credits_q[0] <= credits[0];
      past_credits_q[1] <= credits[1];
    end
  end

  // credits owed by the open packet's channel
  logic              open_vc;
  logic [CountW-1:0] open_left;

  // the framer's source is SRC_DATA (0), SRC_TCLOSE (1) or SRC_DROP (2), a type local to it; the
  // payload of a dropped header is discarded without credits
  assign open_vc   = (u_framer.source_q == 2'd1) ? 1'(VC_CTRL) : 1'(VC_DATA);
  assign open_left = (u_framer.source_q == 2'd2) ? '0 : CountW'(u_framer.remaining_q);

  always_comb begin
    if (rst_ni && started) begin
      for (int v = 0; v < NUM_VC; v++) begin
        // never above the advertised depth, never below zero
        assert (CountW'(credits[v]) <= Advertise[v]);
        assert (!take[v] || (credits[v] != '0));
        // every credit counted once: counter, router buffer and credits owed add up
        assert (CountW'(credits[v]) + held_q[v] + owed_q[v] == Advertise[v]);
        assert (held_q[v] <= Advertise[v] && owed_q[v] <= Advertise[v]);
        if (past_q) begin
          assert (credits[v] == past_credits_q[v] + (CREDIT_W + 1)'(past_credit_q[v]) -
                  (CREDIT_W + 1)'(past_take_q[v]));
        end
      end

      // a packet starts only with credits for all its flits
      if (grant_data) assert (credits[VC_DATA] > (CREDIT_W + 1)'(data_nflits));
      if (grant_tclose) assert (credits[VC_CTRL] > (CREDIT_W + 1)'(tclose_nflits_i));
      if (grant_ctrl) assert (credits[VC_CTRL] != '0);
      assert ($countones({grant_data, grant_ctrl, grant_tclose}) <= 1);

      // the open packet's flits are covered, for induction
      if (open_left != '0) assert (CountW'(credits[open_vc]) >= open_left);
      if (open_left != '0) assert (!(grant_data || grant_ctrl || grant_tclose));
    end
  end

  // the cases the proof must reach, checked by task reach
  always_comb begin
    if (rst_ni && started) begin
      cover (grant_data && data_nflits == NFLITS_W'(MAX_PAYLOAD_FLITS));
      cover (grant_tclose && tclose_nflits_i == NFLITS_W'(MAX_TC_FLITS));
      cover (take[VC_DATA] && credits[VC_DATA] == (CREDIT_W + 1)'(1));
      cover (take[VC_CTRL] && credits[VC_CTRL] == (CREDIT_W + 1)'(1));
      cover (credits[VC_CTRL] == (CREDIT_W + 1)'(ADVERTISE_CTRL) && grant_ctrl);
      cover (data_ready && !grant_data && boundary && credits[VC_DATA] != '0);
    end
  end

endmodule
