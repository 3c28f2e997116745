package thr_send_pkg;

  import thr_pkg::*;

  // time base of the timer wheel and the deadlines
  parameter int unsigned TIME_W = 22;
  parameter int unsigned RETRY_W = 4;
  parameter int unsigned MAX_BACKOFF = 7;
  parameter logic [TIME_W-1:0] TIMEOUT_MAX = TIME_W'((1 << (TIME_W - 2)) - 1);

  // match window of one acknowledgment, sequences base to base + 32
  parameter int unsigned MATCH_W = WINDOW + 1;

  // unsent flits, header flits included, at which no new slot is offered
  parameter int unsigned BACKLOG_W = SLOT_W + 4;
  parameter logic [BACKLOG_W-1:0] BACKLOG_LIMIT = BACKLOG_W'(540);
  parameter int unsigned SLOTS_LOW = OPEN_ASM / 2;

  typedef enum logic [2:0] {
    SLOT_FREE       = 3'd0,
    SLOT_ASSEMBLING = 3'd1,
    SLOT_PARKED     = 3'd2,
    SLOT_QUEUED     = 3'd3,
    SLOT_IN_FLIGHT  = 3'd4,
    SLOT_HELD       = 3'd5
  } thr_slot_state_e;

  // one directory entry
  typedef struct packed {
    thr_slot_state_e     state;
    logic                acked;
    logic                retx_pending;
    logic                fresh;
    logic                excused;
    logic                exempt;
    logic                renew;
    logic [TICK_W-1:0]   emit_tick;
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic [NFLITS_W-1:0] nflits;
  } thr_dir_entry_t;

  // copies of the top bits of N, read by majority when the word is damaged
  parameter int unsigned NEXT_TOP_W = 2;
  parameter int unsigned NEXT_COPIES = 4;

  // packets closed in the tick before the last close's tick, saturating
  parameter int unsigned PREV_COUNT_W = 10;

  // one send context, one word per stream
  typedef struct packed {
    logic [PREV_COUNT_W-1:0]                prev_count;
    logic [NEXT_COPIES-1:0][NEXT_TOP_W-1:0] next_top;
    logic [TICK_W-1:0]                      last_tick;
    logic [SEQ_W-1:0]                       tick_first;
    logic                                   gen;
    logic                                   failed;
    logic                                   skip_wait;
    logic                                   on_wheel;
    logic [RETRY_W-1:0]                     retry;
    logic [TIME_W-1:0]                      deadline;
    logic [SEQ_W-1:0]                       unacked;
    logic [SEQ_W-1:0]                       next;
  } thr_send_ctx_t;

  parameter int unsigned CTX_W = $bits(thr_send_ctx_t);

  typedef enum logic [3:0] {
    OP_NONE    = 4'd0,
    OP_CLOSE   = 4'd1,
    OP_MARKER  = 4'd2,
    OP_SEQ_RD  = 4'd3,
    OP_ACK     = 4'd4,
    OP_CHECK   = 4'd5,
    OP_RESUME  = 4'd6,
    OP_CLEAR   = 4'd7,
    OP_RESTART = 4'd8,
    OP_FAIL    = 4'd9,
    OP_REARM   = 4'd10,
    OP_SILENT  = 4'd11
  } thr_ctx_op_e;

  // context operation from the peer control
  typedef struct packed {
    thr_ctx_op_e         op;
    logic [STREAM_W-1:0] stream;
    logic                last;
  } thr_peer_op_t;

  // operations that write their context back
  function automatic logic ctx_op_writes(input thr_ctx_op_e op);
    return op inside {OP_CLOSE, OP_ACK, OP_CHECK, OP_CLEAR, OP_RESTART, OP_FAIL, OP_REARM,
                      OP_SILENT};
  endfunction

  // operation in the context pipeline
  typedef struct packed {
    thr_ctx_op_e         op;
    logic [STREAM_W-1:0] stream;
    logic                last;
    thr_close_t          close;
    thr_ack_in_t         ack;
  } thr_ctx_req_t;

  typedef enum logic {
    MATCH_FREE = 1'b0,
    MATCH_RETX = 1'b1
  } thr_match_action_e;

  // directory match of one stream against a sequence window
  typedef struct packed {
    logic                valid;
    thr_match_action_e   action;
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    base;
    logic                all;
    logic                below;
    logic                exempt_only;
    logic                flags_ok;
    logic                first_free;
    logic [MATCH_W-1:0]  mask;
  } thr_match_req_t;

  // directory write of a closed packet
  typedef struct packed {
    logic                valid;
    logic [SLOT_W-1:0]   slot;
    logic                admit;
    logic                drop;
    logic                excused;
    logic [TICK_W-1:0]   emit_tick;
    logic [TICK_W-1:0]   release_tick;
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic [NFLITS_W-1:0] nflits;
  } thr_close_wr_t;

  // new-data queue entry, one admitted slot, a range of parked sequences or a resend range
  typedef struct packed {
    logic                range;
    logic                resume;
    logic                hold;
    logic                blocked;
    logic                down;
    logic                exempt;
    logic [SLOT_W-1:0]   slot;
    logic [NFLITS_W-1:0] nflits;
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic [SEQ_W-1:0]    count;
  } thr_admit_t;

  // context update of one operation, from the modify stage to the write stage
  typedef struct packed {
    thr_ctx_req_t      op;
    logic              write;
    thr_send_ctx_t     ctx;
    thr_close_wr_t     close_wr;
    thr_match_req_t    match;
    logic              admit;
    thr_admit_t        admit_entry;
    logic              ins;
    logic [TIME_W-1:0] ins_time;
    logic              expired;
    logic              paused_expiry;
    logic              fail;
    logic              fail_log;
    logic              ecc_fail;
    logic              drop;
    logic              skip;
    logic [SEQ_W-1:0]  skip_seq;
    logic [SEQ_W-1:0]  rsp_seq;
    logic              unc_seen;
    logic              loss;
  } thr_ctx_result_t;

  // release tick raised by an RNR, for the directory's exempt flags, fresh when none was kept,
  // resend when the RNR leaves its endpoint paused and so resends what it made exempt
  typedef struct packed {
    logic              valid;
    logic              fresh;
    logic              resend;
    logic [EP_W-1:0]   peer;
    logic [TICK_W-1:0] tick;
  } thr_tick_evt_t;

endpackage
