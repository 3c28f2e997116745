`include "thr_assert.svh"

module thr_tclose_build
  import thr_pkg::*;
#(
    parameter int unsigned READ_DEPTH = 8,
    parameter int unsigned RESEND_W   = 16
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          init_done_i,
    input logic      [    WIRE_EP_W-1:0] local_ep_i,
    input thr_pair_t [NUM_ENDPOINTS-1:0] pair_i,
    input logic      [NUM_ENDPOINTS-1:0] restarting_i,
    input logic      [NUM_ENDPOINTS-1:0] sub_mask_i,
    input logic      [     RESEND_W-1:0] resend_i,

    // changes and tick markers from the send contexts
    input logic                chg_valid_i,
    input logic [STREAM_W-1:0] chg_stream_i,
    input logic                mark_valid_i,
    input logic [  TICK_W-1:0] mark_tick_i,

    // acknowledgments seen by the receive side
    input logic                              tc_acked_valid_i,
    input logic          [         EP_W-1:0] tc_acked_ep_i,
    input logic          [       TICK_W-1:0] tc_acked_tick_i,
    input thr_tick_opt_t [NUM_ENDPOINTS-1:0] tc_newest_i,

    // sequence reads
    output logic                seq_rd_valid_o,
    input  logic                seq_rd_ready_i,
    output logic [STREAM_W-1:0] seq_rd_stream_o,
    output logic [  TICK_W-1:0] seq_rd_tick_o,
    output logic                seq_rd_busy_o,
    input  logic                seq_rsp_valid_i,
    input  logic [   SEQ_W-1:0] seq_rsp_seq_i,

    // finished packets to the link
    output logic                              valid_o,
    output logic          [       FLIT_W-1:0] hdr_o,
    output logic          [     NFLITS_W-1:0] nflits_o,
    output logic          [       FLIT_W-1:0] flit_o,
    output logic          [         EP_W-1:0] dst_o,
    output thr_tick_opt_t                     carried_o,
    input  logic          [              1:0] index_i,
    input  logic                              start_i,
    input  logic                              done_i,
    output logic          [NUM_ENDPOINTS-1:0] pending_o
);

  localparam int unsigned NumBuffers = 2;
  localparam int unsigned SlotW = $clog2(TC_SEQS_PER_FLIT);
  localparam int unsigned FlitIndexW = $clog2(MAX_TC_FLITS);
  localparam int unsigned CountW = $clog2(NUM_CORES + 1);
  localparam int unsigned ReadCountW = $clog2(READ_DEPTH + 1);

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_READY
  } buf_state_e;

  typedef struct packed {
    logic                  buffer;
    logic [FlitIndexW-1:0] flit;
    logic [SlotW-1:0]      slot;
    logic                  last;
  } read_tag_t;

  // per-endpoint state
  logic          [    NUM_CORES-1:0] changed_acked_q[NUM_ENDPOINTS];
  logic          [    NUM_CORES-1:0] changed_acked_d[NUM_ENDPOINTS];
  logic          [    NUM_CORES-1:0] changed_built_q[NUM_ENDPOINTS];
  logic          [    NUM_CORES-1:0] changed_built_d[NUM_ENDPOINTS];
  logic          [    NUM_CORES-1:0] changed_mark_q [NUM_ENDPOINTS];
  logic          [    NUM_CORES-1:0] changed_mark_d [NUM_ENDPOINTS];
  logic          [       TICK_W-1:0] built_tick_q   [NUM_ENDPOINTS];
  logic          [       TICK_W-1:0] built_tick_d   [NUM_ENDPOINTS];
  logic          [     RESEND_W-1:0] timer_q        [NUM_ENDPOINTS];
  logic          [     RESEND_W-1:0] timer_d        [NUM_ENDPOINTS];
  logic          [NUM_ENDPOINTS-1:0] built_q;
  logic          [NUM_ENDPOINTS-1:0] built_d;
  logic          [NUM_ENDPOINTS-1:0] acked_q;
  logic          [NUM_ENDPOINTS-1:0] acked_d;
  logic          [NUM_ENDPOINTS-1:0] new_due_q;
  logic          [NUM_ENDPOINTS-1:0] new_due_d;
  logic          [NUM_ENDPOINTS-1:0] resend_due_q;
  logic          [NUM_ENDPOINTS-1:0] resend_due_d;
  logic          [NUM_ENDPOINTS-1:0] armed_q;
  logic          [NUM_ENDPOINTS-1:0] armed_d;
  logic          [NUM_ENDPOINTS-1:0] current_q;
  logic          [NUM_ENDPOINTS-1:0] current_d;
  logic          [NUM_ENDPOINTS-1:0] load_q;
  logic          [NUM_ENDPOINTS-1:0] load_d;
  logic          [NUM_ENDPOINTS-1:0] expired_q;
  logic          [NUM_ENDPOINTS-1:0] expired_d;
  logic          [       TICK_W-1:0] mark_tick_q;

  // buffers
  buf_state_e                        buf_state_q    [   NumBuffers];
  logic          [         EP_W-1:0] buf_ep_q       [   NumBuffers];
  logic          [       TICK_W-1:0] buf_tick_q     [   NumBuffers];
  logic          [    NUM_CORES-1:0] buf_mask_q     [   NumBuffers];
  logic          [     NFLITS_W-1:0] buf_nflits_q   [   NumBuffers];
  logic                              buf_done_q     [   NumBuffers];
  logic          [        CRC_W-1:0] buf_crc_q      [   NumBuffers];
  logic          [       FLIT_W-1:0] buf_hdr_q      [   NumBuffers];
  thr_tick_opt_t                     buf_carried_q  [   NumBuffers];
  logic                              buf_drop_q     [   NumBuffers];
  logic          [      EPOCH_W-1:0] buf_epoch_q    [   NumBuffers];
  logic          [NUM_ENDPOINTS-1:0] buf_onehot_q   [   NumBuffers];
  logic          [   NumBuffers-1:0] buf_held;
  logic          [   NumBuffers-1:0] buf_offer;
  logic          [   NumBuffers-1:0] buf_restarted;
  logic          [NUM_ENDPOINTS-1:0] restart_dropped;
  logic                              drop_free;
  logic          [       FLIT_W-1:0] buf_flit_q     [   NumBuffers] [MAX_TC_FLITS];
  logic                              wr_ptr_q;
  logic                              fin_ptr_q;
  logic                              send_ptr_q;

  // endpoint pick
  logic          [NUM_ENDPOINTS-1:0] next_from_q;
  logic          [NUM_ENDPOINTS-1:0] next_from;
  logic          [NUM_ENDPOINTS-1:0] answered_onehot;
  logic          [NUM_ENDPOINTS-1:0] new_onehot;
  logic          [NUM_ENDPOINTS-1:0] rebuild_onehot;
  logic                              any_answered;
  logic                              any_new;
  logic                              any_rebuild;
  logic                              pick;
  logic          [         EP_W-1:0] pick_ep;
  logic          [NUM_ENDPOINTS-1:0] pick_onehot;
  logic                              pick_first;
  logic          [    NUM_CORES-1:0] pick_mask;
  logic          [       TICK_W-1:0] pick_built_tick;
  logic          [      EPOCH_W-1:0] pick_epoch;
  logic          [       CountW-1:0] pick_count;
  logic          [     NFLITS_W-1:0] pick_nflits;
  logic                              req_busy_q;

  // New tick-closes to peers that acknowledged their last one go first, then the other new ones,
  // then rebuilds. No build starts for a pair that is restarting, because its send contexts may
  // not all have been rewritten yet. A peer that never acknowledges lists every changed core in each build, so its
  // builds and rebuilds would otherwise hold back the tick-closes of the peers that answer.
  // A rebuild is started only for an endpoint in sub_mask whose built tick is the newest marked
  // one, because the contexts answer exactly only for a tick that at most one marker has passed.
  logic          [NUM_ENDPOINTS-1:0] due_new;
  logic          [NUM_ENDPOINTS-1:0] due_answered;
  logic          [NUM_ENDPOINTS-1:0] due_rebuild;

  assign due_new = new_due_q & ~restarting_i;
  assign due_answered = due_new & (acked_q | ~built_q);
  assign due_rebuild = resend_due_q & ~(load_q & expired_q) & current_q & sub_mask_i
                       & ~restarting_i;

  // The three classes are picked side by side and the class is chosen last, so that the
  // class test is not in front of the round robin. Every answered build is also a new one.
  function automatic logic [NUM_ENDPOINTS-1:0] rr_first(input logic [NUM_ENDPOINTS-1:0] req,
                                                        input logic [NUM_ENDPOINTS-1:0] from);
    logic [2*NUM_ENDPOINTS-1:0] order;
    logic [2*NUM_ENDPOINTS-1:0] below;
    logic [2*NUM_ENDPOINTS-1:0] lowest;
    order = {req, req & from};
    below = order << 1;
    for (int unsigned span = 1; span < 2 * NUM_ENDPOINTS; span *= 2) begin
      below |= below << span;
    end
    lowest = order & ~below;
    return lowest[NUM_ENDPOINTS-1:0] | lowest[2*NUM_ENDPOINTS-1:NUM_ENDPOINTS];
  endfunction

  assign answered_onehot = rr_first(due_answered, next_from_q);
  assign new_onehot = rr_first(due_new, next_from_q);
  assign rebuild_onehot = rr_first(due_rebuild, next_from_q);
  assign any_answered = due_answered != '0;
  assign any_new = due_new != '0;
  assign any_rebuild = due_rebuild != '0;
  assign pick_onehot = any_answered ? answered_onehot : any_new ? new_onehot : rebuild_onehot;
  assign pick_first = any_new;
  assign pick = init_done_i && !req_busy_q && (buf_state_q[wr_ptr_q] == BUF_FREE)
                && (any_new || any_rebuild);

  // the mask, built tick and epoch of the pick are selected by the one-hot pick, not by its index
  always_comb begin
    pick_ep = '0;
    pick_mask = '0;
    pick_built_tick = '0;
    pick_epoch = '0;
    for (int e = 0; e < NUM_ENDPOINTS; e++) begin
      pick_ep |= pick_onehot[e] ? EP_W'(e) : '0;
      pick_mask |= pick_onehot[e] ? changed_acked_q[e] : '0;
      pick_built_tick |= pick_onehot[e] ? built_tick_q[e] : '0;
      pick_epoch |= pick_onehot[e] ? pair_i[e].epoch : '0;
    end
  end

  // The round robin starts from a register of the endpoints above the last pick, so no
  // decoder is in front of the search. After a pick of the last endpoint it is empty, which
  // the search takes as a start at endpoint 0.
  always_comb begin
    next_from = pick_onehot << 1;
    for (int unsigned span = 1; span < NUM_ENDPOINTS; span *= 2) begin
      next_from |= next_from << span;
    end
  end

  // whether the pick lists a core, from the one-hot pick rather than through the mask mux
  logic [NUM_ENDPOINTS-1:0] lists_cores;
  logic                     pick_lists;

  always_comb begin
    for (int e = 0; e < NUM_ENDPOINTS; e++) begin
      lists_cores[e] = changed_acked_q[e] != '0;
    end
  end

  assign pick_lists = (pick_onehot & lists_cores) != '0;

  // Tick, flit count and the done flag of an empty build are written a cycle after the pick
  // from registered copies, so they are not chained behind the endpoint pick. A first build has
  // copied its tick into the endpoint's built tick by then.
  logic                 start_valid_q;
  logic                 start_buffer_q;
  logic [     EP_W-1:0] start_ep_q;
  logic [NUM_CORES-1:0] start_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q  <= 1'b0;
      start_buffer_q <= 1'b0;
      start_ep_q     <= '0;
      start_mask_q   <= '0;
    end else begin
      start_valid_q <= pick;
      if (pick) begin
        start_buffer_q <= wr_ptr_q;
        start_ep_q     <= pick_ep;
        start_mask_q   <= pick_mask;
      end
    end
  end

  always_comb begin
    pick_count = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      pick_count = pick_count + CountW'(start_mask_q[c]);
    end
  end

  assign pick_nflits = NFLITS_W'((pick_count + CountW'(TC_SEQS_PER_FLIT - 1)) >> SlotW);

  // sequence reads, one listed core per cycle
  logic        [ NUM_CORES-1:0] req_mask_q;
  logic        [      EP_W-1:0] req_ep_q;
  logic        [    TICK_W-1:0] req_tick_q;
  logic                         req_buffer_q;
  logic        [    CountW-1:0] req_index_q;
  logic                         req_rebuild_q;
  logic                         req_cut_q;
  logic                         req_cut;
  logic        [    CORE_W-1:0] req_core;
  logic        [ NUM_CORES-1:0] req_rest;
  logic                         read_take;
  logic                         tag_push_ready;
  logic                         tag_valid;
  read_tag_t                    tag_push;
  read_tag_t                    tag_head;
  logic        [ReadCountW-1:0] tag_count;
  thr_stream_t                  req_stream;

  always_comb begin
    req_core = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      if (req_mask_q[c]) begin
        req_core = CORE_W'(c);
      end
    end
  end

  assign req_rest = req_mask_q & ~(NUM_CORES'(1) << req_core);
  assign req_stream.core = req_core;
  assign req_stream.ep = req_ep_q;
  assign seq_rd_valid_o = req_busy_q && tag_push_ready;
  assign seq_rd_stream_o = req_stream;
  assign seq_rd_tick_o = req_tick_q;
  assign seq_rd_busy_o = req_busy_q;
  assign read_take = seq_rd_valid_o && seq_rd_ready_i;

  assign tag_push.buffer = req_buffer_q;
  assign tag_push.flit = FlitIndexW'(req_index_q >> SlotW);
  assign tag_push.slot = SlotW'(req_index_q);
  assign tag_push.last = (req_rest == '0) || req_cut_q;

  // A rebuild still reading when a new tick-close for its endpoint becomes due is superseded by
  // that build, and one for an endpoint that has left sub_mask is not wanted. Its next read is
  // made its last and the buffer is dropped unsent, so that the first builds of the other peers
  // do not wait behind the rest of its reads.
  assign req_cut = req_busy_q && req_rebuild_q && !req_cut_q
                   && (new_due_q[req_ep_q] || !sub_mask_i[req_ep_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_busy_q    <= 1'b0;
      req_mask_q    <= '0;
      req_ep_q      <= '0;
      req_tick_q    <= '0;
      req_buffer_q  <= 1'b0;
      req_index_q   <= '0;
      req_rebuild_q <= 1'b0;
      req_cut_q     <= 1'b0;
      next_from_q   <= '1;
    end else if (pick) begin
      req_busy_q    <= pick_lists;
      req_mask_q    <= pick_mask;
      req_ep_q      <= pick_ep;
      req_rebuild_q <= !pick_first;
      req_cut_q     <= 1'b0;
      // the tick the build is for, so that the contexts can answer for that tick
      req_tick_q    <= pick_first ? mark_tick_q : pick_built_tick;
      req_buffer_q  <= wr_ptr_q;
      req_index_q   <= '0;
      next_from_q   <= next_from;
    end else begin
      if (req_cut) begin
        req_cut_q <= 1'b1;
      end
      if (read_take) begin
        req_busy_q  <= (req_rest != '0) && !req_cut_q;
        req_mask_q  <= req_rest;
        req_index_q <= req_index_q + 1'b1;
      end
    end
  end

  // Responses carry no ready, so a read is issued only with room for its tag.
  thr_fifo #(
      .WIDTH($bits(read_tag_t)),
      .DEPTH(READ_DEPTH)
  ) u_read_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(read_take),
      .push_ready_o(tag_push_ready),
      .push_data_i (tag_push),
      .pop_valid_o (tag_valid),
      .pop_ready_i (seq_rsp_valid_i),
      .pop_data_o  (tag_head),
      .count_o     (tag_count)
  );

  // payload assembly
  // The response is registered with its tag before the insert, and a closed flit is
  // registered again before its CRC step, so the step starts from flops.
  logic                   rsp_valid_q;
  logic      [ SEQ_W-1:0] rsp_seq_q;
  read_tag_t              rsp_tag_q;
  logic      [FLIT_W-1:0] flit_q;
  logic      [FLIT_W-1:0] flit_next;
  logic                   flit_close;
  logic      [ CRC_W-1:0] flit_crc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_seq_q   <= '0;
      rsp_tag_q   <= '0;
    end else begin
      rsp_valid_q <= seq_rsp_valid_i;
      if (seq_rsp_valid_i) begin
        rsp_seq_q <= seq_rsp_seq_i;
        rsp_tag_q <= tag_head;
      end
    end
  end

  always_comb begin
    flit_next = flit_q;
    for (int j = 0; j < TC_SEQS_PER_FLIT; j++) begin
      if (rsp_tag_q.slot == SlotW'(j)) begin
        flit_next[SEQ_W*j+:SEQ_W] = rsp_seq_q;
      end
    end
  end

  assign flit_close = rsp_valid_q && ((rsp_tag_q.slot == '1) || rsp_tag_q.last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_q <= '0;
    end else if (flit_close) begin
      flit_q <= '0;
    end else if (rsp_valid_q) begin
      flit_q <= flit_next;
    end
  end

  // a closed flit takes its CRC step in the next cycle
  logic                  closed_valid_q;
  logic [    FLIT_W-1:0] closed_flit_q;
  logic                  closed_buffer_q;
  logic [FlitIndexW-1:0] closed_index_q;
  logic                  closed_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_valid_q  <= 1'b0;
      closed_buffer_q <= 1'b0;
      closed_index_q  <= '0;
      closed_last_q   <= 1'b0;
    end else begin
      closed_valid_q <= flit_close;
      if (flit_close) begin
        closed_buffer_q <= rsp_tag_q.buffer;
        closed_index_q  <= rsp_tag_q.flit;
        closed_last_q   <= rsp_tag_q.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (flit_close) begin
      closed_flit_q <= flit_next;
    end
  end

  // Jobs close their flits in order, so one running register feeds the step and the
  // result moves to the job's buffer with its last flit.
  logic [CRC_W-1:0] running_crc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_crc_q <= '1;
    end else if (closed_valid_q) begin
      running_crc_q <= closed_last_q ? '1 : flit_crc;
    end
  end

  thr_crc32_step #(
      .BYTES(FLIT_BYTES)
  ) u_flit_crc (
      .crc_i (running_crc_q),
      .data_i(closed_flit_q),
      .crc_o (flit_crc)
  );

  // header finish
  logic                         finish;
  thr_ctrl_hdr_t                fin_hdr;
  thr_tclose_body_t             fin_body;
  thr_tick_opt_t                fin_newest;
  logic             [CRC_W-1:0] fin_crc;

  assign finish = (buf_state_q[fin_ptr_q] == BUF_FILL) && buf_done_q[fin_ptr_q];
  assign fin_newest = tc_newest_i[buf_ep_q[fin_ptr_q]];

  always_comb begin
    fin_body             = '0;
    fin_body.nflits      = buf_nflits_q[fin_ptr_q];
    fin_body.mask        = MAX_CORES'(buf_mask_q[fin_ptr_q]);
    fin_body.tick        = buf_tick_q[fin_ptr_q];
    fin_hdr              = '0;
    fin_hdr.ptype        = PKT_TCLOSE;
    fin_hdr.dst          = WIRE_EP_W'(buf_ep_q[fin_ptr_q]);
    fin_hdr.src          = local_ep_i;
    fin_hdr.epoch        = pair_i[buf_ep_q[fin_ptr_q]].epoch;
    fin_hdr.tc_ack_valid = fin_newest.valid;
    fin_hdr.tc_ack_tick  = fin_newest.tick;
    fin_hdr.body         = CTRL_BODY_W'(fin_body);
  end

  thr_crc32_step #(
      .BYTES(HDR_CRC_BYTES)
  ) u_hdr_crc (
      .crc_i (buf_crc_q[fin_ptr_q]),
      .data_i(fin_hdr[8*HDR_CRC_BYTES-1:0]),
      .crc_o (fin_crc)
  );

  // buffer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= 1'b0;
      fin_ptr_q  <= 1'b0;
      send_ptr_q <= 1'b0;
      for (int b = 0; b < NumBuffers; b++) begin
        buf_state_q[b]  <= BUF_FREE;
        buf_done_q[b]   <= 1'b0;
        buf_ep_q[b]     <= '0;
        buf_tick_q[b]   <= '0;
        buf_mask_q[b]   <= '0;
        buf_nflits_q[b] <= '0;
        buf_crc_q[b]    <= '1;
        buf_drop_q[b]   <= 1'b0;
        buf_epoch_q[b]  <= '0;
        buf_onehot_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < NumBuffers; b++) begin
        if (buf_restarted[b]) begin
          buf_drop_q[b] <= 1'b1;
        end
      end
      if (pick) begin
        buf_state_q[wr_ptr_q]  <= BUF_FILL;
        buf_done_q[wr_ptr_q]   <= 1'b0;
        buf_ep_q[wr_ptr_q]     <= pick_ep;
        buf_onehot_q[wr_ptr_q] <= pick_onehot;
        buf_mask_q[wr_ptr_q]   <= pick_mask;
        buf_nflits_q[wr_ptr_q] <= '0;
        buf_crc_q[wr_ptr_q]    <= '1;
        buf_drop_q[wr_ptr_q]   <= 1'b0;
        buf_epoch_q[wr_ptr_q]  <= pick_epoch;
        wr_ptr_q               <= !wr_ptr_q;
      end
      if (req_cut) begin
        buf_drop_q[req_buffer_q] <= 1'b1;
      end
      if (start_valid_q) begin
        buf_tick_q[start_buffer_q]   <= built_tick_q[start_ep_q];
        buf_nflits_q[start_buffer_q] <= pick_nflits;
        buf_done_q[start_buffer_q]   <= start_mask_q == '0;
      end
      if (closed_valid_q && closed_last_q) begin
        buf_crc_q[closed_buffer_q]  <= flit_crc;
        buf_done_q[closed_buffer_q] <= 1'b1;
      end
      if (finish) begin
        buf_state_q[fin_ptr_q] <= BUF_READY;
        fin_ptr_q              <= !fin_ptr_q;
      end
      if (done_i || drop_free) begin
        buf_state_q[send_ptr_q] <= BUF_FREE;
        send_ptr_q              <= !send_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (closed_valid_q) begin
      buf_flit_q[closed_buffer_q][closed_index_q] <= closed_flit_q;
    end
    if (finish) begin
      buf_hdr_q[fin_ptr_q]                  <= fin_hdr;
      buf_carried_q[fin_ptr_q]              <= fin_newest;
      buf_hdr_q[fin_ptr_q][FLIT_W-1-:CRC_W] <= ~fin_crc;
    end
  end

  // the buffer at the send pointer from its start to its last flit
  logic sending_q;
  logic sending;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
    end else begin
      sending_q <= sending && !done_i;
    end
  end

  assign sending = sending_q || start_i;

  // A build or finished tick-close of a pair that restarts holds old-run sequences, so it is
  // dropped unsent and its resend timer is started. The tick-close is built again from the new
  // run's sequences once the restart has rewritten them. One that has started to leave goes out
  // whole. The restart is looked up for both buffers through their one-hot endpoints, and the
  // send pointer picks between the two only at the end, because valid_o feeds the grant.
  always_comb begin
    restart_dropped = '0;
    for (int b = 0; b < NumBuffers; b++) begin
      buf_held[b] = (restarting_i & buf_onehot_q[b]) != '0;
      buf_offer[b] = (buf_state_q[b] == BUF_READY) && !buf_drop_q[b]
                     && (!buf_held[b] || (sending_q && (send_ptr_q == 1'(b))));
      buf_restarted[b] = (buf_state_q[b] != BUF_FREE) && !buf_drop_q[b]
                         && !(sending && (send_ptr_q == 1'(b)))
                         && (buf_held[b] || (pair_i[buf_ep_q[b]].epoch != buf_epoch_q[b]));
      restart_dropped |= buf_restarted[b] ? buf_onehot_q[b] : '0;
    end
  end

  // to the link, a dropped build is freed in its turn, and none starts once its pair restarts
  assign drop_free = (buf_state_q[send_ptr_q] == BUF_READY) && buf_drop_q[send_ptr_q];
  assign valid_o = buf_offer[send_ptr_q];
  assign hdr_o = buf_hdr_q[send_ptr_q];
  assign nflits_o = buf_nflits_q[send_ptr_q];
  assign dst_o = buf_ep_q[send_ptr_q];
  assign carried_o = buf_carried_q[send_ptr_q];
  assign flit_o = buf_flit_q[send_ptr_q][FlitIndexW'(index_i)];

  always_comb begin
    pending_o = '0;
    for (int b = 0; b < NumBuffers; b++) begin
      if ((buf_state_q[b] != BUF_FREE) && !buf_drop_q[b]) begin
        pending_o |= buf_onehot_q[b];
      end
    end
  end

  // masks, built ticks and resend timers
  thr_stream_t              chg;
  logic        [CORE_W-1:0] chg_core;
  logic        [  EP_W-1:0] chg_ep;

  assign chg = thr_stream_t'(chg_stream_i);
  assign chg_core = chg.core;
  assign chg_ep = chg.ep;

  // The resend timer is loaded one cycle after its copy starts or its build is dropped, so that
  // the grant does not fan out into every timer. It is loaded one short to keep the period.
  // A load is void when the endpoint's acknowledgment or first build came in the cycle of the
  // copy, and an expiry in that cycle is taken back, as the copy would have restarted the timer.
  logic [     RESEND_W-1:0] resend_less_q;
  logic [NUM_ENDPOINTS-1:0] first_picked;

  assign load_d = (resend_i != '0)
                  ? ((start_i ? buf_onehot_q[send_ptr_q] : '0) | restart_dropped) : '0;

  always_comb begin
    for (int e = 0; e < NUM_ENDPOINTS; e++) begin
      first_picked[e] = start_valid_q && !req_rebuild_q && (start_ep_q == EP_W'(e));
    end
  end

  // The masks hold the cores changed since the newest acknowledged tick-close (acked), since
  // the marker of the newest built tick (built) and since the newest marker (mark). A first
  // build reads as of its marker, so it takes the mark mask as its built mask, and a close
  // made after that marker stays pending until a newer build is acknowledged. Only an
  // acknowledgment of the newest build copies the built mask into the acked mask.
  always_comb begin
    for (int e = 0; e < NUM_ENDPOINTS; e++) begin
      changed_acked_d[e] = changed_acked_q[e];
      changed_built_d[e] = changed_built_q[e];
      changed_mark_d[e]  = changed_mark_q[e];
      built_tick_d[e]    = built_tick_q[e];
      timer_d[e]         = timer_q[e];
      built_d[e]         = built_q[e];
      acked_d[e]         = acked_q[e];
      new_due_d[e]       = new_due_q[e];
      resend_due_d[e]    = resend_due_q[e];
      armed_d[e]         = armed_q[e];
      current_d[e]       = current_q[e];
      expired_d[e]       = 1'b0;

      // resend timer
      if (load_q[e] && !acked_q[e] && !first_picked[e]) begin
        armed_d[e] = 1'b1;
        timer_d[e] = resend_less_q;
      end else if (armed_q[e]) begin
        if (timer_q[e] == '0) begin
          armed_d[e]      = 1'b0;
          resend_due_d[e] = 1'b1;
          expired_d[e]    = !resend_due_q[e];
        end else begin
          timer_d[e] = timer_q[e] - 1'b1;
        end
      end
      if (load_q[e] && expired_q[e]) begin
        resend_due_d[e] = 1'b0;
      end

      // acknowledgment of the newest build
      if (tc_acked_valid_i && (tc_acked_ep_i == EP_W'(e)) && built_q[e] &&
          (tc_acked_tick_i == built_tick_q[e])) begin
        changed_acked_d[e] = changed_built_q[e];
        acked_d[e]         = 1'b1;
        armed_d[e]         = 1'b0;
        resend_due_d[e]    = 1'b0;
      end

      // build started
      if (pick && pick_onehot[e]) begin
        resend_due_d[e] = 1'b0;
        if (pick_first) begin
          new_due_d[e]       = 1'b0;
          changed_built_d[e] = changed_mark_q[e];
          built_tick_d[e]    = mark_tick_q;
          built_d[e]         = 1'b1;
          acked_d[e]         = 1'b0;
          armed_d[e]         = 1'b0;
          current_d[e]       = 1'b1;
        end
      end

      // new tick
      if (mark_valid_i && sub_mask_i[e]) begin
        new_due_d[e] = 1'b1;
      end
      if (mark_valid_i) begin
        current_d[e]      = 1'b0;
        changed_mark_d[e] = '0;
      end

      // changed core, set wins over clear and copy
      if (chg_valid_i && (chg_ep == EP_W'(e))) begin
        changed_acked_d[e][chg_core] = 1'b1;
        changed_built_d[e][chg_core] = 1'b1;
        changed_mark_d[e][chg_core]  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NUM_ENDPOINTS; e++) begin
        changed_acked_q[e] <= '0;
        changed_built_q[e] <= '0;
        changed_mark_q[e]  <= '0;
        built_tick_q[e]    <= '0;
        timer_q[e]         <= '0;
      end
      built_q      <= '0;
      acked_q      <= '0;
      new_due_q    <= '0;
      resend_due_q <= '0;
      armed_q      <= '0;
      current_q    <= '0;
      load_q       <= '0;
      expired_q    <= '0;
      resend_less_q <= '0;
      mark_tick_q  <= '0;
    end else begin
      changed_acked_q <= changed_acked_d;
      changed_built_q <= changed_built_d;
      changed_mark_q  <= changed_mark_d;
      built_tick_q    <= built_tick_d;
      timer_q         <= timer_d;
      built_q         <= built_d;
      acked_q         <= acked_d;
      new_due_q       <= new_due_d;
      resend_due_q    <= resend_due_d;
      armed_q         <= armed_d;
      current_q       <= current_d;
      load_q          <= load_d;
      expired_q       <= expired_d;
      resend_less_q   <= resend_i - 1'b1;
      if (mark_valid_i) begin
        mark_tick_q <= mark_tick_i;
      end
    end
  end

  // checks
  logic masks_nested;
  logic marked_nested;

  always_comb begin
    masks_nested  = 1'b1;
    marked_nested = 1'b1;
    for (int e = 0; e < NUM_ENDPOINTS; e++) begin
      if ((changed_built_q[e] & ~changed_acked_q[e]) != '0) begin
        masks_nested = 1'b0;
      end
      if ((changed_mark_q[e] & ~changed_built_q[e]) != '0) begin
        marked_nested = 1'b0;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(seq_rd_handshake, seq_rd_valid_o, seq_rd_ready_i, seq_rd_stream_o)
  `THR_ASSERT(response_expected, seq_rsp_valid_i |-> tag_valid)
  `THR_ASSERT(start_when_ready, start_i |-> valid_o)
  `THR_ASSERT(done_when_ready, done_i |-> valid_o)
  `THR_ASSERT(chg_core_range, chg_valid_i |-> 32'(chg_core) < NUM_CORES)
  `THR_ASSERT(built_within_acked, masks_nested)
  `THR_ASSERT(marked_within_built, marked_nested)
  `THR_ASSERT(started_before_finish, start_valid_q |-> !(finish && start_buffer_q == fin_ptr_q))
  `THR_ASSERT(start_before_last_flit,
              start_valid_q && closed_valid_q |-> closed_buffer_q != start_buffer_q)
  `THR_COVER(both_buffers_busy, buf_state_q[0] != BUF_FREE && buf_state_q[1] != BUF_FREE)
  `THR_COVER(read_tags_full, tag_count == ReadCountW'(READ_DEPTH))
  `THR_ASSERT(cut_only_rebuild, req_cut_q |-> req_rebuild_q)
  `THR_ASSERT(pick_lists_exact, pick |-> pick_lists == (pick_mask != '0))
  `THR_ASSERT(dropped_never_sent, start_i |-> !buf_drop_q[send_ptr_q])
  `THR_ASSERT(armed_unacked, (armed_q & acked_q) == '0)
  `THR_ASSERT(onehot_of_buffer0,
              buf_state_q[0] != BUF_FREE |-> buf_onehot_q[0] == NUM_ENDPOINTS'(1) << buf_ep_q[0])
  `THR_ASSERT(onehot_of_buffer1,
              buf_state_q[1] != BUF_FREE |-> buf_onehot_q[1] == NUM_ENDPOINTS'(1) << buf_ep_q[1])
  `THR_COVER(rebuild_started, pick && !pick_first)
  `THR_COVER(rebuild_cut, req_cut)
  `THR_COVER(dropped_build_freed, drop_free)
  `THR_COVER(build_cut_by_restart, buf_restarted != '0)
  `THR_COVER(ready_dropped_by_restart, (buf_state_q[0] == BUF_READY && buf_restarted[0])
                                       || (buf_state_q[1] == BUF_READY && buf_restarted[1]))
  `THR_COVER(pick_held_by_restart, (new_due_q & restarting_i) != '0)
  `THR_COVER(
      old_ack_ignored,
      tc_acked_valid_i && built_q[tc_acked_ep_i] && tc_acked_tick_i != built_tick_q[tc_acked_ep_i])
  // verilator lint_on SYNCASYNCNET

endmodule
