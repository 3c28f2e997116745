`include "thr_assert.svh"

module thr_resync
  import thr_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     init_done_i,
    input thr_cfg_t cfg_i,

    // restart request written by software
    input logic            resync_req_valid_i,
    input logic [EP_W-1:0] resync_req_peer_i,

    // resync messages from the parser
    input logic        rs_rx_valid_i,
    input thr_rs_msg_t rs_rx_i,

    // resync messages to the control generator
    output logic        rs_tx_valid_o,
    input  logic        rs_tx_ready_i,
    output thr_rs_msg_t rs_tx_o,

    // pair restart on the send side
    output logic            send_restart_valid_o,
    input  logic            send_restart_ready_i,
    output logic [EP_W-1:0] send_restart_peer_o,
    input  logic            send_restart_done_i,

    // pair restart on the receive side
    output logic            rx_restart_valid_o,
    input  logic            rx_restart_ready_i,
    output logic [EP_W-1:0] rx_restart_peer_o,
    input  logic            rx_restart_done_i,

    // pair state
    output thr_pair_t [NUM_ENDPOINTS-1:0] pair_o,
    output logic      [NUM_ENDPOINTS-1:0] restarting_o,
    output logic                          restarted_o
);

  typedef logic [NUM_ENDPOINTS-1:0] peer_set_t;

  // what a received message does to its peer
  typedef struct packed {
    logic                  answer;
    logic                  fresh;
    logic                  restart;
    logic                  close;
    logic                  need;
    logic                  confirm;
    logic                  reconfirm;
    logic                  confirmed;
    logic                  set_epoch;
    logic                  moved;
    logic [EPOCH_W-1:0]    epoch;
    logic [RESET_ID_W-1:0] reset_id;
  } action_t;

  // per-peer state
  peer_set_t                  active_q;
  peer_set_t                  kept_q;
  peer_set_t                  dirty_q;
  peer_set_t                  request_q;
  peer_set_t                  await_q;
  peer_set_t                  need_q;
  peer_set_t                  answered_q;
  peer_set_t                  restart_q;
  peer_set_t                  up_q;
  peer_set_t                  req_due_q;
  peer_set_t                  ack_due_q;
  peer_set_t                  conf_due_q;
  peer_set_t                  reconf_due_q;
  peer_set_t                  recent_q;
  peer_set_t                  id_valid_q;
  peer_set_t                  prev_valid_q;
  logic      [   EPOCH_W-1:0] epoch_q      [NUM_ENDPOINTS];
  logic      [RESET_ID_W-1:0] their_id_q   [NUM_ENDPOINTS];
  logic      [RESET_ID_W-1:0] prev_id_q    [NUM_ENDPOINTS];
  logic                       started_q;
  peer_set_t                  active_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else if (cfg_i.enable && init_done_i) begin
      started_q <= 1'b1;
    end
  end

  assign active_d = started_q ? (cfg_i.peer_mask | cfg_i.sub_mask) : '0;

  // the other settings belong to other units
  logic unused_cfg;

  assign unused_cfg = ^cfg_i;

  // received message, decided one cycle after it arrives
  logic                      msg_valid_q;
  thr_rs_msg_t               msg_q;
  logic                      msg_hit;
  logic        [EPOCH_W-1:0] msg_peer_epoch;
  logic                      msg_repeat;
  logic                      msg_stale;
  logic                      msg_defer;
  logic                      msg_higher;
  action_t                   action;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_valid_q <= 1'b0;
      msg_q       <= '0;
    end else begin
      msg_valid_q <= rs_rx_valid_i;
      if (rs_rx_valid_i) begin
        msg_q <= rs_rx_i;
      end
    end
  end

  assign msg_hit = msg_valid_q && active_q[msg_q.peer];
  assign msg_peer_epoch = epoch_q[msg_q.peer];
  assign msg_repeat = id_valid_q[msg_q.peer] && (their_id_q[msg_q.peer] == msg_q.reset_id);
  assign msg_stale = prev_valid_q[msg_q.peer] && (prev_id_q[msg_q.peer] == msg_q.reset_id);
  // a new request of a higher peer waits while the own request is open, so that only one
  // side of a crossing answers first
  assign msg_defer = request_q[msg_q.peer] && (WIRE_EP_W'(msg_q.peer) > cfg_i.local_ep);
  assign msg_higher = cfg_i.local_ep > WIRE_EP_W'(msg_q.peer);

  always_comb begin
    action          = '0;
    action.reset_id = msg_q.reset_id;
    action.epoch    = msg_peer_epoch;
    unique case (msg_q.ptype)
      // a request with the reset id before the last one is a late copy from an earlier life
      PKT_RS_REQ: begin
        action.answer = msg_repeat || (!msg_stale && !msg_defer);
        if (!msg_repeat && !msg_stale && !msg_defer) begin
          action.fresh     = 1'b1;
          action.set_epoch = 1'b1;
          if (kept_q[msg_q.peer]) begin
            action.restart = dirty_q[msg_q.peer];
            action.epoch   = msg_peer_epoch + EPOCH_W'(dirty_q[msg_q.peer]);
          end else if (msg_q.kept || !msg_higher) begin
            action.epoch = msg_q.epoch;
          end else begin
            action.epoch = cfg_i.epoch;
          end
          // The peer may have come up on the answer whose confirmation is awaited, so its old
          // data carries the pair epoch and must not match the new one. With a request of its
          // own open this side may be in a crossing, where both answers must agree.
          if (await_q[msg_q.peer] && !request_q[msg_q.peer] &&
              (action.epoch == msg_peer_epoch)) begin
            action.moved = 1'b1;
            action.epoch = msg_peer_epoch + 1'b1;
          end
        end
      end
      PKT_RS_ACK: begin
        if (msg_q.reset_id == cfg_i.reset_id) begin
          if (request_q[msg_q.peer]) begin
            action.close     = 1'b1;
            action.confirm   = 1'b1;
            action.need      = !msg_q.kept && !answered_q[msg_q.peer];
            action.set_epoch = 1'b1;
            action.epoch     = msg_q.epoch;
          end else if (msg_q.epoch == msg_peer_epoch) begin
            action.reconfirm = 1'b1;
          end
        end
      end
      PKT_RS_CONF: begin
        action.confirmed = await_q[msg_q.peer] && msg_repeat && (msg_q.epoch == msg_peer_epoch);
      end
      default: ;
    endcase
  end

  // restart written by software, held while a message for the same peer is decided
  logic            sw_valid_q;
  logic [EP_W-1:0] sw_peer_q;
  logic            sw_take;

  assign sw_take = sw_valid_q && !(msg_hit && (msg_q.peer == sw_peer_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_valid_q <= 1'b0;
      sw_peer_q  <= '0;
    end else if (resync_req_valid_i) begin
      sw_valid_q <= 1'b1;
      sw_peer_q  <= resync_req_peer_i;
    end else if (sw_take) begin
      sw_valid_q <= 1'b0;
    end
  end

  // resend period
  logic [15:0] period_q;
  logic        period_end;

  assign period_end = (cfg_i.tc_resend != '0) && (period_q >= cfg_i.tc_resend - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
    end else if (period_end || (cfg_i.tc_resend == '0)) begin
      period_q <= '0;
    end else begin
      period_q <= period_q + 1'b1;
    end
  end

  // message output
  typedef enum logic [1:0] {
    OUT_REQ,
    OUT_ACK,
    OUT_CONF
  } out_kind_e;

  peer_set_t              due;
  peer_set_t              due_upper;
  logic        [EP_W-1:0] next_peer_q;
  logic                   pick_valid_q;
  logic        [EP_W-1:0] pick_q;
  logic                   pick_found;
  logic        [EP_W-1:0] pick_found_peer;
  logic                   out_valid_q;
  thr_rs_msg_t            out_q;
  logic                   out_free;
  logic                   out_load;
  out_kind_e              out_kind;

  assign due = (req_due_q | ack_due_q | conf_due_q | reconf_due_q) & active_q & ~restart_q;
  assign due_upper = due & ({NUM_ENDPOINTS{1'b1}} << next_peer_q);

  always_comb begin
    pick_found      = |due;
    pick_found_peer = '0;
    for (int peer = NUM_ENDPOINTS - 1; peer >= 0; peer--) begin
      if (due[peer]) begin
        pick_found_peer = EP_W'(peer);
      end
    end
    for (int peer = NUM_ENDPOINTS - 1; peer >= 0; peer--) begin
      if (due_upper[peer]) begin
        pick_found_peer = EP_W'(peer);
      end
    end
  end

  assign out_free = !out_valid_q || rs_tx_ready_i;
  assign out_load = out_free && pick_valid_q && due[pick_q];

  always_comb begin
    if (conf_due_q[pick_q] || reconf_due_q[pick_q]) begin
      out_kind = OUT_CONF;
    end else if (ack_due_q[pick_q]) begin
      out_kind = OUT_ACK;
    end else begin
      out_kind = OUT_REQ;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q       <= '0;
      next_peer_q  <= '0;
      out_valid_q  <= 1'b0;
      out_q        <= '0;
    end else begin
      pick_valid_q <= pick_found && !out_load;
      pick_q       <= pick_found_peer;
      if (out_load) begin
        next_peer_q <= pick_q + 1'b1;
      end
      if (out_free) begin
        out_valid_q <= out_load;
      end
      if (out_load) begin
        out_q.peer <= pick_q;
        out_q.kept <= kept_q[pick_q];
        unique case (out_kind)
          OUT_CONF: begin
            out_q.ptype    <= PKT_RS_CONF;
            out_q.reset_id <= cfg_i.reset_id;
            out_q.epoch    <= epoch_q[pick_q];
          end
          OUT_ACK: begin
            out_q.kept     <= !request_q[pick_q];
            out_q.ptype    <= PKT_RS_ACK;
            out_q.reset_id <= their_id_q[pick_q];
            out_q.epoch    <= epoch_q[pick_q];
          end
          default: begin
            out_q.ptype    <= PKT_RS_REQ;
            out_q.reset_id <= cfg_i.reset_id;
            out_q.epoch    <= kept_q[pick_q] ? epoch_q[pick_q] : cfg_i.epoch;
          end
        endcase
      end
    end
  end

  // from the epoch change until both walks have rewritten the old run's state
  assign restarting_o = restart_q;

  assign rs_tx_valid_o = out_valid_q;
  assign rs_tx_o       = out_q;

  // restarts, one peer at a time
  logic            rst_busy_q;
  logic [EP_W-1:0] rst_peer_q;
  logic            send_taken_q;
  logic            rx_taken_q;
  logic            send_done_q;
  logic            rx_done_q;
  logic            send_done;
  logic            rx_done;
  logic            rst_finish;
  logic            rst_found;
  logic [EP_W-1:0] rst_found_peer;

  always_comb begin
    rst_found      = |restart_q;
    rst_found_peer = '0;
    for (int peer = NUM_ENDPOINTS - 1; peer >= 0; peer--) begin
      if (restart_q[peer]) begin
        rst_found_peer = EP_W'(peer);
      end
    end
  end

  assign send_restart_valid_o = rst_busy_q && !send_taken_q;
  assign send_restart_peer_o = rst_peer_q;
  assign rx_restart_valid_o = rst_busy_q && !rx_taken_q;
  assign rx_restart_peer_o = rst_peer_q;

  // a done pulse counts from the cycle of its own handshake on
  assign send_done = send_done_q || ((send_taken_q || send_restart_ready_i) && send_restart_done_i);
  assign rx_done = rx_done_q || ((rx_taken_q || rx_restart_ready_i) && rx_restart_done_i);
  assign rst_finish = rst_busy_q && send_done && rx_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_busy_q   <= 1'b0;
      rst_peer_q   <= '0;
      send_taken_q <= 1'b0;
      rx_taken_q   <= 1'b0;
      send_done_q  <= 1'b0;
      rx_done_q    <= 1'b0;
      restarted_o  <= 1'b0;
    end else begin
      restarted_o <= rst_finish;
      if (!rst_busy_q) begin
        rst_busy_q   <= rst_found;
        rst_peer_q   <= rst_found_peer;
        send_taken_q <= 1'b0;
        rx_taken_q   <= 1'b0;
        send_done_q  <= 1'b0;
        rx_done_q    <= 1'b0;
      end else if (rst_finish) begin
        rst_busy_q <= 1'b0;
      end else begin
        send_taken_q <= send_taken_q || send_restart_ready_i;
        rx_taken_q   <= rx_taken_q || rx_restart_ready_i;
        send_done_q  <= send_done;
        rx_done_q    <= rx_done;
      end
    end
  end

  // next state per peer
  peer_set_t kept_d;
  peer_set_t dirty_d;
  peer_set_t request_d;
  peer_set_t await_d;
  peer_set_t need_d;
  peer_set_t answered_d;
  peer_set_t restart_d;
  peer_set_t up_d;
  peer_set_t req_due_d;
  peer_set_t ack_due_d;
  peer_set_t conf_due_d;
  peer_set_t reconf_due_d;
  peer_set_t recent_d;
  peer_set_t id_valid_d;
  peer_set_t prev_valid_d;

  for (genvar peer = 0; peer < NUM_ENDPOINTS; peer++) begin : g_peer
    logic                  opened;
    logic                  closed;
    logic                  by_msg;
    logic                  by_sw;
    logic                  loaded;
    logic                  finished;
    logic [   EPOCH_W-1:0] epoch_d;
    logic [RESET_ID_W-1:0] their_id_d;
    logic [RESET_ID_W-1:0] prev_id_d;

    assign opened   = active_d[peer] && !active_q[peer] && !kept_q[peer];
    assign closed   = !active_d[peer] && active_q[peer];
    assign by_msg   = msg_hit && (msg_q.peer == EP_W'(peer));
    assign by_sw    = sw_take && (sw_peer_q == EP_W'(peer)) && active_q[peer];
    assign loaded   = out_load && (pick_q == EP_W'(peer));
    assign finished = rst_finish && (rst_peer_q == EP_W'(peer));

    always_comb begin
      kept_d[peer]       = kept_q[peer];
      dirty_d[peer]      = dirty_q[peer];
      request_d[peer]    = request_q[peer];
      await_d[peer]      = await_q[peer];
      need_d[peer]       = need_q[peer];
      answered_d[peer]   = answered_q[peer];
      restart_d[peer]    = restart_q[peer];
      req_due_d[peer]    = req_due_q[peer];
      ack_due_d[peer]    = ack_due_q[peer];
      conf_due_d[peer]   = conf_due_q[peer];
      reconf_due_d[peer] = reconf_due_q[peer];
      recent_d[peer]     = recent_q[peer];
      id_valid_d[peer]   = id_valid_q[peer];
      prev_valid_d[peer] = prev_valid_q[peer];
      epoch_d            = epoch_q[peer];
      their_id_d         = their_id_q[peer];
      prev_id_d          = prev_id_q[peer];

      // message handed to the control generator
      if (loaded) begin
        unique case (out_kind)
          OUT_CONF: begin
            conf_due_d[peer]   = 1'b0;
            reconf_due_d[peer] = 1'b0;
          end
          OUT_ACK:  ack_due_d[peer] = 1'b0;
          default:  req_due_d[peer] = 1'b0;
        endcase
      end

      if (finished) begin
        restart_d[peer] = 1'b0;
      end

      // peer enters or leaves the masks
      if (opened) begin
        request_d[peer]  = 1'b1;
        req_due_d[peer]  = 1'b1;
        recent_d[peer]   = 1'b1;
        answered_d[peer] = 1'b0;
        need_d[peer]     = 1'b0;
        epoch_d          = cfg_i.epoch;
      end
      if (closed) begin
        request_d[peer]  = 1'b0;
        await_d[peer]    = 1'b0;
        need_d[peer]     = 1'b0;
        req_due_d[peer]  = 1'b0;
        ack_due_d[peer]  = 1'b0;
        conf_due_d[peer] = 1'b0;
        reconf_due_d[peer] = 1'b0;
      end

      if (by_msg) begin
        if (action.answer) begin
          answered_d[peer] = 1'b1;
          need_d[peer]     = 1'b0;
          ack_due_d[peer]  = 1'b1;
        end
        if (action.fresh) begin
          prev_valid_d[peer] = id_valid_q[peer];
          prev_id_d          = their_id_q[peer];
          id_valid_d[peer]   = 1'b1;
          their_id_d         = action.reset_id;
          await_d[peer]      = 1'b1;
          recent_d[peer]     = 1'b1;
          // The peer defers this side's request while its own is open, so a copy follows the
          // answer at once rather than at the next period.
          req_due_d[peer]    = req_due_d[peer] || request_q[peer];
        end
        if (action.restart) begin
          restart_d[peer] = 1'b1;
          dirty_d[peer]   = 1'b0;
        end
        if (action.close) begin
          request_d[peer] = 1'b0;
          req_due_d[peer] = 1'b0;
          need_d[peer]    = action.need;
        end
        if (action.confirm) begin
          conf_due_d[peer] = 1'b1;
        end
        // the answer to a late RS_ACK leaves the pair up
        if (action.reconfirm) begin
          reconf_due_d[peer] = 1'b1;
        end
        if (action.confirmed) begin
          await_d[peer]   = 1'b0;
          ack_due_d[peer] = 1'b0;
        end
        if (action.set_epoch) begin
          epoch_d = action.epoch;
        end
      end

      if (by_sw) begin
        if (dirty_q[peer]) begin
          restart_d[peer] = 1'b1;
          dirty_d[peer]   = 1'b0;
          epoch_d         = epoch_q[peer] + 1'b1;
        end
        request_d[peer]  = 1'b1;
        req_due_d[peer]  = 1'b1;
        recent_d[peer]   = 1'b1;
        answered_d[peer] = 1'b0;
        need_d[peer]     = 1'b0;
      end

      // repeats from the second period boundary after a first copy
      if (period_end) begin
        req_due_d[peer] = req_due_d[peer] || (request_d[peer] && !recent_q[peer]);
        ack_due_d[peer] = ack_due_d[peer] || (await_d[peer] && !recent_q[peer]);
        recent_d[peer]  = 1'b0;
      end

      up_d[peer] = active_d[peer] && !request_d[peer] && !await_d[peer] && !need_d[peer] &&
          !restart_d[peer] && !conf_due_d[peer];
      if (up_d[peer]) begin
        kept_d[peer]  = 1'b1;
        dirty_d[peer] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        epoch_q[peer]    <= '0;
        their_id_q[peer] <= '0;
        prev_id_q[peer] <= '0;
      end else begin
        epoch_q[peer]    <= epoch_d;
        their_id_q[peer] <= their_id_d;
        prev_id_q[peer] <= prev_id_d;
      end
    end

    assign pair_o[peer].up    = up_q[peer];
    assign pair_o[peer].epoch = epoch_q[peer];

    `THR_ASSERT(up_needs_active, up_q[peer] |-> active_q[peer])
    `THR_ASSERT(restart_only_down, restart_q[peer] |-> !up_q[peer])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= '0;
      kept_q       <= '0;
      dirty_q      <= '0;
      request_q    <= '0;
      await_q      <= '0;
      need_q       <= '0;
      answered_q   <= '0;
      restart_q    <= '0;
      up_q         <= '0;
      req_due_q    <= '0;
      ack_due_q    <= '0;
      conf_due_q   <= '0;
      reconf_due_q <= '0;
      recent_q     <= '0;
      id_valid_q   <= '0;
      prev_valid_q <= '0;
    end else begin
      active_q     <= active_d;
      kept_q       <= kept_d;
      dirty_q      <= dirty_d;
      request_q    <= request_d;
      await_q      <= await_d;
      need_q       <= need_d;
      answered_q   <= answered_d;
      restart_q    <= restart_d;
      up_q         <= up_d;
      req_due_q    <= req_due_d;
      ack_due_q    <= ack_due_d;
      conf_due_q   <= conf_due_d;
      reconf_due_q <= reconf_due_d;
      recent_q     <= recent_d;
      id_valid_q   <= id_valid_d;
      prev_valid_q <= prev_valid_d;
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(rs_tx_handshake, rs_tx_valid_o, rs_tx_ready_i, rs_tx_o)
  `THR_ASSERT_HANDSHAKE(send_restart_handshake, send_restart_valid_o, send_restart_ready_i,
                        send_restart_peer_o)
  `THR_ASSERT_HANDSHAKE(rx_restart_handshake, rx_restart_valid_o, rx_restart_ready_i,
                        rx_restart_peer_o)
  `THR_ASSERT(restart_peer_pending, rst_busy_q |-> restart_q[rst_peer_q])
  `THR_ASSERT(up_means_kept, (up_q & ~kept_q) == '0)
  `THR_ASSERT(no_second_request, !(resync_req_valid_i && sw_valid_q && !sw_take))
  `THR_ASSERT(dirty_only_kept, (dirty_q & ~kept_q) == '0)
  `THR_COVER(crossing_requests, msg_hit && msg_q.ptype == PKT_RS_REQ && request_q[msg_q.peer])
  `THR_COVER(repeat_request, msg_hit && msg_q.ptype == PKT_RS_REQ && msg_repeat)
  `THR_COVER(stale_request, msg_hit && msg_q.ptype == PKT_RS_REQ && msg_stale && !msg_repeat)
  `THR_COVER(restart_on_request, msg_hit && action.restart)
  `THR_COVER(wait_for_peer_request, msg_hit && action.need)
  `THR_COVER(request_deferred, msg_hit && msg_q.ptype == PKT_RS_REQ && msg_defer)
  `THR_COVER(awaiting_answer_moved, msg_hit && action.moved)
  `THR_COVER(software_restart, sw_take && dirty_q[sw_peer_q])
  `THR_COVER(software_held, sw_valid_q && !sw_take)
  // verilator lint_on SYNCASYNCNET

endmodule
