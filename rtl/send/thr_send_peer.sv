`include "thr_assert.svh"

module thr_send_peer
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    // only the base timeout is read here
    // verilator lint_off UNUSEDSIGNAL
    input thr_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    // pauses and pair state
    input logic                           rnr_valid_i,
    input thr_rnr_in_t                    rnr_i,
    // only the up bits are read here
    // verilator lint_off UNUSEDSIGNAL
    input thr_pair_t   [NUM_ENDPOINTS-1:0] pair_i,
    // verilator lint_on UNUSEDSIGNAL

    // software clear and pair restart
    input  logic                stream_clear_valid_i,
    input  logic [STREAM_W-1:0] stream_clear_stream_i,
    input  logic                restart_valid_i,
    output logic                restart_ready_o,
    input  logic [    EP_W-1:0] restart_peer_i,

    // per-endpoint state for the queues and the contexts
    output logic [NUM_ENDPOINTS-1:0] blocked_o,
    output logic [NUM_ENDPOINTS-1:0] quiet_o,
    output logic                     peer_evt_valid_o,
    output logic [         EP_W-1:0] peer_evt_peer_o,
    output logic                     peer_evt_blocked_o,

    // context operations
    output logic         op_valid_o,
    input  logic         op_ready_i,
    output thr_peer_op_t op_o
);

  localparam int unsigned CLEAR_DEPTH = 2;

  // pause and quiet counters
  logic                                    rnr_valid_q;
  thr_rnr_in_t                             rnr_q;
  logic        [NUM_ENDPOINTS-1:0]         pair_up_q;
  logic        [NUM_ENDPOINTS-1:0][PAUSE_W-1:0] pause_q;
  logic        [NUM_ENDPOINTS-1:0][PAUSE_W-1:0] pause_d;
  logic        [NUM_ENDPOINTS-1:0][PAUSE_W-1:0] quiet_left_q;
  logic        [NUM_ENDPOINTS-1:0][PAUSE_W-1:0] quiet_left_d;
  logic        [NUM_ENDPOINTS-1:0]         blocked_q;
  logic        [NUM_ENDPOINTS-1:0]         blocked_d;
  logic        [NUM_ENDPOINTS-1:0]         quiet_q;
  logic        [NUM_ENDPOINTS-1:0]         ended;
  logic        [NUM_ENDPOINTS-1:0]         began;

  always_comb begin
    for (int unsigned p = 0; p < NUM_ENDPOINTS; p++) begin
      logic [PAUSE_W-1:0] left;
      left = (pause_q[p] != '0) ? pause_q[p] - 1'b1 : '0;
      // the later end wins
      if (rnr_valid_q && (rnr_q.peer == EP_W'(p)) && (rnr_q.pause > left)) begin
        pause_d[p] = rnr_q.pause;
      end else begin
        pause_d[p] = left;
      end
      blocked_d[p] = (pause_d[p] != '0) || !pair_up_q[p];
      ended[p] = blocked_q[p] && !blocked_d[p];
      began[p] = !blocked_q[p] && blocked_d[p];
      if (ended[p]) begin
        quiet_left_d[p] = cfg_i.base_timeout;
      end else if (quiet_left_q[p] != '0) begin
        quiet_left_d[p] = quiet_left_q[p] - 1'b1;
      end else begin
        quiet_left_d[p] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rnr_valid_q <= 1'b0;
      rnr_q <= '0;
      pair_up_q <= '1;
      pause_q <= '0;
      quiet_left_q <= '0;
      blocked_q <= '0;
      quiet_q <= '0;
    end else begin
      rnr_valid_q <= rnr_valid_i && enable_i;
      rnr_q <= rnr_i;
      for (int unsigned p = 0; p < NUM_ENDPOINTS; p++) begin
        pair_up_q[p] <= pair_i[p].up;
        quiet_q[p] <= blocked_d[p] || (quiet_left_d[p] != '0);
      end
      pause_q <= pause_d;
      quiet_left_q <= quiet_left_d;
      blocked_q <= blocked_d;
    end
  end

  assign blocked_o = blocked_q;
  assign quiet_o = quiet_q;

  // changes of the block for the directory, one endpoint per cycle
  // They reach the directory two cycles late, so that a match or close issued from the context
  // pipeline before the change was visible there is caught as well. The state sent is the one at
  // the pick, and a later change is picked again.
  logic [NUM_ENDPOINTS-1:0] change_q;
  logic [NUM_ENDPOINTS-1:0] change_d;
  logic                     change_pick;
  logic [         EP_W-1:0] change_peer;
  logic [              1:0] evt_valid_q;
  logic [1:0][EP_W-1:0]     evt_peer_q;
  logic [              1:0] evt_blocked_q;

  always_comb begin
    change_peer = '0;
    for (int p = NUM_ENDPOINTS - 1; p >= 0; p--) begin
      if (change_q[p]) begin
        change_peer = EP_W'(p);
      end
    end
    change_pick = |change_q;
    change_d = change_q | began | ended;
    if (change_pick) begin
      change_d[change_peer] = began[change_peer] || ended[change_peer];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_q <= '0;
      evt_valid_q <= '0;
      evt_peer_q <= '0;
      evt_blocked_q <= '0;
    end else begin
      change_q <= change_d;
      evt_valid_q <= {evt_valid_q[0], change_pick};
      evt_peer_q <= {evt_peer_q[0], change_peer};
      evt_blocked_q <= {evt_blocked_q[0], blocked_q[change_peer]};
    end
  end

  assign peer_evt_valid_o = evt_valid_q[1];
  assign peer_evt_peer_o = evt_peer_q[1];
  assign peer_evt_blocked_o = evt_blocked_q[1];

  // resumes noted at the end of a block
  logic [NUM_ENDPOINTS-1:0] resume_q;
  logic [NUM_ENDPOINTS-1:0] resume_d;
  logic                     resume_any;
  logic [         EP_W-1:0] resume_peer;

  always_comb begin
    resume_peer = '0;
    for (int p = NUM_ENDPOINTS - 1; p >= 0; p--) begin
      if (resume_q[p]) begin
        resume_peer = EP_W'(p);
      end
    end
    resume_any = |resume_q;
  end

  // software clears
  logic                clear_valid;
  logic                clear_pop;
  logic [STREAM_W-1:0] clear_stream;
  logic                clear_push_ready;

  thr_fifo #(
      .WIDTH(STREAM_W),
      .DEPTH(CLEAR_DEPTH)
  ) u_clear_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(stream_clear_valid_i && enable_i),
      .push_ready_o(clear_push_ready),
      .push_data_i (stream_clear_stream_i),
      .pop_valid_o (clear_valid),
      .pop_ready_i (clear_pop),
      .pop_data_o  (clear_stream),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // walk over the cores of one endpoint
  logic                walk_q;
  thr_ctx_op_e         walk_op_q;
  logic [    EP_W-1:0] walk_peer_q;
  logic [  CORE_W-1:0] walk_core_q;
  logic                walk_last;
  logic                walk_step;
  logic                restart_take;
  logic                resume_take;

  assign walk_last = walk_core_q == CORE_W'(NUM_CORES - 1);
  assign walk_step = walk_q && op_ready_i;
  assign restart_ready_o = enable_i && !walk_q;
  assign restart_take = restart_valid_i && restart_ready_o;
  assign resume_take = enable_i && !walk_q && !restart_valid_i && resume_any;

  always_comb begin
    resume_d = resume_q | ended;
    if (resume_take) begin
      resume_d[resume_peer] = ended[resume_peer];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_q <= '0;
      walk_q <= 1'b0;
      walk_op_q <= OP_NONE;
      walk_peer_q <= '0;
      walk_core_q <= '0;
    end else begin
      resume_q <= resume_d;
      if (restart_take || resume_take) begin
        walk_q <= 1'b1;
        walk_op_q <= restart_take ? OP_RESTART : OP_RESUME;
        walk_peer_q <= restart_take ? restart_peer_i : resume_peer;
        walk_core_q <= '0;
      end else if (walk_step) begin
        walk_q <= !walk_last;
        walk_core_q <= walk_core_q + 1'b1;
      end
    end
  end

  always_comb begin
    op_o = '0;
    if (walk_q) begin
      op_o.op = walk_op_q;
      op_o.stream = {walk_core_q, walk_peer_q};
      op_o.last = walk_last;
    end else begin
      op_o.op = OP_CLEAR;
      op_o.stream = clear_stream;
    end
  end

  assign op_valid_o = walk_q || clear_valid;
  assign clear_pop = !walk_q && clear_valid && op_ready_i;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSUME(clear_has_room, stream_clear_valid_i && enable_i |-> clear_push_ready)
  `THR_ASSUME(restart_stable,
              restart_valid_i && !restart_ready_o |=> restart_valid_i && $stable(restart_peer_i))
  `THR_ASSERT(one_walk, restart_take |-> !walk_q)
  `THR_ASSERT_KNOWN(op_known, op_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
