`include "thr_assert.svh"

module thr_rx_pb_offer
  import thr_pkg::*;
  import thr_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // context changes from the last pipeline stage
    input logic                            event_valid_i,
    input thr_rx_offer_ev_e                event_kind_i,
    input logic             [RX_CTX_W-1:0] event_ctx_i,
    input logic             [   SEQ_W-1:0] event_seq_i,
    input logic                            event_clean_i,
    input logic                            stage_valid_i,
    input logic             [RX_CTX_W-1:0] stage_ctx_i,
    input logic                            before_valid_i,
    input logic             [RX_CTX_W-1:0] before_ctx_i,

    // data headers that left with a piggybacked acknowledgment
    input logic                   carried_valid_i,
    input logic [       EP_W-1:0] carried_peer_i,
    input logic [WIRE_CORE_W-1:0] carried_core_i,
    input logic [      SEQ_W-1:0] carried_seq_i,

    output thr_pb_ack_t [NUM_ENDPOINTS-1:0] pb_ack_o,
    output logic                            covered_valid_o,
    output logic        [     RX_CTX_W-1:0] covered_ctx_o
);

  // Changes are applied a cycle after the stage that makes them, because the admission answer
  // arrives late in that cycle.
  logic                            event_valid_q;
  thr_rx_offer_ev_e                event_kind_q;
  logic             [RX_CTX_W-1:0] event_ctx_q;
  logic             [   SEQ_W-1:0] event_seq_q;
  logic                            event_clean_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_kind_q  <= OFFER_ACCEPT;
      event_ctx_q   <= '0;
      event_seq_q   <= '0;
      event_clean_q <= 1'b0;
    end else begin
      event_valid_q <= event_valid_i;
      event_kind_q  <= event_kind_i;
      event_ctx_q   <= event_ctx_i;
      event_seq_q   <= event_seq_i;
      event_clean_q <= event_clean_i;
    end
  end

  // two contexts per peer in the order they became pending
  // The first stays on offer after its acknowledgment left, marked sent, until another one
  // becomes pending. A sent first entry is never followed by a second one.
  thr_rx_offer_t [NUM_ENDPOINTS-1:0] first_q, first_d;
  thr_rx_offer_t [NUM_ENDPOINTS-1:0] second_q, second_d;
  logic [NUM_ENDPOINTS-1:0] sent_q, sent_d;

  // a report counts only for the state it was built from
  // The match is registered and applied a cycle later, to keep the offer select, the compare
  // and the update out of one cycle. A report is held back when the peer's offer changes in its
  // own cycle, or when its context enters the last stage in the next one, so the registered
  // match still holds when it is applied.
  logic                            report_valid;
  logic          [       EP_W-1:0] report_peer;
  logic          [WIRE_CORE_W-1:0] report_core;
  logic          [      SEQ_W-1:0] report_seq;
  logic          [   RX_CTX_W-1:0] report_ctx;
  logic                            report_busy;
  logic                            report_touched;
  logic                            report_match;
  thr_rx_offer_t                   report_first;
  logic                            match_q;
  logic          [       EP_W-1:0] match_peer_q;
  logic          [WIRE_CORE_W-1:0] match_core_q;
  logic          [      SEQ_W-1:0] match_seq_q;
  logic          [   RX_CTX_W-1:0] match_ctx_q;
  logic                            match_clean_q;
  logic                            match_stage_q;
  logic                            match_apply;
  logic                            match_lost;

  // held-back reports
  // A held report is offered again once the change that stopped it has reached the entries, two
  // cycles later. A new report goes first, which costs the held one a cycle at most, since
  // headers leave at most every other cycle. A second held report replaces the first.
  logic                            retry_q;
  logic                            retry_wait_q;
  logic          [       EP_W-1:0] retry_peer_q;
  logic          [WIRE_CORE_W-1:0] retry_core_q;
  logic          [      SEQ_W-1:0] retry_seq_q;
  logic                            retry_offer;
  logic                            report_held;

  assign retry_offer = retry_q && !retry_wait_q && !carried_valid_i;
  assign report_valid = carried_valid_i || retry_offer;
  assign report_peer = retry_offer ? retry_peer_q : carried_peer_i;
  assign report_core = retry_offer ? retry_core_q : carried_core_i;
  assign report_seq = retry_offer ? retry_seq_q : carried_seq_i;
  assign report_ctx = {report_peer, report_core[CORE_W-1:0]};
  assign report_busy = (stage_valid_i && stage_ctx_i == report_ctx) ||
      (event_valid_q && event_ctx_q == report_ctx);
  assign report_touched = (event_valid_q && event_ctx_q[RX_CTX_W-1:CORE_W] == report_peer) ||
      (match_q && match_peer_q == report_peer);
  assign report_held = report_valid && (report_busy || report_touched);
  assign report_first = first_q[report_peer];
  assign report_match = report_valid && !report_busy && !report_touched &&
      report_first.valid && !sent_q[report_peer] &&
      WIRE_CORE_W'(report_first.core) == report_core && report_first.seq == report_seq;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q       <= 1'b0;
      match_peer_q  <= '0;
      match_core_q  <= '0;
      match_seq_q   <= '0;
      match_ctx_q   <= '0;
      match_clean_q <= 1'b0;
      match_stage_q <= 1'b0;
    end else begin
      match_q       <= report_match;
      match_peer_q  <= report_peer;
      match_core_q  <= report_core;
      match_seq_q   <= report_seq;
      match_ctx_q   <= report_ctx;
      match_clean_q <= report_first.clean;
      match_stage_q <= before_valid_i && before_ctx_i == report_ctx;
    end
  end

  // The stage before the last is compared in the report cycle, which keeps the compare out of
  // the update. A match whose context stalls there instead of moving on is held back as well.
  assign match_apply = match_q && !match_stage_q;
  assign match_lost = match_q && !match_apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q      <= 1'b0;
      retry_wait_q <= 1'b0;
      retry_peer_q <= '0;
      retry_core_q <= '0;
      retry_seq_q  <= '0;
    end else begin
      retry_wait_q <= 1'b0;
      if (retry_offer) retry_q <= 1'b0;
      if (report_held) begin
        retry_q      <= 1'b1;
        retry_wait_q <= 1'b1;
        retry_peer_q <= report_peer;
        retry_core_q <= report_core;
        retry_seq_q  <= report_seq;
      end else if (match_lost) begin
        retry_q      <= 1'b1;
        retry_wait_q <= 1'b1;
        retry_peer_q <= match_peer_q;
        retry_core_q <= match_core_q;
        retry_seq_q  <= match_seq_q;
      end
    end
  end

  logic          [  EP_W-1:0] event_peer;
  logic          [CORE_W-1:0] event_core;
  thr_rx_offer_t              first;
  thr_rx_offer_t              second;
  logic                       sent;

  assign event_peer = event_ctx_q[RX_CTX_W-1:CORE_W];
  assign event_core = event_ctx_q[CORE_W-1:0];

  // The event's peer is read from the registers, and a match applied to the same peer in the
  // same cycle is folded into that read. The match decode thus stays out of the event path.
  always_comb begin
    first  = first_q[event_peer];
    second = second_q[event_peer];
    sent   = sent_q[event_peer];
    if (match_apply && match_peer_q == event_peer) begin
      if (second.valid) begin
        first = second;
        second.valid = 1'b0;
      end else begin
        sent = 1'b1;
      end
    end

    unique case (event_kind_q)
      OFFER_RESTART: begin
        first.valid = 1'b0;
        second.valid = 1'b0;
        sent = 1'b0;
      end
      OFFER_SKIP: begin
        if (first.valid && first.core == event_core) begin
          first.seq   = event_seq_q;
          first.clean = 1'b1;
        end else if (second.valid && second.core == event_core) begin
          second.seq   = event_seq_q;
          second.clean = 1'b1;
        end
      end
      default: begin
        if (first.valid && first.core == event_core) begin
          first.seq = event_seq_q;
          first.clean = event_clean_q;
          sent = 1'b0;
        end else if (second.valid && second.core == event_core) begin
          second.seq   = event_seq_q;
          second.clean = event_clean_q;
        end else if (!first.valid || sent) begin
          first = '{valid: 1'b1, core: event_core, seq: event_seq_q, clean: event_clean_q};
          sent  = 1'b0;
        end else if (!second.valid) begin
          second = '{valid: 1'b1, core: event_core, seq: event_seq_q, clean: event_clean_q};
        end
      end
    endcase
  end

  always_comb begin
    first_d  = first_q;
    second_d = second_q;
    sent_d   = sent_q;

    // acknowledgment left, the second entry moves up
    if (match_apply) begin
      if (second_q[match_peer_q].valid) begin
        first_d[match_peer_q] = second_q[match_peer_q];
        second_d[match_peer_q].valid = 1'b0;
      end else begin
        sent_d[match_peer_q] = 1'b1;
      end
    end

    // context change
    if (event_valid_q) begin
      first_d[event_peer]  = first;
      second_d[event_peer] = second;
      sent_d[event_peer]   = sent;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      second_q <= '0;
      sent_q   <= '0;
    end else begin
      first_q  <= first_d;
      second_q <= second_d;
      sent_q   <= sent_d;
    end
  end

  always_comb begin
    for (int peer = 0; peer < NUM_ENDPOINTS; peer++) begin
      pb_ack_o[peer].valid = first_q[peer].valid;
      pb_ack_o[peer].core  = WIRE_CORE_W'(first_q[peer].core);
      pb_ack_o[peer].seq   = first_q[peer].seq;
    end
  end

  // a header that carried the whole state stops the age and restarts the ACK_COUNT count
  assign covered_valid_o = match_apply && match_clean_q;
  assign covered_ctx_o   = match_ctx_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  for (genvar peer = 0; peer < NUM_ENDPOINTS; peer++) begin : g_check
    `THR_ASSERT(sent_alone, sent_q[peer] |-> first_q[peer].valid && !second_q[peer].valid)
    `THR_ASSERT(second_behind_first, second_q[peer].valid |-> first_q[peer].valid)
    `THR_ASSERT(two_contexts, second_q[peer].valid |-> second_q[peer].core != first_q[peer].core)
  end
  `THR_ASSERT(new_report_first, carried_valid_i |-> !retry_offer)
  `THR_ASSERT(applied_match_not_in_stage,
              match_apply |-> !(stage_valid_i && stage_ctx_i == match_ctx_q))
  `THR_COVER(report_held_back, report_held)
  `THR_COVER(held_report_matches, retry_offer && report_match)
  `THR_COVER(applied_match_lost, match_lost)
  // verilator lint_on SYNCASYNCNET

endmodule
