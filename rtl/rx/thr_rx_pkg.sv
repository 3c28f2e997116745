package thr_rx_pkg;
  import thr_pkg::*;

  parameter int unsigned ACK_COUNT_W = 4;
  parameter int unsigned AHEAD_W = 6;
  parameter int unsigned LEN_W = 4;
  parameter int unsigned LISTED_W = 6;
  parameter int unsigned NAK_TIME_W = 16;
  parameter int unsigned RECEIVED_W = WINDOW - 1;
  parameter int unsigned DIST_W = $clog2(WINDOW);
  parameter int unsigned TC_ROW_W = $clog2(MAX_TC_FLITS);
  parameter int unsigned TC_WORDS = NUM_ENDPOINTS * MAX_TC_FLITS;
  parameter int unsigned TC_ADDR_W = EP_W + TC_ROW_W;
  parameter int unsigned SLOT_SEQS = MAX_CORES;

  // receive context, one RAM word
  typedef struct packed {
    logic [SEQ_W-1:0]       expected;
    logic [RECEIVED_W-1:0]  received;
    logic [SEQ_W-1:0]       required;
    logic                   refused_valid;
    logic [TICK_W-1:0]      refused_tick;
    logic [ACK_COUNT_W-1:0] sack_count;
    logic                   nak_valid;
    logic [SEQ_W-1:0]       nak_seq;
    logic [NAK_TIME_W-1:0]  nak_time;
    logic                   lost;
    logic                   lost_wait;
  } thr_rx_ctx_t;

  parameter int unsigned CTX_WORD_W = $bits(thr_rx_ctx_t);

  typedef enum logic [2:0] {
    OP_DATA    = 3'd0,
    OP_REQ     = 3'd1,
    OP_BUILD   = 3'd2,
    OP_EVAL    = 3'd3,
    OP_SKIP    = 3'd4,
    OP_RESTART = 3'd5
  } thr_rx_op_e;

  // one context operation
  typedef struct packed {
    thr_rx_op_e           kind;
    logic [RX_CTX_W-1:0]  ctx;
    logic [SEQ_W-1:0]     seq;
    logic [EPOCH_W-1:0]   epoch;
    logic [TICK_W-1:0]    emit_tick;
    logic [NFLITS_W-1:0]  nflits;
    logic [NEVENTS_W-1:0] nevents;
    logic [AHEAD_W-1:0]   ahead_min;
    logic [AHEAD_W-1:0]   ahead_max;
  } thr_rx_op_t;

  typedef enum logic [2:0] {
    DEC_PASS   = 3'd0,
    DEC_EPOCH  = 3'd1,
    DEC_WINDOW = 3'd2,
    DEC_DUP    = 3'd3,
    DEC_CAND   = 3'd4,
    DEC_SKIP   = 3'd5
  } thr_rx_dec_e;

  // header checks, taken when the header flit arrives
  typedef struct packed {
    logic [LEN_W-1:0]    length;
    logic                length_err;
    logic                type_err;
    logic                field_err;
    logic                dest_err;
    logic                source_err;
    logic [LISTED_W-1:0] listed;
  } thr_rx_hdr_check_t;

  // what the drain hands the tick tracker
  typedef struct packed {
    logic [EP_W-1:0]      peer;
    logic [TICK_W-1:0]    tick;
    logic [MAX_CORES-1:0] mask;
    logic                 last;
  } thr_rx_tc_hdr_t;

  typedef struct packed {
    logic [TC_ROW_W-1:0] row;
    logic [FLIT_W-1:0]   data;
    logic                last;
  } thr_rx_tc_row_t;

  // stream-skip from the control drain
  typedef struct packed {
    logic [EP_W-1:0]   peer;
    logic [CORE_W-1:0] core;
    logic [SEQ_W-1:0]  seq;
  } thr_rx_skip_t;

  // a context kept for the piggybacked acknowledgment of its peer
  typedef struct packed {
    logic              valid;
    logic [CORE_W-1:0] core;
    logic [SEQ_W-1:0]  seq;
    logic              clean;
  } thr_rx_offer_t;

  typedef enum logic [1:0] {
    OFFER_ACCEPT  = 2'd0,
    OFFER_SKIP    = 2'd1,
    OFFER_RESTART = 2'd2
  } thr_rx_offer_ev_e;

  // stream entry from the context pipeline to the event streamer
  typedef struct packed {
    logic                 accept;
    logic [NFLITS_W-1:0]  nflits;
    logic [NEVENTS_W-1:0] nevents;
  } thr_rx_stream_t;

  function automatic logic core_in_range(input logic [WIRE_CORE_W-1:0] core);
    return {1'b0, core} < (WIRE_CORE_W + 1)'(NUM_CORES);
  endfunction

  function automatic logic ep_in_range(input logic [WIRE_EP_W-1:0] ep);
    return {1'b0, ep} < (WIRE_EP_W + 1)'(NUM_ENDPOINTS);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the header is decoded in every layout, and each check reads only its own fields
  function automatic thr_rx_hdr_check_t check_header(input logic [FLIT_W-1:0] flit,
                                                     input thr_cfg_t cfg, input logic ctrl_vc);
    thr_data_hdr_t                     data;
    thr_ctrl_hdr_t                     ctrl;
    thr_ack_body_t                     ack_body;
    thr_rnr_body_t                     rnr_body;
    thr_tclose_body_t                  tclose_body;
    thr_resync_body_t                  resync_body;
    thr_skip_body_t                    skip_body;
    // verilator lint_on UNUSEDSIGNAL
    thr_rx_hdr_check_t                 check;
    logic              [MAX_CORES-1:0] core_mask;
    logic              [     EP_W-1:0] src;
    logic                              control;
    data = flit;
    ctrl = flit;
    ack_body = ctrl.body;
    rnr_body = ctrl.body;
    tclose_body = ctrl.body;
    resync_body = ctrl.body;
    skip_body = ctrl.body;
    check = '0;
    core_mask = MAX_CORES'((64'd1 << NUM_CORES) - 64'd1);
    src = data.src[EP_W-1:0];
    check.listed = LISTED_W'($countones(tclose_body.mask));
    control = data.ptype inside {[PKT_SACK : PKT_SKIP_ACK]};

    // length
    check.length = LEN_W'(1);
    if (data.ptype == PKT_DATA) begin
      check.length = LEN_W'(data.nflits) + LEN_W'(1);
      check.length_err = data.nevents == '0 || data.nevents > NEVENTS_W'(MAX_EVENTS) ||
          data.nflits != NFLITS_W'((data.nevents + 1'b1) >> 1);
    end else if (data.ptype == PKT_TCLOSE) begin
      check.length = LEN_W'(tclose_body.nflits) + LEN_W'(1);
      check.length_err = tclose_body.nflits != 3'((check.listed + LISTED_W'(7)) >> 3);
    end

    // type
    check.type_err = ctrl_vc ? !control : data.ptype != PKT_DATA;

    // reserved bits and ranges
    unique case (data.ptype)
      PKT_DATA: begin
        check.field_err = data.reserved != '0 || !core_in_range(data.core) ||
            (data.ack_valid && !core_in_range(data.ack_core));
      end
      PKT_SACK, PKT_NAK: begin
        check.field_err = ack_body.reserved != '0 || !core_in_range(ack_body.core);
      end
      PKT_RNR: check.field_err = rnr_body.reserved != '0;
      PKT_TCLOSE: begin
        check.field_err = tclose_body.reserved != '0 || (tclose_body.mask & ~core_mask) != '0;
      end
      PKT_TC_ACK: check.field_err = ctrl.body != '0;
      PKT_RS_REQ, PKT_RS_ACK, PKT_RS_CONF: check.field_err = resync_body.reserved != '0;
      PKT_SKIP, PKT_SKIP_ACK: begin
        check.field_err = skip_body.reserved != '0 || !core_in_range(skip_body.core);
      end
      default: check.field_err = 1'b0;
    endcase

    check.dest_err   = data.dst != cfg.local_ep;

    // source
    check.source_err = !ep_in_range(data.src);
    if (data.ptype inside {PKT_DATA, PKT_TCLOSE, PKT_SKIP}) begin
      check.source_err = check.source_err || !cfg.peer_mask[src];
    end else if (data.ptype inside {PKT_SACK, PKT_NAK, PKT_RNR, PKT_TC_ACK, PKT_SKIP_ACK}) begin
      check.source_err = check.source_err || !cfg.sub_mask[src];
    end else if (data.ptype inside {PKT_RS_REQ, PKT_RS_ACK, PKT_RS_CONF}) begin
      check.source_err = check.source_err || !(cfg.peer_mask[src] || cfg.sub_mask[src]);
    end
    return check;
  endfunction

  // event delivery ticks of one payload flit, and zero padding
  function automatic logic check_events(
      input logic [FLIT_W-1:0] flit, input logic [NFLITS_W-1:0] index,
      input logic [NEVENTS_W-1:0] nevents, input logic [TICK_W-1:0] emit_tick,
      output logic [AHEAD_W-1:0] ahead_min, output logic [AHEAD_W-1:0] ahead_max);
    thr_event_t              event_word;
    logic       [TICK_W-1:0] ahead;
    logic                    err;
    err = 1'b0;
    ahead_min = '1;
    ahead_max = '0;
    for (int unsigned lane = 0; lane < 2; lane++) begin
      event_word = flit[lane*EVENT_W+:EVENT_W];
      ahead = event_word.tick - emit_tick;
      if ({1'b0, index, 1'(lane)} < {1'b0, nevents}) begin
        err = err || ahead == '0 || ahead > TICK_W'(TICK_AHEAD);
        if (AHEAD_W'(ahead) < ahead_min) ahead_min = AHEAD_W'(ahead);
        if (AHEAD_W'(ahead) > ahead_max) ahead_max = AHEAD_W'(ahead);
      end else begin
        err = err || event_word != '0;
      end
    end
    return err;
  endfunction

  // unused sequence slots of a tick-close payload flit must be zero
  function automatic logic check_tclose_slots(input logic [FLIT_W-1:0] flit,
                                              input logic [NFLITS_W-1:0] index,
                                              input logic [LISTED_W-1:0] listed);
    logic err;
    err = 1'b0;
    for (int unsigned slot = 0; slot < TC_SEQS_PER_FLIT; slot++) begin
      if ({index, 3'(slot)} >= LISTED_W'(listed)) begin
        err = err || flit[slot*SEQ_W+:SEQ_W] != '0;
      end
    end
    return err;
  endfunction

  // decision on one context operation
  function automatic thr_rx_dec_e classify(
      input thr_rx_op_e kind, input logic [SEQ_W-1:0] seq, input logic stale,
      input logic [SEQ_W-1:0] expected, input logic [RECEIVED_W-1:0] received,
      input logic lost);
    logic        [ SEQ_W-1:0] distance;
    logic        [WINDOW-1:0] window;
    thr_rx_dec_e              dec;
    distance = seq - expected;
    window = {1'b0, received};
    dec = DEC_PASS;
    if (kind == OP_SKIP) begin
      if (lost || (distance != '0 && !distance[SEQ_W-1])) dec = DEC_SKIP;
    end else if (kind == OP_DATA) begin
      if (stale || lost) begin
        dec = DEC_EPOCH;
      end else if (distance == '0) begin
        dec = DEC_CAND;
      end else if (distance < SEQ_W'(WINDOW)) begin
        dec = window[DIST_W'(distance-1'b1)] ? DEC_DUP : DEC_CAND;
      end else if (distance[SEQ_W-1]) begin
        dec = DEC_DUP;
      end else begin
        dec = DEC_WINDOW;
      end
    end
    return dec;
  endfunction

endpackage
