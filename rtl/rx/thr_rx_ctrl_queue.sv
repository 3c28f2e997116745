`include "thr_assert.svh"

module thr_rx_ctrl_queue
  import thr_pkg::*;
  import thr_rx_pkg::*;
#(
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // the shared settings carry every unit's fields
    input  thr_cfg_t              cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [  TICK_W-1:0] rel_tick_i,
    input  thr_pair_t [NUM_ENDPOINTS-1:0] pair_i,
    input  logic      [NUM_ENDPOINTS-1:0] restarting_i,

    // built items
    input  logic                  build_busy_i,
    input  logic                  build_out_i,
    input  logic                  item_push_i,
    input  thr_ctrl_item_t        item_i,
    output logic [  CountW-1:0]   count_o,

    // refusals and a low reorder buffer
    input  logic                  rnr_set_i,
    input  logic [    EP_W-1:0]   rnr_peer_i,
    output logic                  rnr_valid_o,

    output logic                  ctrl_valid_o,
    input  logic                  ctrl_ready_i,
    output thr_ctrl_item_t        ctrl_o
);

  // built control items, and receiver-not-ready items between builds
  // An item built while its pair restarts is from the old run and is not queued. Every item
  // carries the pair epoch it was built in, and the control generator drops it unsent when
  // that is no longer the pair's.
  logic           rnr_valid;
  logic [EP_W-1:0] rnr_peer;
  logic           rnr_push;
  logic           item_push;
  thr_ctrl_item_t ctrl_push;

  assign rnr_push = rnr_valid && !build_busy_i && count_o < CountW'(DEPTH) &&
      !restarting_i[rnr_peer];
  assign item_push = item_push_i && !restarting_i[item_i.peer];

  always_comb begin
    ctrl_push = item_i;
    if (rnr_push) begin
      ctrl_push       = '0;
      ctrl_push.ptype = PKT_RNR;
      ctrl_push.peer  = rnr_peer;
      ctrl_push.pause = cfg_i.rnr_pause;
      ctrl_push.release_tick = rel_tick_i;
    end
    ctrl_push.epoch = pair_i[ctrl_push.peer].epoch;
  end

  thr_fifo #(
      .WIDTH($bits(thr_ctrl_item_t)),
      .DEPTH(DEPTH)
  ) u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(item_push || rnr_push),
      // a build is issued only with room for its item, and an rnr item only with no build out
      // verilator lint_off PINCONNECTEMPTY
      .push_ready_o(),
      // verilator lint_on PINCONNECTEMPTY
      .push_data_i (ctrl_push),
      .pop_valid_o (ctrl_valid_o),
      .pop_ready_i (ctrl_ready_i),
      .pop_data_o  (ctrl_o),
      .count_o     (count_o)
  );

  // receiver-not-ready per peer
  // A hold is timed from the cycle the item leaves on ctrl_o, since it may wait in the queue.
  // Holds end in the order they began, so a queue of held peers with their stamps releases each
  // one exactly rnr_pause cycles after its item left. Every peer is in the queue at most once.
  logic [NUM_ENDPOINTS-1:0] rnr_due_q;
  logic [NUM_ENDPOINTS-1:0] rnr_hold_q;
  logic [      PAUSE_W-1:0] rnr_now_q;
  logic                     hold_valid;
  logic [         EP_W-1:0] hold_peer;
  logic [      PAUSE_W-1:0] hold_stamp;
  logic                     hold_end;
  logic                     rnr_sent;

  assign rnr_sent = ctrl_valid_o && ctrl_ready_i && ctrl_o.ptype == PKT_RNR;

  // A cause seen in the old run is not answered in the new one, so a restart clears it.
  logic [NUM_ENDPOINTS-1:0] rnr_set;
  logic [NUM_ENDPOINTS-1:0] rnr_taken;

  assign rnr_set   = rnr_set_i ? NUM_ENDPOINTS'(1) << rnr_peer_i : '0;
  assign rnr_taken = rnr_push ? NUM_ENDPOINTS'(1) << rnr_peer : '0;
  assign hold_end = hold_valid && rnr_now_q - hold_stamp >= cfg_i.rnr_pause;
  assign rnr_valid_o = rnr_valid;

  thr_rx_scan #(
      .ENTRIES(NUM_ENDPOINTS),
      .GROUP  (8)
  ) u_rnr_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pending_i    (rnr_due_q & ~rnr_hold_q),
      .cand_valid_o (rnr_valid),
      .cand_o       (rnr_peer),
      // verilator lint_off PINCONNECTEMPTY
      // only the candidate itself is used
      .group_valid_o(),
      // verilator lint_on PINCONNECTEMPTY
      .take_i       (rnr_push)
  );

  thr_fifo #(
      .WIDTH(EP_W + PAUSE_W),
      .DEPTH(NUM_ENDPOINTS)
  ) u_hold (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(rnr_sent),
      // a held peer is never pushed again
      // verilator lint_off PINCONNECTEMPTY
      .push_ready_o(),
      // verilator lint_on PINCONNECTEMPTY
      .push_data_i ({ctrl_o.peer, rnr_now_q}),
      .pop_valid_o (hold_valid),
      .pop_ready_i (hold_end),
      .pop_data_o  ({hold_peer, hold_stamp}),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rnr_due_q  <= '0;
      rnr_hold_q <= '0;
      rnr_now_q  <= '0;
    end else begin
      rnr_now_q <= rnr_now_q + 1'b1;
      if (hold_end) begin
        rnr_hold_q[hold_peer] <= 1'b0;
      end
      rnr_due_q <= (rnr_due_q | rnr_set) & ~rnr_taken & ~restarting_i;
      if (rnr_push) begin
        rnr_hold_q[rnr_peer] <= 1'b1;
      end
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(ctrl_fifo_room, build_out_i |-> count_o < CountW'(DEPTH))
  `THR_ASSERT(one_ctrl_push, !(rnr_push && build_out_i))
  `THR_ASSERT(item_only_from_build, item_push_i |-> build_out_i)
  `THR_ASSERT(rnr_not_held, rnr_push |-> !rnr_hold_q[rnr_peer])
  `THR_ASSERT(hold_queued, hold_end |-> rnr_hold_q[hold_peer])
  // verilator lint_on SYNCASYNCNET

endmodule
