package thr_pkg;

  // build size
`ifdef THR_LAYOUT_SIZE
  parameter int unsigned NUM_CORES = 8;
  parameter int unsigned NUM_ENDPOINTS = 32;
`else
  parameter int unsigned NUM_CORES = 32;
  parameter int unsigned NUM_ENDPOINTS = 64;
`endif
  parameter int unsigned CORE_W = $clog2(NUM_CORES);
  parameter int unsigned EP_W = $clog2(NUM_ENDPOINTS);
  parameter int unsigned NUM_STREAMS = NUM_CORES * NUM_ENDPOINTS;
  parameter int unsigned STREAM_W = CORE_W + EP_W;
  parameter int unsigned NUM_RX_CTX = NUM_ENDPOINTS * NUM_CORES;
  parameter int unsigned RX_CTX_W = EP_W + CORE_W;

  // wire format
  parameter int unsigned FLIT_W = 128;
  parameter int unsigned FLIT_BYTES = FLIT_W / 8;
  parameter int unsigned EVENT_W = 64;
  parameter int unsigned WIRE_EP_W = 6;
  parameter int unsigned WIRE_CORE_W = 5;
  parameter int unsigned MAX_CORES = 32;
  parameter int unsigned SEQ_W = 16;
  parameter int unsigned TICK_W = 16;
  parameter int unsigned EPOCH_W = 4;
  parameter int unsigned CRC_W = 32;
  parameter int unsigned RESET_ID_W = 8;
  parameter int unsigned PAUSE_W = 16;
  parameter int unsigned WINDOW = 32;
  parameter int unsigned TICK_AHEAD = 63;
  parameter int unsigned MAX_PAYLOAD_FLITS = 7;
  parameter int unsigned MAX_EVENTS = 14;
  parameter int unsigned NFLITS_W = 3;
  parameter int unsigned NEVENTS_W = 4;
  parameter int unsigned TC_SEQS_PER_FLIT = FLIT_W / SEQ_W;
  parameter int unsigned MAX_TC_FLITS = MAX_CORES / TC_SEQS_PER_FLIT;
  parameter int unsigned HDR_CRC_BYTES = 12;

  // multicast translation
  parameter int unsigned GROUP_W = 7;
  parameter int unsigned GROUP_LSB = 7;
  parameter int unsigned MCAST_ENTRIES = NUM_CORES << GROUP_W;
  parameter int unsigned MCAST_AW = CORE_W + GROUP_W;

  // assembler and retransmit buffer
  parameter int unsigned OPEN_ASM = 64;
  parameter int unsigned ASM_AGE_LIMIT = 64;
  parameter int unsigned NUM_SLOTS = 256;
  parameter int unsigned SLOT_W = $clog2(NUM_SLOTS);
  parameter int unsigned ROWS_PER_SLOT = 4;
  parameter int unsigned ROW_IDX_W = $clog2(ROWS_PER_SLOT);
  parameter int unsigned ROW_W = 2 * FLIT_W;
  parameter int unsigned RETX_ROWS = NUM_SLOTS * ROWS_PER_SLOT;

  // timer wheel
  parameter int unsigned WHEEL_SLOTS = 1024;
  parameter int unsigned WHEEL_AW = $clog2(WHEEL_SLOTS);
  parameter int unsigned WHEEL_STEP = 8;
  parameter int unsigned RETRY_LIMIT = 7;

  // reorder buffer
  parameter int unsigned NUM_BINS = 64;
  parameter int unsigned BIN_W = $clog2(NUM_BINS);
  parameter int unsigned ROB_BLOCKS = 512;
  parameter int unsigned BLOCK_W = $clog2(ROB_BLOCKS);
  parameter int unsigned BLOCK_EVENTS = 16;
  parameter int unsigned ROW_EVENTS = 4;
  parameter int unsigned ROB_ROWS = ROB_BLOCKS * BLOCK_EVENTS / ROW_EVENTS;
  parameter int unsigned ROB_ROW_AW = $clog2(ROB_ROWS);
  parameter int unsigned FREE_W = BLOCK_W + 1;

  // link
  parameter int unsigned NUM_VC = 2;
  parameter int unsigned VC_DATA = 0;
  parameter int unsigned VC_CTRL = 1;
  parameter int unsigned VC0_CREDITS = 32;
  parameter int unsigned VC1_CREDITS = 16;
  parameter int unsigned CREDIT_W = 6;

  // apb
  parameter int unsigned APB_AW = 12;
  parameter int unsigned APB_DW = 32;

  // statistics and error log
  parameter int unsigned STAT_W = 32;
  parameter int unsigned STAT_INC_W = 6;
  parameter int unsigned CORE_CNT_W = 16;
  parameter int unsigned LOG_DEPTH = 16;
  parameter int unsigned LOG_ID_W = 16;
  parameter int unsigned NUM_ERR_SRC = 5;
  // reports one source can lose in a cycle, as a count
  parameter int unsigned ERR_LOST_W = 2;

  // event as seen on the event ports and in payload flits
  typedef struct packed {
    logic [3:0]  chip;
    logic [6:0]  core;
    logic [13:0] neuron;
    logic [15:0] tick;
    logic [7:0]  payload;
    logic [14:0] flags;
  } thr_event_t;

  typedef enum logic [3:0] {
    PKT_NONE     = 4'h0,
    PKT_DATA     = 4'h1,
    PKT_SACK     = 4'h2,
    PKT_NAK      = 4'h3,
    PKT_RNR      = 4'h4,
    PKT_TCLOSE   = 4'h5,
    PKT_TC_ACK   = 4'h6,
    PKT_RS_REQ   = 4'h7,
    PKT_RS_ACK   = 4'h8,
    PKT_RS_CONF  = 4'h9,
    PKT_SKIP     = 4'ha,
    PKT_SKIP_ACK = 4'hb
  } thr_pkt_type_e;

  // data packet header flit
  typedef struct packed {
    logic [CRC_W-1:0]       crc;
    logic [9:0]             reserved;
    logic [SEQ_W-1:0]       ack_seq;
    logic [WIRE_CORE_W-1:0] ack_core;
    logic                   ack_valid;
    logic [TICK_W-1:0]      emit_tick;
    logic [NEVENTS_W-1:0]   nevents;
    logic [NFLITS_W-1:0]    nflits;
    logic [SEQ_W-1:0]       seq;
    logic [WIRE_CORE_W-1:0] core;
    logic [EPOCH_W-1:0]     epoch;
    logic [WIRE_EP_W-1:0]   src;
    logic [WIRE_EP_W-1:0]   dst;
    thr_pkt_type_e          ptype;
  } thr_data_hdr_t;

  parameter int unsigned CTRL_BODY_W = 59;

  // control packet header flit
  typedef struct packed {
    logic [CRC_W-1:0]       crc;
    logic [CTRL_BODY_W-1:0] body;
    logic [TICK_W-1:0]      tc_ack_tick;
    logic                   tc_ack_valid;
    logic [EPOCH_W-1:0]     epoch;
    logic [WIRE_EP_W-1:0]   src;
    logic [WIRE_EP_W-1:0]   dst;
    thr_pkt_type_e          ptype;
  } thr_ctrl_hdr_t;

  // sack and nak body
  typedef struct packed {
    logic [5:0]             reserved;
    logic [WINDOW-1:0]      bitmap;
    logic [SEQ_W-1:0]       seq;
    logic [WIRE_CORE_W-1:0] core;
  } thr_ack_body_t;

  typedef struct packed {
    logic [26:0]        reserved;
    logic [TICK_W-1:0]  release_tick;
    logic [PAUSE_W-1:0] pause;
  } thr_rnr_body_t;

  typedef struct packed {
    logic [7:0]          reserved;
    logic [2:0]          nflits;
    logic [MAX_CORES-1:0] mask;
    logic [TICK_W-1:0]   tick;
  } thr_tclose_body_t;

  typedef struct packed {
    logic [45:0]           reserved;
    logic                  kept;
    logic [EPOCH_W-1:0]    epoch;
    logic [RESET_ID_W-1:0] reset_id;
  } thr_resync_body_t;

  typedef struct packed {
    logic [37:0]            reserved;
    logic [SEQ_W-1:0]       seq;
    logic [WIRE_CORE_W-1:0] core;
  } thr_skip_body_t;

  // ingress queue entry, a tick marker carries the tick that ended
  typedef struct packed {
    logic              marker;
    logic [CORE_W-1:0] core;
    logic [TICK_W-1:0] emit_tick;
    thr_event_t        ev;
  } thr_ing_entry_t;

  // one copy of an event for one stream
  typedef struct packed {
    logic                marker;
    logic [STREAM_W-1:0] stream;
    logic [TICK_W-1:0]   emit_tick;
    thr_event_t          ev;
  } thr_copy_t;

  // stream number
  typedef struct packed {
    logic [CORE_W-1:0] core;
    logic [EP_W-1:0]   ep;
  } thr_stream_t;

  // packet descriptor, one word per slot
  typedef struct packed {
    logic [NFLITS_W-1:0]  nflits;
    logic [NEVENTS_W-1:0] nevents;
    logic [CRC_W-1:0]     crc;
    logic [TICK_W-1:0]    emit_tick;
  } thr_desc_t;

  parameter int unsigned DESC_W = $bits(thr_desc_t);

  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [ROW_IDX_W-1:0] row;
    logic [ROW_W-1:0]     data;
  } thr_row_wr_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    thr_desc_t         desc;
  } thr_desc_wr_t;

  // close queue entry, a marker carries the tick that ended
  typedef struct packed {
    logic                marker;
    logic [TICK_W-1:0]   tick;
    logic [STREAM_W-1:0] stream;
    logic [SLOT_W-1:0]   slot;
    logic [NFLITS_W-1:0] nflits;
  } thr_close_t;

  // transmit queue entry
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [NFLITS_W-1:0] nflits;
  } thr_txq_entry_t;

  // what the framer learns about a slot before sending it
  typedef struct packed {
    logic                live;
    logic                ecc_err;
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    thr_desc_t           desc;
  } thr_pkt_info_t;

  typedef enum logic [1:0] {
    ACK_CUM  = 2'd0,
    ACK_SACK = 2'd1,
    ACK_NAK  = 2'd2,
    ACK_SKIP = 2'd3
  } thr_ack_kind_e;

  // acknowledgment for a local send stream
  typedef struct packed {
    thr_ack_kind_e       kind;
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic [WINDOW-1:0]   bitmap;
  } thr_ack_in_t;

  // piggybacked acknowledgment offered per peer
  typedef struct packed {
    logic                   valid;
    logic [WIRE_CORE_W-1:0] core;
    logic [SEQ_W-1:0]       seq;
  } thr_pb_ack_t;

  // control packet request from the receive side, with the pair epoch it was built in
  typedef struct packed {
    thr_pkt_type_e       ptype;
    logic [EP_W-1:0]     peer;
    logic [CORE_W-1:0]   core;
    logic [SEQ_W-1:0]    seq;
    logic [WINDOW-1:0]   bitmap;
    logic [PAUSE_W-1:0]  pause;
    logic [TICK_W-1:0]   release_tick;
    logic [EPOCH_W-1:0]  epoch;
  } thr_ctrl_item_t;

  typedef struct packed {
    logic              valid;
    logic [TICK_W-1:0] tick;
  } thr_tick_opt_t;

  // receiver-not-ready from a peer, for the send side
  typedef struct packed {
    logic [EP_W-1:0]    peer;
    logic [PAUSE_W-1:0] pause;
    logic [TICK_W-1:0]  release_tick;
  } thr_rnr_in_t;

  // stream-skip request of a failed or cleared stream, for the control generator, with the
  // pair epoch it was built in
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SEQ_W-1:0]    seq;
    logic [EPOCH_W-1:0]  epoch;
  } thr_skip_req_t;

  // resync message, received from a peer or to be sent to it
  typedef struct packed {
    thr_pkt_type_e         ptype;
    logic [EP_W-1:0]       peer;
    logic [RESET_ID_W-1:0] reset_id;
    logic [EPOCH_W-1:0]    epoch;
    logic                  kept;
  } thr_rs_msg_t;

  // per-peer pair state from the resync unit
  typedef struct packed {
    logic               up;
    logic [EPOCH_W-1:0] epoch;
  } thr_pair_t;

  // memories with error injection, in ECC_INJECT.MEM order
  typedef enum logic [3:0] {
    MEM_MCAST     = 4'd0,
    MEM_RETX_DATA = 4'd1,
    MEM_RETX_DESC = 4'd2,
    MEM_SEND_CTX  = 4'd3,
    MEM_WHEEL_HD  = 4'd4,
    MEM_WHEEL_NX  = 4'd5,
    MEM_RX_CTX    = 4'd6,
    MEM_TICK_REQ  = 4'd7,
    MEM_ROB_DATA  = 4'd8,
    MEM_ROB_LINK  = 4'd9
  } thr_mem_e;

  parameter int unsigned NUM_MEMS = 10;

  // armed error injection, applied to the next write of the chosen memory
  typedef struct packed {
    logic     armed;
    thr_mem_e mem;
    logic     two_bits;
  } thr_inject_t;

  // reorder admission request for one data packet
  typedef struct packed {
    logic [EP_W-1:0]      peer;
    logic [NEVENTS_W-1:0] nevents;
    logic [TICK_W-1:0]    emit_tick;
    logic [5:0]           ahead_min;
    logic [5:0]           ahead_max;
  } thr_rob_adm_t;

  typedef enum logic [1:0] {
    ADM_OK     = 2'd0,
    ADM_ROOM   = 2'd1,
    ADM_WINDOW = 2'd2
  } thr_adm_result_e;

  // change of the release tick R in the cycle before
  typedef enum logic [1:0] {
    REL_HELD    = 2'd0,
    REL_ADVANCE = 2'd1,
    REL_PRESET  = 2'd2
  } thr_rel_step_e;

  // send-side state that gates the age close of an open packet
  typedef struct packed {
    logic [NUM_ENDPOINTS-1:0] paused;
    logic                     below_mark;
    logic                     slots_low;
  } thr_close_gate_t;

  // error causes
  typedef enum logic [4:0] {
    ERR_NONE         = 5'd0,
    ERR_POLICE       = 5'd1,
    ERR_TICK_RANGE   = 5'd2,
    ERR_DISABLED     = 5'd3,
    ERR_EMPTY_MAP    = 5'd4,
    ERR_TABLE_ECC    = 5'd5,
    ERR_CRC          = 5'd6,
    ERR_LENGTH       = 5'd7,
    ERR_TYPE         = 5'd8,
    ERR_FIELD        = 5'd9,
    ERR_DEST         = 5'd10,
    ERR_SOURCE       = 5'd11,
    ERR_DUPLICATE    = 5'd12,
    ERR_EPOCH        = 5'd13,
    ERR_OUT_WINDOW   = 5'd14,
    ERR_ROB_FULL     = 5'd15,
    ERR_LATE_EVENT   = 5'd16,
    ERR_RETRY_LIMIT  = 5'd17,
    ERR_RETX_ECC     = 5'd18,
    ERR_CTX_ECC      = 5'd19,
    ERR_PEER_TIMEOUT = 5'd20,
    ERR_ROB_ECC      = 5'd21,
    ERR_RESYNC_LOSS  = 5'd22,
    ERR_STREAM_SKIP  = 5'd23,
    ERR_BUF_OVERFLOW = 5'd24,
    ERR_WHEEL_ECC    = 5'd25,
    ERR_EP_SILENT    = 5'd26
  } thr_err_cause_e;

  typedef struct packed {
    thr_err_cause_e      cause;
    logic [LOG_ID_W-1:0] id;
    logic [TICK_W-1:0]   tick;
  } thr_err_rec_t;

  // error log sources
  typedef enum logic [2:0] {
    ESRC_MCAST   = 3'd0,
    ESRC_PARSER  = 3'd1,
    ESRC_RX      = 3'd2,
    ESRC_REORDER = 3'd3,
    ESRC_SEND    = 3'd4
  } thr_err_src_e;

  // per-core drop causes at ingress
  typedef enum logic [1:0] {
    DROP_POLICE   = 2'd0,
    DROP_RANGE    = 2'd1,
    DROP_DISABLED = 2'd2
  } thr_drop_cause_e;

  // statistics counters, in register order
  typedef enum logic [5:0] {
    STAT_EV_ACCEPTED    = 6'd0,
    STAT_EV_DROPPED     = 6'd1,
    STAT_COPIES         = 6'd2,
    STAT_EMPTY_MAP      = 6'd3,
    STAT_PKT_CLOSED     = 6'd4,
    STAT_DATA_SENT      = 6'd5,
    STAT_RETX_SENT      = 6'd6,
    STAT_CTRL_SENT      = 6'd7,
    STAT_FLITS_SENT     = 6'd8,
    STAT_PKT_RCVD       = 6'd9,
    STAT_FLITS_RCVD     = 6'd10,
    STAT_RX_CRC         = 6'd11,
    STAT_RX_LENGTH      = 6'd12,
    STAT_RX_TYPE        = 6'd13,
    STAT_RX_FIELD       = 6'd14,
    STAT_RX_DEST        = 6'd15,
    STAT_RX_SOURCE      = 6'd16,
    STAT_RX_DUPLICATE   = 6'd17,
    STAT_RX_EPOCH       = 6'd18,
    STAT_RX_OUT_WINDOW  = 6'd19,
    STAT_RX_ROB_FULL    = 6'd20,
    STAT_RX_ACCEPTED    = 6'd21,
    STAT_EV_DELIVERED   = 6'd22,
    STAT_EV_LATE        = 6'd23,
    STAT_ECC_CORRECTED  = 6'd24,
    STAT_ECC_UNCORRECT  = 6'd25,
    STAT_TIMEOUTS       = 6'd26,
    STAT_NAK_RCVD       = 6'd27,
    STAT_SACK_RCVD      = 6'd28,
    STAT_NAK_SENT       = 6'd29,
    STAT_SACK_SENT      = 6'd30,
    STAT_TCLOSE_SENT    = 6'd31,
    STAT_TCLOSE_RCVD    = 6'd32,
    STAT_TICKS_RELEASED = 6'd33,
    STAT_TICK_ERRORS    = 6'd34,
    STAT_RNR_SENT       = 6'd35,
    STAT_RNR_RCVD       = 6'd36,
    STAT_STREAM_FAILS   = 6'd37,
    STAT_FAIL_DROPS     = 6'd38,
    STAT_SKIP_SENT      = 6'd39,
    STAT_SKIP_RCVD      = 6'd40,
    STAT_RESYNCS        = 6'd41,
    STAT_RX_PEER_FAILED = 6'd42,
    STAT_PAUSED_EXPIRY  = 6'd43,
    STAT_EP_SILENT      = 6'd44
  } thr_stat_e;

  parameter int unsigned NUM_STATS = 45;

  typedef logic [NUM_STATS-1:0][STAT_INC_W-1:0] thr_stat_inc_t;

  // interrupt status bits
  typedef enum int unsigned {
    INT_CORE_FLAG    = 0,
    INT_ERROR_LOGGED = 1,
    INT_STREAM_FAIL  = 2,
    INT_PEER_FAIL    = 3,
    INT_ECC_UNCORR   = 4,
    INT_ECC_CORR     = 5,
    INT_LOG_OVERFLOW = 6,
    INT_TICK_ERROR   = 7
  } thr_int_bit_e;

  parameter int unsigned NUM_INT = 8;

  // per-core policer settings
  typedef struct packed {
    logic        enable;
    logic [7:0]  peak_depth;
    logic [11:0] burst;
    logic [15:0] peak_rate;
    logic [15:0] sustained_rate;
  } thr_police_cfg_t;

  // settings from the registers
  typedef struct packed {
    logic                     enable;
    logic [WIRE_EP_W-1:0]     local_ep;
    logic [EPOCH_W-1:0]       epoch;
    logic [RESET_ID_W-1:0]    reset_id;
    logic [NUM_CORES-1:0]     core_enable;
    logic [NUM_ENDPOINTS-1:0] sub_mask;
    logic [NUM_ENDPOINTS-1:0] peer_mask;
    logic [15:0]              base_timeout;
    logic [3:0]               ack_count;
    logic [7:0]               ack_age;
    logic [15:0]              nak_holdoff;
    logic [15:0]              tc_resend;
    logic [23:0]              tick_timeout;
    logic [FREE_W-1:0]        rnr_threshold;
    logic [PAUSE_W-1:0]       rnr_pause;
    logic [FREE_W-1:0]        rob_reserve;
    logic [23:0]              silence_timeout;
    logic [9:0]               low_mark;
  } thr_cfg_t;

  // status read back through the registers
  typedef struct packed {
    logic                     init_done;
    logic                     tick_seen;
    logic [TICK_W-1:0]        cur_tick;
    logic [TICK_W-1:0]        release_tick;
    logic [CREDIT_W:0]        vc0_credits;
    logic [CREDIT_W:0]        vc1_credits;
    logic [SLOT_W:0]          free_slots;
    logic [FREE_W-1:0]        rob_free;
    logic [NUM_ENDPOINTS-1:0] pair_up;
  } thr_status_t;

  // sequence and tick arithmetic, modulo 2^16
  function automatic logic [SEQ_W-1:0] seq_diff(input logic [SEQ_W-1:0] a,
                                                input logic [SEQ_W-1:0] b);
    return a - b;
  endfunction

  function automatic logic seq_before(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[SEQ_W-1];
  endfunction

  function automatic logic tick_before(input logic [TICK_W-1:0] a,
                                       input logic [TICK_W-1:0] b);
    logic [TICK_W-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[TICK_W-1];
  endfunction

endpackage
