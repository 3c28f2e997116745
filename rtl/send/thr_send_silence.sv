`include "thr_assert.svh"

module thr_send_silence
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    // only the silence timeout is read here
    // verilator lint_off UNUSEDSIGNAL
    input thr_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input logic [NUM_ENDPOINTS-1:0] paused_i,

    // a slot freed by an acknowledgment
    input logic            ack_free_i,
    input logic [EP_W-1:0] ack_free_peer_i,

    // directory scan, one slot per cycle, of which the state, flags and endpoint are read
    output logic           [SLOT_W-1:0] scan_slot_o,
    // verilator lint_off UNUSEDSIGNAL
    input  thr_dir_entry_t              scan_i,
    // verilator lint_on UNUSEDSIGNAL

    // endpoints found silent, one walk each
    output logic            silent_valid_o,
    output logic [EP_W-1:0] silent_peer_o,
    input  logic            silent_take_i
);

  // The count advances once per scan of the 256 slots, and each endpoint is visited once per
  // scan, so one incrementer serves every endpoint.
  localparam int unsigned STEP_W = SLOT_W;
  localparam int unsigned COUNT_W = 24 - STEP_W + 1;
  localparam int unsigned VISIT_W = SLOT_W - EP_W;

  logic [SLOT_W-1:0] phase_q;
  logic              scan_valid_q;
  logic              scan_busy_q;
  logic [  EP_W-1:0] scan_peer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      scan_valid_q <= 1'b0;
      scan_busy_q <= 1'b0;
      scan_peer_q <= '0;
    end else begin
      phase_q <= enable_i ? phase_q + 1'b1 : '0;
      scan_valid_q <= enable_i;
      // held, or sent at least once and not yet acknowledged
      scan_busy_q <= !scan_i.acked && ((scan_i.state == SLOT_HELD) || (!scan_i.fresh
                     && (scan_i.state inside {SLOT_QUEUED, SLOT_IN_FLIGHT})));
      scan_peer_q <= scan_i.stream[EP_W-1:0];
    end
  end

  assign scan_slot_o = phase_q;

  // Steps needed: the timeout rounded up to whole scans, and one more because the first step
  // counted can be a scan that was silent for only part of its length.
  logic [COUNT_W-1:0] limit_q;
  logic               off_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
      off_q <= 1'b1;
    end else begin
      limit_q <= COUNT_W'(cfg_i.silence_timeout[23:STEP_W])
                 + COUNT_W'(cfg_i.silence_timeout[STEP_W-1:0] != '0) + 1'b1;
      off_q <= cfg_i.silence_timeout == '0;
    end
  end

  // evidence gathered between two visits of an endpoint
  logic [NUM_ENDPOINTS-1:0] busy_q;
  logic [NUM_ENDPOINTS-1:0] alive_q;
  logic                     visit;
  logic [         EP_W-1:0] visit_peer;

  assign visit = enable_i && (phase_q[SLOT_W-1:EP_W] == VISIT_W'(0));
  assign visit_peer = phase_q[EP_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      alive_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_ENDPOINTS; p++) begin
        logic here;
        here = visit && (visit_peer == EP_W'(p));
        busy_q[p] <= (busy_q[p] && !here) || (scan_valid_q && scan_busy_q
                                               && (scan_peer_q == EP_W'(p)));
        alive_q[p] <= (alive_q[p] && !here) || paused_i[p] || !enable_i
                      || (ack_free_i && (ack_free_peer_i == EP_W'(p)));
      end
    end
  end

  // count update, one endpoint per cycle in two stages
  logic [NUM_ENDPOINTS-1:0][COUNT_W-1:0] count_q;
  logic                                  step_valid_q;
  logic [         EP_W-1:0]              step_peer_q;
  logic                                  step_reset_q;
  logic [      COUNT_W-1:0]              step_count_q;
  logic [      COUNT_W-1:0]              step_next;
  logic                                  fire;

  assign step_next = step_reset_q ? '0 : step_count_q + 1'b1;
  assign fire = step_valid_q && !step_reset_q && (step_next >= limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_peer_q <= '0;
      step_reset_q <= 1'b1;
      step_count_q <= '0;
      count_q <= '0;
    end else begin
      step_valid_q <= visit;
      step_peer_q <= visit_peer;
      step_reset_q <= off_q || alive_q[visit_peer] || !busy_q[visit_peer];
      step_count_q <= count_q[visit_peer];
      if (step_valid_q) begin
        count_q[step_peer_q] <= fire ? '0 : step_next;
      end
    end
  end

  // endpoints waiting for their walk
  logic [NUM_ENDPOINTS-1:0] silent_q;
  logic [NUM_ENDPOINTS-1:0] silent_d;
  logic [         EP_W-1:0] silent_peer;

  always_comb begin
    silent_peer = '0;
    for (int p = NUM_ENDPOINTS - 1; p >= 0; p--) begin
      if (silent_q[p]) begin
        silent_peer = EP_W'(p);
      end
    end
    silent_d = silent_q;
    if (silent_take_i) begin
      silent_d[silent_peer] = 1'b0;
    end
    if (fire) begin
      silent_d[step_peer_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      silent_q <= '0;
    end else begin
      silent_q <= silent_d;
    end
  end

  assign silent_valid_o = |silent_q;
  assign silent_peer_o = silent_peer;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(take_needs_valid, silent_take_i |-> silent_valid_o)
  `THR_ASSERT(fire_needs_limit, fire |-> !off_q)
  // verilator lint_on SYNCASYNCNET

endmodule
