`include "thr_assert.svh"

module thr_regs_decode
  import thr_pkg::*;
  import thr_regs_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // setup phase
    input  logic                       setup_i,
    input  logic     [     APB_AW-1:0] paddr_i,
    input  logic                       pwrite_i,
    // verilator lint_off UNUSEDSIGNAL
    // only the fields checked before the write are read here
    input  logic     [     APB_DW-1:0] pwdata_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [   APB_DW/8-1:0] pstrb_i,
    output thr_reg_e                   setup_reg_o,
    output logic     [REG_INDEX_W-1:0] setup_index_o,

    // access phase
    output thr_reg_e                   access_reg_o,
    output logic     [REG_INDEX_W-1:0] access_index_o,
    output logic                       access_error_o,
    output logic     [            1:0] access_tbl_op_o
);

  // address decode
  function automatic thr_reg_decode_t decode(input logic [APB_AW-1:0] addr);
    thr_reg_decode_t              result;
    logic            [APB_AW-1:0] police_offset;
    logic            [APB_AW-1:0] stat_offset;
    logic            [APB_AW-1:0] drop_offset;

    result = '{name: REG_NONE, index: '0, read_only: 1'b0};
    police_offset = addr - ADDR_POLICE_BASE;
    stat_offset = addr - ADDR_STAT_BASE;
    drop_offset = addr - ADDR_CORE_DROP_BASE;

    unique case (addr)
      ADDR_ID:           result.name = REG_ID;
      ADDR_CONFIG:       result.name = REG_CONFIG;
      ADDR_CTRL:         result.name = REG_CTRL;
      ADDR_STATUS:       result.name = REG_STATUS;
      ADDR_LOCAL_EP:     result.name = REG_LOCAL_EP;
      ADDR_EPOCH:        result.name = REG_EPOCH;
      ADDR_CORE_ENABLE:  result.name = REG_CORE_ENABLE;
      ADDR_RESET_ID:     result.name = REG_RESET_ID;
      ADDR_SUB_MASK_LO:  result.name = REG_SUB_MASK_LO;
      ADDR_SUB_MASK_HI:  result.name = REG_SUB_MASK_HI;
      ADDR_PEER_MASK_LO: result.name = REG_PEER_MASK_LO;
      ADDR_PEER_MASK_HI: result.name = REG_PEER_MASK_HI;
      ADDR_BASE_TIMEOUT: result.name = REG_BASE_TIMEOUT;
      ADDR_ACK_CTRL:     result.name = REG_ACK_CTRL;
      ADDR_NAK_HOLDOFF:  result.name = REG_NAK_HOLDOFF;
      ADDR_TC_RESEND:    result.name = REG_TC_RESEND;
      ADDR_TICK_TIMEOUT: result.name = REG_TICK_TIMEOUT;
      ADDR_RNR_CTRL:     result.name = REG_RNR_CTRL;
      ADDR_ROB_RESERVE:  result.name = REG_ROB_RESERVE;
      ADDR_RELEASE_TICK: result.name = REG_RELEASE_TICK;
      ADDR_CREDITS:      result.name = REG_CREDITS;
      ADDR_FREE:         result.name = REG_FREE;
      ADDR_PAIR_UP_LO:   result.name = REG_PAIR_UP_LO;
      ADDR_PAIR_UP_HI:   result.name = REG_PAIR_UP_HI;
      ADDR_INT_STATUS:   result.name = REG_INT_STATUS;
      ADDR_INT_ENABLE:   result.name = REG_INT_ENABLE;
      ADDR_CORE_FLAGS:   result.name = REG_CORE_FLAGS;
      ADDR_LOG_STATUS:   result.name = REG_LOG_STATUS;
      ADDR_LOG_DATA0:    result.name = REG_LOG_DATA0;
      ADDR_LOG_DATA1:    result.name = REG_LOG_DATA1;
      ADDR_LOG_POP:      result.name = REG_LOG_POP;
      ADDR_TBL_ADDR:     result.name = REG_TBL_ADDR;
      ADDR_TBL_DATA_LO:  result.name = REG_TBL_DATA_LO;
      ADDR_TBL_DATA_HI:  result.name = REG_TBL_DATA_HI;
      ADDR_TBL_CMD:      result.name = REG_TBL_CMD;
      ADDR_STREAM_CLEAR: result.name = REG_STREAM_CLEAR;
      ADDR_ECC_INJECT:   result.name = REG_ECC_INJECT;
      ADDR_RESYNC:       result.name = REG_RESYNC;
      ADDR_SILENCE:      result.name = REG_SILENCE;
      ADDR_LOW_MARK:     result.name = REG_LOW_MARK;
      default:           result.name = REG_NONE;
    endcase

    // per-core policer settings
    if (addr >= ADDR_POLICE_BASE && addr < ADDR_POLICE_BASE + APB_AW'(POLICE_STRIDE * NUM_CORES) &&
        police_offset[1:0] == 2'd0) begin
      result.index = REG_INDEX_W'(police_offset / POLICE_STRIDE);
      unique case (police_offset[3:2])
        2'd0:    result.name = REG_POLICE_CFG;
        2'd1:    result.name = REG_POLICE_PEAK;
        2'd2:    result.name = REG_POLICE_SUST;
        default: result.name = REG_NONE;
      endcase
    end

    // statistics
    if (addr >= ADDR_STAT_BASE && addr < ADDR_STAT_BASE + APB_AW'(STAT_STRIDE * NUM_STATS) &&
        stat_offset[1:0] == 2'd0) begin
      result.index = REG_INDEX_W'(stat_offset / STAT_STRIDE);
      result.name  = REG_STAT;
    end

    // per-core drop counters
    if (addr >= ADDR_CORE_DROP_BASE &&
        addr < ADDR_CORE_DROP_BASE + APB_AW'(CORE_DROP_STRIDE * NUM_CORES) &&
        drop_offset[1:0] == 2'd0) begin
      result.index = REG_INDEX_W'(drop_offset / CORE_DROP_STRIDE);
      result.name  = drop_offset[2] ? REG_CORE_DROP1 : REG_CORE_DROP0;
    end

    result.read_only = result.name inside {REG_ID, REG_CONFIG, REG_STATUS, REG_RELEASE_TICK,
                                           REG_CREDITS, REG_FREE, REG_PAIR_UP_LO,
                                           REG_PAIR_UP_HI, REG_LOG_STATUS,
                                           REG_LOG_DATA0, REG_LOG_DATA1, REG_STAT,
                                           REG_CORE_DROP0, REG_CORE_DROP1};
    return result;
  endfunction

  thr_reg_decode_t                   setup_decode;
  logic                              setup_error;
  logic            [            1:0] setup_tbl_op;
  thr_reg_e                          access_reg_q;
  logic            [REG_INDEX_W-1:0] access_index_q;
  logic                              access_error_q;
  logic            [            1:0] access_tbl_op_q;

  assign setup_decode = decode(paddr_i);
  assign setup_tbl_op = (pwrite_i && setup_decode.name == REG_TBL_CMD) ? pwdata_i[1:0] : 2'b00;
  assign setup_error = setup_decode.name == REG_NONE ||
                       (pwrite_i && (setup_decode.read_only || pstrb_i != '1 ||
                                     setup_tbl_op == 2'b11 ||
                                     (setup_decode.name == REG_ECC_INJECT &&
                                      pwdata_i[3:0] >= 4'(NUM_MEMS)) ||
                                     (setup_decode.name == REG_RESYNC &&
                                      {1'b0, pwdata_i[5:0]} >= 7'(NUM_ENDPOINTS))));

  assign setup_reg_o = setup_decode.name;
  assign setup_index_o = setup_decode.index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_reg_q    <= REG_NONE;
      access_index_q  <= '0;
      access_error_q  <= 1'b0;
      access_tbl_op_q <= 2'b00;
    end else if (setup_i) begin
      access_reg_q    <= setup_decode.name;
      access_index_q  <= setup_decode.index;
      access_error_q  <= setup_error;
      access_tbl_op_q <= setup_error ? 2'b00 : setup_tbl_op;
    end
  end

  assign access_reg_o = access_reg_q;
  assign access_index_o = access_index_q;
  assign access_error_o = access_error_q;
  assign access_tbl_op_o = access_tbl_op_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_PAST(unknown_address_refused, 1,
                   $past(setup_i && setup_decode.name == REG_NONE) |-> access_error_q)
  `THR_ASSERT(table_op_only_on_command, access_tbl_op_q != 2'b00 |-> access_reg_q == REG_TBL_CMD)
  // verilator lint_on SYNCASYNCNET

endmodule
