`include "thr_assert.svh"

module thr_tx_sched
  import thr_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH    = NUM_SLOTS,
    parameter int unsigned PREFETCH_FLITS = 6,
    parameter int unsigned TAG_DEPTH      = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // transmit queues
    input  logic           newq_valid_i,
    output logic           newq_ready_o,
    input  thr_txq_entry_t newq_i,
    input  logic           retxq_valid_i,
    output logic           retxq_ready_o,
    input  thr_txq_entry_t retxq_i,

    // packet read request
    output logic              rd_req_valid_o,
    input  logic              rd_req_ready_i,
    output logic [SLOT_W-1:0] rd_req_slot_o,

    // chosen packets in read order
    output logic                tag_valid_o,
    output logic                tag_retx_o,
    output logic [NFLITS_W-1:0] tag_nflits_o,
    input  logic                tag_pop_i,
    input  logic                discard_i,
    input  logic                drop_i,

    // packet boundary on the link
    input  logic                boundary_i,
    input  logic                data_ready_i,
    input  logic                data_retx_i,
    input  logic [NFLITS_W-1:0] data_nflits_i,
    input  logic                ctrl_ready_i,
    input  logic                tclose_ready_i,
    input  logic [NFLITS_W-1:0] tclose_nflits_i,
    output logic                grant_data_o,
    output logic                grant_ctrl_o,
    output logic                grant_tclose_o,

    // credits
    input  logic              flit_load_i,
    input  logic              flit_vc_i,
    input  logic [NUM_VC-1:0] credit_i,
    output logic [CREDIT_W:0] vc0_credits_o,
    output logic [CREDIT_W:0] vc1_credits_o
);

  localparam int unsigned QueueCountW = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned TagCountW = $clog2(TAG_DEPTH + 1);
  localparam int unsigned OutstandingW = $clog2(PREFETCH_FLITS + MAX_PAYLOAD_FLITS + 2) + 1;
  localparam int unsigned PendingW = $clog2(TAG_DEPTH + 3) + 1;
  localparam logic [CREDIT_W:0] CreditMax = '1;

  typedef struct packed {
    logic                retx;
    logic [NFLITS_W-1:0] nflits;
  } tag_t;

  // queues
  logic                             new_valid;
  logic                             new_pop;
  thr_txq_entry_t                   new_head;
  logic           [QueueCountW-1:0] new_count;
  logic                             retx_valid;
  logic                             retx_pop;
  thr_txq_entry_t                   retx_head;
  logic           [QueueCountW-1:0] retx_count;

  thr_fifo #(
      .WIDTH($bits(thr_txq_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_new_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(newq_valid_i),
      .push_ready_o(newq_ready_o),
      .push_data_i (newq_i),
      .pop_valid_o (new_valid),
      .pop_ready_i (new_pop),
      .pop_data_o  (new_head),
      .count_o     (new_count)
  );

  thr_fifo #(
      .WIDTH($bits(thr_txq_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_retx_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(retxq_valid_i),
      .push_ready_o(retxq_ready_o),
      .push_data_i (retxq_i),
      .pop_valid_o (retx_valid),
      .pop_ready_i (retx_pop),
      .pop_data_o  (retx_head),
      .count_o     (retx_count)
  );

  // choice of the next data packet
  logic                              req_valid_q;
  logic           [      SLOT_W-1:0] req_slot_q;
  logic           [             2:0] history_q;
  logic           [OutstandingW-1:0] outstanding_q;
  logic           [OutstandingW-1:0] outstanding_d;
  logic                              tag_push_ready;
  tag_t                              tag_head;
  logic           [   TagCountW-1:0] tag_count;
  logic                              force_new;
  logic                              take_retx;
  logic                              take_new;
  logic                              commit;
  thr_txq_entry_t                    chosen;

  // The init flag reaches most of the block, so the scheduler starts from a register of its own,
  // a cycle after it.
  logic                              running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= init_done_i;
    end
  end

  // A retransmission goes first unless the last three starts were all retransmissions
  // and new data waits.
  assign force_new = new_valid && (history_q == 3'b111);
  assign take_retx = retx_valid && !force_new;
  assign take_new = new_valid && !take_retx;
  assign chosen = take_retx ? retx_head : new_head;

  assign commit = running_q && (take_retx || take_new) && (!req_valid_q || rd_req_ready_i) &&
      tag_push_ready && (outstanding_q <= OutstandingW'(PREFETCH_FLITS));

  assign retx_pop = commit && take_retx;
  assign new_pop = commit && take_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_slot_q  <= '0;
      history_q   <= '0;
    end else begin
      if (commit) begin
        req_valid_q <= 1'b1;
        req_slot_q  <= chosen.slot;
        history_q   <= {history_q[1:0], take_retx};
      end else if (rd_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_slot_o  = req_slot_q;

  // packets read but not yet framed
  thr_fifo #(
      .WIDTH($bits(tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(commit),
      .push_ready_o(tag_push_ready),
      .push_data_i ({take_retx, chosen.nflits}),
      .pop_valid_o (tag_valid_o),
      .pop_ready_i (tag_pop_i),
      .pop_data_o  (tag_head),
      .count_o     (tag_count)
  );

  assign tag_retx_o   = tag_head.retx;
  assign tag_nflits_o = tag_head.nflits;

  // flits chosen but not yet on the link
  always_comb begin
    outstanding_d = outstanding_q;
    if (commit) begin
      outstanding_d = outstanding_d + OutstandingW'(chosen.nflits) + 1'b1;
    end
    if (flit_load_i && (flit_vc_i == 1'(VC_DATA))) begin
      outstanding_d = outstanding_d - 1'b1;
    end
    if (discard_i) begin
      outstanding_d = outstanding_d - OutstandingW'(tag_head.nflits) - 1'b1;
    end
    if (drop_i) begin
      outstanding_d = outstanding_d - OutstandingW'(data_nflits_i) - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  // retransmissions waiting
  logic [PendingW-1:0] retx_pending_q;
  logic                retx_waiting;
  logic                ctrl_passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retx_pending_q <= '0;
    end else begin
      retx_pending_q <= retx_pending_q + PendingW'(retx_pop) -
          PendingW'((grant_data_o || drop_i) && data_retx_i) -
          PendingW'(discard_i && tag_head.retx);
    end
  end

  assign retx_waiting = retx_valid || (retx_pending_q != '0);

  // packet boundary
  logic [CREDIT_W:0] credits_q        [NUM_VC];
  logic              data_credit_ok;
  logic              tclose_credit_ok;
  logic              data_ok;
  logic              ctrl_ok;
  logic              tclose_ok;
  logic              prefer_tclose_q;

  assign data_credit_ok   = credits_q[VC_DATA] > (CREDIT_W + 1)'(data_nflits_i);
  assign tclose_credit_ok = credits_q[VC_CTRL] > (CREDIT_W + 1)'(tclose_nflits_i);

  // While a retransmission waits, one one-flit control packet may pass it and tick-closes
  // wait. A data packet short of credits cannot leave anyway, so control is not held then,
  // tick-closes included, because VC1 must not wait for VC0 credits.
  logic data_stalled;

  assign data_stalled = data_ready_i && !data_credit_ok;
  assign data_ok = running_q && boundary_i && data_ready_i && data_credit_ok;
  assign ctrl_ok = running_q && boundary_i && ctrl_ready_i && (credits_q[VC_CTRL] != '0) &&
      (!retx_waiting || !ctrl_passed_q || data_stalled);
  assign tclose_ok = running_q && boundary_i && tclose_ready_i && tclose_credit_ok &&
      (!retx_waiting || data_stalled);

  always_comb begin
    grant_data_o   = 1'b0;
    grant_ctrl_o   = 1'b0;
    grant_tclose_o = 1'b0;
    if (ctrl_ok && !(tclose_ok && prefer_tclose_q)) begin
      grant_ctrl_o = 1'b1;
    end else if (tclose_ok) begin
      grant_tclose_o = 1'b1;
    end else if (data_ok) begin
      grant_data_o = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_tclose_q <= 1'b0;
      ctrl_passed_q   <= 1'b0;
    end else begin
      if (grant_ctrl_o) begin
        prefer_tclose_q <= 1'b1;
      end else if (grant_tclose_o) begin
        prefer_tclose_q <= 1'b0;
      end
      if (!retx_waiting || (grant_data_o && data_retx_i)) begin
        ctrl_passed_q <= 1'b0;
      end else if (grant_ctrl_o) begin
        ctrl_passed_q <= 1'b1;
      end
    end
  end

  // credit counters
  for (genvar v = 0; v < NUM_VC; v++) begin : g_credit
    logic take;

    assign take = flit_load_i && (flit_vc_i == 1'(v));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credits_q[v] <= '0;
      end else begin
        credits_q[v] <= credits_q[v] + (CREDIT_W + 1)'(credit_i[v]) - (CREDIT_W + 1)'(take);
      end
    end

    `THR_ASSERT(credit_overflow, !(credit_i[v] && !take && credits_q[v] == CreditMax))
    `THR_ASSERT(flit_without_credit, take |-> credits_q[v] != '0)
  end

  assign vc0_credits_o = credits_q[VC_DATA];
  assign vc1_credits_o = credits_q[VC_CTRL];

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(newq_handshake, newq_valid_i, newq_ready_o, newq_i)
  `THR_ASSERT_HANDSHAKE(retxq_handshake, retxq_valid_i, retxq_ready_o, retxq_i)
  `THR_ASSERT_HANDSHAKE(rd_req_handshake, rd_req_valid_o, rd_req_ready_i, rd_req_slot_o)
  `THR_ASSERT(three_in_four, commit && take_retx && new_valid |-> history_q != 3'b111)
  `THR_ASSERT(one_grant, $onehot0({grant_data_o, grant_ctrl_o, grant_tclose_o}))
  `THR_ASSERT(data_whole_credit,
              grant_data_o |-> credits_q[VC_DATA] >= (CREDIT_W + 1)'(data_nflits_i) + 1'b1)
  `THR_ASSERT(tclose_whole_credit,
              grant_tclose_o |-> credits_q[VC_CTRL] >= (CREDIT_W + 1)'(tclose_nflits_i) + 1'b1)
  `THR_ASSERT(tclose_behind_retx, grant_tclose_o |-> !retx_waiting || data_stalled)
  `THR_ASSERT(discard_with_pop, discard_i |-> tag_pop_i)
  `THR_ASSERT(drop_at_boundary, drop_i |-> boundary_i && !grant_data_o)
  `THR_ASSERT(drop_floor,
              !(drop_i && !commit && outstanding_q < OutstandingW'(data_nflits_i) + 1'b1))
  `THR_ASSERT(pop_with_tag, tag_pop_i |-> tag_valid_o)
  `THR_ASSERT(outstanding_floor,
              !(discard_i && !commit && outstanding_q < OutstandingW'(tag_head.nflits) + 1'b1))
  `THR_ASSERT(nothing_before_init,
              !init_done_i |-> !commit && !(grant_data_o || grant_ctrl_o || grant_tclose_o))
  `THR_COVER(new_queue_full, new_count == QueueCountW'(QUEUE_DEPTH))
  `THR_COVER(retx_queue_full, retx_count == QueueCountW'(QUEUE_DEPTH))
  `THR_COVER(tag_queue_full, tag_count == TagCountW'(TAG_DEPTH))
  `THR_COVER(forced_new_start, commit && take_new && retx_valid)
  `THR_COVER(ctrl_passes_retx, grant_ctrl_o && retx_waiting)
  `THR_COVER(data_short_of_credit, boundary_i && data_ready_i && !data_credit_ok)
  // verilator lint_on SYNCASYNCNET

endmodule
