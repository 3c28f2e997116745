`include "thr_assert.svh"

module thr_regs
  import thr_pkg::*;
  import thr_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // apb4 slave
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_AW-1:0] paddr_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // settings and status
    output thr_cfg_t                        cfg_o,
    output thr_police_cfg_t [NUM_CORES-1:0] police_cfg_o,
    input  thr_status_t                     status_i,

    // multicast table access
    output logic                     tbl_req_valid_o,
    input  logic                     tbl_req_ready_i,
    output logic                     tbl_req_write_o,
    output logic [     MCAST_AW-1:0] tbl_req_addr_o,
    output logic [NUM_ENDPOINTS-1:0] tbl_req_data_o,
    input  logic                     tbl_rsp_valid_i,
    input  logic [NUM_ENDPOINTS-1:0] tbl_rsp_data_i,

    // interrupt sources and flags
    input  logic [  NUM_INT-1:0] int_set_i,
    input  logic [NUM_CORES-1:0] core_flag_set_i,
    output logic                 irq_o,

    // error log and statistics
    input logic            [NUM_ERR_SRC-1:0] err_valid_i,
    input thr_err_rec_t    [NUM_ERR_SRC-1:0] err_rec_i,
    input logic            [NUM_ERR_SRC-1:0][ERR_LOST_W-1:0] err_lost_i,
    input thr_stat_inc_t                     stat_inc_i,
    input logic            [  NUM_CORES-1:0] core_drop_valid_i,
    input thr_drop_cause_e [  NUM_CORES-1:0] core_drop_cause_i,

    // error injection
    output thr_inject_t inject_o,
    input  logic        inject_done_i,

    // software requests
    output logic                stream_clear_valid_o,
    output logic [STREAM_W-1:0] stream_clear_stream_o,
    output logic                resync_req_valid_o,
    output logic [    EP_W-1:0] resync_req_peer_o
);

  localparam int unsigned MaskW = 2 * APB_DW;
  localparam int unsigned StatIdxW = $clog2(NUM_STATS);
  localparam int unsigned CoreIdxW = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned LogCountW = $clog2(LOG_DEPTH + 1);
  localparam int unsigned LogOvfW = 8;
  localparam logic [APB_DW-1:0] IdValue = 32'h5448_5241;

  // reset values
  localparam thr_cfg_t CfgReset = '{
      enable: 1'b0,
      local_ep: '0,
      epoch: '0,
      reset_id: '0,
      core_enable: '1,
      sub_mask: '0,
      peer_mask: '0,
      base_timeout: 16'd1024,
      ack_count: 4'd8,
      ack_age: 8'd128,
      nak_holdoff: 16'd600,
      tc_resend: 16'd1024,
      tick_timeout: 24'd65536,
      rnr_threshold: FREE_W'(160),
      rnr_pause: PAUSE_W'(512),
      rob_reserve: FREE_W'(124),
      silence_timeout: 24'd16384,
      low_mark: 10'd32
  };

  localparam thr_police_cfg_t PoliceReset = '{
      enable: 1'b0,
      peak_depth: 8'd1,
      burst: 12'd16,
      peak_rate: 16'hffff,
      sustained_rate: 16'hffff
  };

  typedef enum logic [1:0] {
    TBL_IDLE,
    TBL_REQ,
    TBL_RSP,
    TBL_DONE
  } tbl_state_e;

  // endpoint masks are split over two words
  function automatic logic [APB_DW-1:0] mask_word(input logic [NUM_ENDPOINTS-1:0] mask,
                                                  input logic high);
    logic [MaskW-1:0] wide;
    wide = MaskW'(mask);
    return high ? wide[MaskW-1:APB_DW] : wide[APB_DW-1:0];
  endfunction

  function automatic logic [NUM_ENDPOINTS-1:0] mask_write(
      input logic [NUM_ENDPOINTS-1:0] mask, input logic [APB_DW-1:0] data, input logic high);
    logic [NUM_ENDPOINTS-1:0] result;
    result = mask;
    for (int ep = 0; ep < NUM_ENDPOINTS; ep++) begin
      if ((ep >= APB_DW) == high) begin
        result[ep] = data[ep%APB_DW];
      end
    end
    return result;
  endfunction

  logic                                setup;
  logic                                access;
  logic                                live_q;
  thr_reg_e                            setup_reg;
  logic            [  REG_INDEX_W-1:0] setup_index;
  logic            [       APB_DW-1:0] read_data;
  thr_reg_e                            access_reg;
  // verilator lint_off UNUSEDSIGNAL
  // the access phase needs only the core number
  logic            [  REG_INDEX_W-1:0] access_index;
  // verilator lint_on UNUSEDSIGNAL
  logic            [     CoreIdxW-1:0] access_core;
  logic                                access_error;
  logic            [              1:0] access_tbl_op;
  logic            [       APB_DW-1:0] read_data_q;
  logic                                write;
  logic            [     CoreIdxW-1:0] read_core;

  thr_cfg_t                            cfg_d;
  thr_cfg_t                            cfg_q;
  thr_police_cfg_t [    NUM_CORES-1:0] police_d;
  thr_police_cfg_t [    NUM_CORES-1:0] police_q;
  logic            [      NUM_INT-1:0] int_status_d;
  logic            [      NUM_INT-1:0] int_status_q;
  logic            [      NUM_INT-1:0] int_enable_d;
  logic            [      NUM_INT-1:0] int_enable_q;
  logic            [      NUM_INT-1:0] int_set;
  logic            [      NUM_INT-1:0] int_clear;
  logic            [    NUM_CORES-1:0] core_flags_d;
  logic            [    NUM_CORES-1:0] core_flags_q;
  logic            [    NUM_CORES-1:0] core_flags_clear;
  logic                                irq_q;
  logic            [     MCAST_AW-1:0] tbl_addr_d;
  logic            [     MCAST_AW-1:0] tbl_addr_q;
  logic            [NUM_ENDPOINTS-1:0] tbl_data_d;
  logic            [NUM_ENDPOINTS-1:0] tbl_data_q;
  tbl_state_e                          tbl_state_d;
  tbl_state_e                          tbl_state_q;
  logic                                tbl_wait;
  logic            [     STREAM_W-1:0] stream_clear_d;
  logic            [     STREAM_W-1:0] stream_clear_q;
  logic                                stream_clear_valid_d;
  logic                                stream_clear_valid_q;
  logic            [         EP_W-1:0] resync_peer_d;
  logic            [         EP_W-1:0] resync_peer_q;
  logic                                resync_valid_d;
  logic                                resync_valid_q;
  thr_inject_t                         inject_d;
  thr_inject_t                         inject_q;
  logic                                inject_cancel_d;
  logic                                inject_cancel_q;

  logic                                log_pop;
  logic                                log_clear_overflow;
  thr_err_rec_t                        log_head;
  logic            [    LogCountW-1:0] log_count;
  logic            [      LogOvfW-1:0] log_overflow;
  logic                                log_logged;
  logic                                log_lost;
  logic            [     StatIdxW-1:0] stat_index;
  logic            [       STAT_W-1:0] stat_data;
  logic            [       APB_DW-1:0] core_data;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;

  // setup phase: decode and read ahead
  thr_regs_decode u_decode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .setup_i        (setup),
      .paddr_i        (paddr_i),
      .pwrite_i       (pwrite_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .setup_reg_o    (setup_reg),
      .setup_index_o  (setup_index),
      .access_reg_o   (access_reg),
      .access_index_o (access_index),
      .access_error_o (access_error),
      .access_tbl_op_o(access_tbl_op)
  );

  assign stat_index = StatIdxW'(setup_index);
  assign read_core = CoreIdxW'(setup_index);
  assign access_core = CoreIdxW'(access_index);

  always_comb begin
    read_data = '0;
    unique case (setup_reg)
      REG_ID:           read_data = IdValue;
      REG_CONFIG: begin
        read_data[7:0]  = 8'(NUM_CORES);
        read_data[15:8] = 8'(NUM_ENDPOINTS);
      end
      REG_CTRL:         read_data[0] = cfg_q.enable;
      REG_STATUS: begin
        read_data[0]     = status_i.init_done;
        read_data[1]     = status_i.tick_seen;
        read_data[31:16] = status_i.cur_tick;
      end
      REG_LOCAL_EP:     read_data[5:0] = cfg_q.local_ep;
      REG_EPOCH:        read_data[3:0] = cfg_q.epoch;
      REG_CORE_ENABLE:  read_data[NUM_CORES-1:0] = cfg_q.core_enable;
      REG_RESET_ID:     read_data[7:0] = cfg_q.reset_id;
      REG_SUB_MASK_LO:  read_data = mask_word(cfg_q.sub_mask, 1'b0);
      REG_SUB_MASK_HI:  read_data = mask_word(cfg_q.sub_mask, 1'b1);
      REG_PEER_MASK_LO: read_data = mask_word(cfg_q.peer_mask, 1'b0);
      REG_PEER_MASK_HI: read_data = mask_word(cfg_q.peer_mask, 1'b1);
      REG_BASE_TIMEOUT: read_data[15:0] = cfg_q.base_timeout;
      REG_ACK_CTRL: begin
        read_data[3:0]  = cfg_q.ack_count;
        read_data[15:8] = cfg_q.ack_age;
      end
      REG_NAK_HOLDOFF:  read_data[15:0] = cfg_q.nak_holdoff;
      REG_TC_RESEND:    read_data[15:0] = cfg_q.tc_resend;
      REG_TICK_TIMEOUT: read_data[23:0] = cfg_q.tick_timeout;
      REG_RNR_CTRL: begin
        read_data[9:0]   = cfg_q.rnr_threshold;
        read_data[31:16] = cfg_q.rnr_pause;
      end
      REG_ROB_RESERVE:  read_data[9:0] = cfg_q.rob_reserve;
      REG_SILENCE:      read_data[23:0] = cfg_q.silence_timeout;
      REG_LOW_MARK:     read_data[9:0] = cfg_q.low_mark;
      REG_RELEASE_TICK: read_data[15:0] = status_i.release_tick;
      REG_CREDITS: begin
        read_data[6:0]  = status_i.vc0_credits;
        read_data[14:8] = status_i.vc1_credits;
      end
      REG_FREE: begin
        read_data[8:0]   = status_i.free_slots;
        read_data[25:16] = status_i.rob_free;
      end
      REG_PAIR_UP_LO:   read_data = mask_word(status_i.pair_up, 1'b0);
      REG_PAIR_UP_HI:   read_data = mask_word(status_i.pair_up, 1'b1);
      REG_INT_STATUS:   read_data[NUM_INT-1:0] = int_status_q;
      REG_INT_ENABLE:   read_data[NUM_INT-1:0] = int_enable_q;
      REG_CORE_FLAGS:   read_data[NUM_CORES-1:0] = core_flags_q;
      REG_LOG_STATUS: begin
        read_data[4:0]  = log_count;
        read_data[15:8] = log_overflow;
      end
      REG_LOG_DATA0: begin
        read_data[4:0]   = log_head.cause;
        read_data[31:16] = log_head.id;
      end
      REG_LOG_DATA1:    read_data[15:0] = log_head.tick;
      REG_TBL_ADDR:     read_data[MCAST_AW-1:0] = tbl_addr_q;
      REG_TBL_DATA_LO:  read_data = mask_word(tbl_data_q, 1'b0);
      REG_TBL_DATA_HI:  read_data = mask_word(tbl_data_q, 1'b1);
      REG_ECC_INJECT: begin
        read_data[3:0] = inject_q.mem;
        read_data[4]   = inject_q.two_bits;
        read_data[8]   = inject_q.armed;
      end
      REG_POLICE_CFG: begin
        read_data[0]     = police_q[read_core].enable;
        read_data[15:8]  = police_q[read_core].peak_depth;
        read_data[27:16] = police_q[read_core].burst;
      end
      REG_POLICE_PEAK:  read_data[15:0] = police_q[read_core].peak_rate;
      REG_POLICE_SUST:  read_data[15:0] = police_q[read_core].sustained_rate;
      REG_STAT:         read_data = stat_data;
      REG_CORE_DROP0:   read_data = core_data;
      REG_CORE_DROP1:   read_data = core_data;
      default:          read_data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (setup) begin
      read_data_q <= read_data;
    end
  end

  // access phase
  assign tbl_wait = access && access_tbl_op != 2'b00 && tbl_state_q != TBL_DONE;
  assign write = access && pwrite_i && !access_error;

  assign pready_o = live_q && !tbl_wait;
  assign pslverr_o = access && access_error;
  assign prdata_o = read_data_q;

  // register writes
  always_comb begin
    cfg_d = cfg_q;
    police_d = police_q;
    int_enable_d = int_enable_q;
    int_clear = '0;
    core_flags_clear = '0;
    tbl_addr_d = tbl_addr_q;
    tbl_data_d = tbl_data_q;
    stream_clear_d = stream_clear_q;
    stream_clear_valid_d = 1'b0;
    resync_peer_d = resync_peer_q;
    resync_valid_d = 1'b0;
    inject_d = inject_q;
    inject_cancel_d = 1'b0;
    log_pop = 1'b0;
    log_clear_overflow = 1'b0;

    if (write) begin
      unique case (access_reg)
        REG_CTRL:         cfg_d.enable = pwdata_i[0];
        REG_LOCAL_EP:     cfg_d.local_ep = pwdata_i[5:0];
        REG_EPOCH:        cfg_d.epoch = pwdata_i[3:0];
        REG_CORE_ENABLE:  cfg_d.core_enable = pwdata_i[NUM_CORES-1:0];
        REG_RESET_ID:     cfg_d.reset_id = pwdata_i[7:0];
        REG_SUB_MASK_LO:  cfg_d.sub_mask = mask_write(cfg_q.sub_mask, pwdata_i, 1'b0);
        REG_SUB_MASK_HI:  cfg_d.sub_mask = mask_write(cfg_q.sub_mask, pwdata_i, 1'b1);
        REG_PEER_MASK_LO: cfg_d.peer_mask = mask_write(cfg_q.peer_mask, pwdata_i, 1'b0);
        REG_PEER_MASK_HI: cfg_d.peer_mask = mask_write(cfg_q.peer_mask, pwdata_i, 1'b1);
        REG_BASE_TIMEOUT: cfg_d.base_timeout = pwdata_i[15:0];
        REG_ACK_CTRL: begin
          cfg_d.ack_count = pwdata_i[3:0];
          cfg_d.ack_age   = pwdata_i[15:8];
        end
        REG_NAK_HOLDOFF:  cfg_d.nak_holdoff = pwdata_i[15:0];
        REG_TC_RESEND:    cfg_d.tc_resend = pwdata_i[15:0];
        REG_TICK_TIMEOUT: cfg_d.tick_timeout = pwdata_i[23:0];
        REG_RNR_CTRL: begin
          cfg_d.rnr_threshold = pwdata_i[9:0];
          cfg_d.rnr_pause     = pwdata_i[31:16];
        end
        REG_ROB_RESERVE:  cfg_d.rob_reserve = pwdata_i[9:0];
        REG_SILENCE:      cfg_d.silence_timeout = pwdata_i[23:0];
        REG_LOW_MARK:     cfg_d.low_mark = pwdata_i[9:0];
        REG_INT_STATUS:   int_clear = pwdata_i[NUM_INT-1:0];
        REG_INT_ENABLE:   int_enable_d = pwdata_i[NUM_INT-1:0];
        REG_CORE_FLAGS:   core_flags_clear = pwdata_i[NUM_CORES-1:0];
        REG_LOG_POP: begin
          log_pop            = 1'b1;
          log_clear_overflow = pwdata_i[8];
        end
        REG_TBL_ADDR:     tbl_addr_d = pwdata_i[MCAST_AW-1:0];
        REG_TBL_DATA_LO:  tbl_data_d = mask_write(tbl_data_q, pwdata_i, 1'b0);
        REG_TBL_DATA_HI:  tbl_data_d = mask_write(tbl_data_q, pwdata_i, 1'b1);
        REG_STREAM_CLEAR: begin
          stream_clear_d       = pwdata_i[STREAM_W-1:0];
          stream_clear_valid_d = 1'b1;
        end
        REG_RESYNC: begin
          resync_peer_d  = pwdata_i[EP_W-1:0];
          resync_valid_d = 1'b1;
        end
        REG_ECC_INJECT: begin
          if (!inject_q.armed) begin
            inject_d.armed    = 1'b1;
            inject_d.mem      = thr_mem_e'(pwdata_i[3:0]);
            inject_d.two_bits = pwdata_i[4];
          end else if (!pwdata_i[8]) begin
            inject_d.armed  = 1'b0;
            inject_cancel_d = 1'b1;
          end
        end
        REG_POLICE_CFG: begin
          police_d[access_core].enable     = pwdata_i[0];
          police_d[access_core].peak_depth = pwdata_i[15:8];
          police_d[access_core].burst      = pwdata_i[27:16];
        end
        REG_POLICE_PEAK:  police_d[access_core].peak_rate = pwdata_i[15:0];
        REG_POLICE_SUST:  police_d[access_core].sustained_rate = pwdata_i[15:0];
        default:          ;
      endcase
    end

    // the memory that took the request clears ARMED
    if (inject_done_i) begin
      inject_d.armed = 1'b0;
    end

    // a table read answer lands in TBL_DATA
    if (tbl_state_q == TBL_RSP && tbl_rsp_valid_i) begin
      tbl_data_d = tbl_rsp_data_i;
    end
  end

  // sticky flags, a set wins over a clear in the same cycle
  always_comb begin
    int_set = int_set_i;
    int_set[INT_ERROR_LOGGED] = int_set_i[INT_ERROR_LOGGED] || log_logged;
    int_set[INT_LOG_OVERFLOW] = int_set_i[INT_LOG_OVERFLOW] || log_lost;
    int_status_d = (int_status_q & ~int_clear) | int_set;
    core_flags_d = (core_flags_q & ~core_flags_clear) | core_flag_set_i;
  end

  // table commands
  always_comb begin
    tbl_state_d = tbl_state_q;
    unique case (tbl_state_q)
      TBL_IDLE: begin
        if (access && access_tbl_op != 2'b00) begin
          tbl_state_d = TBL_REQ;
        end
      end
      TBL_REQ: begin
        if (tbl_req_valid_o && tbl_req_ready_i) begin
          tbl_state_d = tbl_req_write_o ? TBL_DONE : TBL_RSP;
        end
      end
      TBL_RSP: begin
        if (tbl_rsp_valid_i) begin
          tbl_state_d = TBL_DONE;
        end
      end
      TBL_DONE: tbl_state_d = TBL_IDLE;
      default:  tbl_state_d = TBL_IDLE;
    endcase
  end

  // Requests wait for the init sweep, so a command issued early holds PREADY low until then.
  assign tbl_req_valid_o = tbl_state_q == TBL_REQ && init_done_i;
  assign tbl_req_write_o = access_tbl_op[0];
  assign tbl_req_addr_o  = tbl_addr_q;
  assign tbl_req_data_o  = tbl_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q               <= 1'b0;
      cfg_q                <= CfgReset;
      police_q             <= {NUM_CORES{PoliceReset}};
      int_status_q         <= '0;
      int_enable_q         <= '0;
      core_flags_q         <= '0;
      irq_q                <= 1'b0;
      tbl_addr_q           <= '0;
      tbl_data_q           <= '0;
      tbl_state_q          <= TBL_IDLE;
      stream_clear_q       <= '0;
      stream_clear_valid_q <= 1'b0;
      resync_peer_q        <= '0;
      resync_valid_q       <= 1'b0;
      inject_q             <= '{armed: 1'b0, mem: MEM_MCAST, two_bits: 1'b0};
      inject_cancel_q      <= 1'b0;
    end else begin
      live_q               <= 1'b1;
      cfg_q                <= cfg_d;
      police_q             <= police_d;
      int_status_q         <= int_status_d;
      int_enable_q         <= int_enable_d;
      core_flags_q         <= core_flags_d;
      irq_q                <= |(int_status_q & int_enable_q);
      tbl_addr_q           <= tbl_addr_d;
      tbl_data_q           <= tbl_data_d;
      tbl_state_q          <= tbl_state_d;
      stream_clear_q       <= stream_clear_d;
      stream_clear_valid_q <= stream_clear_valid_d;
      resync_peer_q        <= resync_peer_d;
      resync_valid_q       <= resync_valid_d;
      inject_q             <= inject_d;
      inject_cancel_q      <= inject_cancel_d;
    end
  end

  assign cfg_o = cfg_q;
  assign police_cfg_o = police_q;
  assign irq_o = irq_q;
  assign inject_o = inject_q;

  assign stream_clear_valid_o = stream_clear_valid_q;
  assign stream_clear_stream_o = stream_clear_q;
  assign resync_req_valid_o = resync_valid_q;
  assign resync_req_peer_o = resync_peer_q;

  // PPROT is ignored.
  // verilator lint_off UNUSEDSIGNAL
  logic pprot_unused;
  assign pprot_unused = ^pprot_i;
  // verilator lint_on UNUSEDSIGNAL

  // error log
  thr_err_log #(
      .LOG_COUNT_W(LogCountW),
      .LOG_OVF_W  (LogOvfW)
  ) u_err_log (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .err_valid_i     (err_valid_i),
      .err_rec_i       (err_rec_i),
      .err_lost_i      (err_lost_i),
      .pop_i           (log_pop),
      .clear_overflow_i(log_clear_overflow),
      .head_o          (log_head),
      .count_o         (log_count),
      .overflow_o      (log_overflow),
      .logged_o        (log_logged),
      .lost_o          (log_lost)
  );

  // statistics
  thr_stats #(
      .STAT_IDX_W(StatIdxW),
      .CORE_IDX_W(CoreIdxW)
  ) u_stats (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .stat_inc_i       (stat_inc_i),
      .core_drop_valid_i(core_drop_valid_i),
      .core_drop_cause_i(core_drop_cause_i),
      .stat_index_i     (stat_index),
      .stat_data_o      (stat_data),
      .core_index_i     (read_core),
      .core_word_i      (setup_reg == REG_CORE_DROP1),
      .core_data_o      (core_data)
  );

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(apb_enable_with_select, penable_i |-> psel_i)
  `THR_ASSERT_PAST(apb_setup_then_access, 1, $past(setup) |-> access)
  `THR_ASSERT_PAST(apb_access_after_setup, 1, access |-> $past(psel_i))
  `THR_ASSERT_PAST(apb_wait_holds, 1, $past(access && !pready_o) |-> access)
  `THR_ASSERT_PAST(apb_access_ends, 1, $past(access && pready_o) |-> !penable_i)
  `THR_ASSERT_PAST(apb_access_stable, 1, access |-> $stable(paddr_i) && $stable(pwrite_i)
                   && (!pwrite_i || ($stable(pwdata_i) && $stable(pstrb_i))))
  `THR_ASSERT_KNOWN(apb_select_known, psel_i)
  `THR_ASSERT_HANDSHAKE(tbl_req, tbl_req_valid_o, tbl_req_ready_i, {
                        tbl_req_write_o, tbl_req_addr_o, tbl_req_data_o})
  `THR_ASSERT(tbl_after_init, tbl_req_valid_o |-> init_done_i)
  `THR_ASSERT(tbl_rsp_expected, tbl_rsp_valid_i |-> tbl_state_q == TBL_RSP)
  `THR_ASSERT_PAST(tbl_rsp_two_after, 2, tbl_rsp_valid_i |-> $past
                   (tbl_req_valid_o && tbl_req_ready_i && !tbl_req_write_o, 2))
  `THR_ASSERT(error_never_waits, access && access_error |-> pready_o)
  // a memory written in the access cycle of a cancel still takes the flip and reports it
  `THR_ASSERT(inject_done_when_armed, inject_done_i |-> inject_q.armed || inject_cancel_q)
  `THR_COVER(inject_cancelled, inject_cancel_q)
  `THR_COVER(tbl_read_done, tbl_state_q == TBL_RSP && tbl_rsp_valid_i)
  `THR_COVER(int_set_and_clear, |(int_set & int_clear))
  // verilator lint_on SYNCASYNCNET

endmodule
