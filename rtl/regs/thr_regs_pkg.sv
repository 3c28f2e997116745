package thr_regs_pkg;
  import thr_pkg::*;

  parameter int unsigned REG_INDEX_W = 6;

  // register offsets
  parameter logic [APB_AW-1:0] ADDR_ID = 12'h000;
  parameter logic [APB_AW-1:0] ADDR_CONFIG = 12'h004;
  parameter logic [APB_AW-1:0] ADDR_CTRL = 12'h008;
  parameter logic [APB_AW-1:0] ADDR_STATUS = 12'h00c;
  parameter logic [APB_AW-1:0] ADDR_LOCAL_EP = 12'h010;
  parameter logic [APB_AW-1:0] ADDR_EPOCH = 12'h014;
  parameter logic [APB_AW-1:0] ADDR_CORE_ENABLE = 12'h018;
  parameter logic [APB_AW-1:0] ADDR_RESET_ID = 12'h01c;
  parameter logic [APB_AW-1:0] ADDR_SUB_MASK_LO = 12'h020;
  parameter logic [APB_AW-1:0] ADDR_SUB_MASK_HI = 12'h024;
  parameter logic [APB_AW-1:0] ADDR_PEER_MASK_LO = 12'h028;
  parameter logic [APB_AW-1:0] ADDR_PEER_MASK_HI = 12'h02c;
  parameter logic [APB_AW-1:0] ADDR_BASE_TIMEOUT = 12'h030;
  parameter logic [APB_AW-1:0] ADDR_ACK_CTRL = 12'h034;
  parameter logic [APB_AW-1:0] ADDR_NAK_HOLDOFF = 12'h038;
  parameter logic [APB_AW-1:0] ADDR_TC_RESEND = 12'h03c;
  parameter logic [APB_AW-1:0] ADDR_TICK_TIMEOUT = 12'h040;
  parameter logic [APB_AW-1:0] ADDR_RNR_CTRL = 12'h044;
  parameter logic [APB_AW-1:0] ADDR_ROB_RESERVE = 12'h048;
  parameter logic [APB_AW-1:0] ADDR_RELEASE_TICK = 12'h04c;
  parameter logic [APB_AW-1:0] ADDR_CREDITS = 12'h050;
  parameter logic [APB_AW-1:0] ADDR_FREE = 12'h054;
  parameter logic [APB_AW-1:0] ADDR_PAIR_UP_LO = 12'h058;
  parameter logic [APB_AW-1:0] ADDR_PAIR_UP_HI = 12'h05c;
  parameter logic [APB_AW-1:0] ADDR_INT_STATUS = 12'h060;
  parameter logic [APB_AW-1:0] ADDR_INT_ENABLE = 12'h064;
  parameter logic [APB_AW-1:0] ADDR_CORE_FLAGS = 12'h068;
  parameter logic [APB_AW-1:0] ADDR_LOG_STATUS = 12'h070;
  parameter logic [APB_AW-1:0] ADDR_LOG_DATA0 = 12'h074;
  parameter logic [APB_AW-1:0] ADDR_LOG_DATA1 = 12'h078;
  parameter logic [APB_AW-1:0] ADDR_LOG_POP = 12'h07c;
  parameter logic [APB_AW-1:0] ADDR_TBL_ADDR = 12'h080;
  parameter logic [APB_AW-1:0] ADDR_TBL_DATA_LO = 12'h084;
  parameter logic [APB_AW-1:0] ADDR_TBL_DATA_HI = 12'h088;
  parameter logic [APB_AW-1:0] ADDR_TBL_CMD = 12'h08c;
  parameter logic [APB_AW-1:0] ADDR_STREAM_CLEAR = 12'h090;
  parameter logic [APB_AW-1:0] ADDR_ECC_INJECT = 12'h094;
  parameter logic [APB_AW-1:0] ADDR_RESYNC = 12'h098;
  parameter logic [APB_AW-1:0] ADDR_SILENCE = 12'h09c;
  parameter logic [APB_AW-1:0] ADDR_LOW_MARK = 12'h0a0;
  parameter logic [APB_AW-1:0] ADDR_POLICE_BASE = 12'h100;
  parameter logic [APB_AW-1:0] ADDR_STAT_BASE = 12'h400;
  parameter logic [APB_AW-1:0] ADDR_CORE_DROP_BASE = 12'h600;
  parameter int unsigned POLICE_STRIDE = 16;
  parameter int unsigned CORE_DROP_STRIDE = 8;
  parameter int unsigned STAT_STRIDE = 4;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG,
    REG_CTRL,
    REG_STATUS,
    REG_LOCAL_EP,
    REG_EPOCH,
    REG_CORE_ENABLE,
    REG_RESET_ID,
    REG_SUB_MASK_LO,
    REG_SUB_MASK_HI,
    REG_PEER_MASK_LO,
    REG_PEER_MASK_HI,
    REG_BASE_TIMEOUT,
    REG_ACK_CTRL,
    REG_NAK_HOLDOFF,
    REG_TC_RESEND,
    REG_TICK_TIMEOUT,
    REG_RNR_CTRL,
    REG_ROB_RESERVE,
    REG_RELEASE_TICK,
    REG_CREDITS,
    REG_FREE,
    REG_PAIR_UP_LO,
    REG_PAIR_UP_HI,
    REG_INT_STATUS,
    REG_INT_ENABLE,
    REG_CORE_FLAGS,
    REG_LOG_STATUS,
    REG_LOG_DATA0,
    REG_LOG_DATA1,
    REG_LOG_POP,
    REG_TBL_ADDR,
    REG_TBL_DATA_LO,
    REG_TBL_DATA_HI,
    REG_TBL_CMD,
    REG_STREAM_CLEAR,
    REG_ECC_INJECT,
    REG_RESYNC,
    REG_SILENCE,
    REG_LOW_MARK,
    REG_POLICE_CFG,
    REG_POLICE_PEAK,
    REG_POLICE_SUST,
    REG_STAT,
    REG_CORE_DROP0,
    REG_CORE_DROP1
  } thr_reg_e;

  typedef struct packed {
    thr_reg_e               name;
    logic [REG_INDEX_W-1:0] index;
    logic                   read_only;
  } thr_reg_decode_t;

endpackage
