`include "thr_assert.svh"

module thr_rx_inbuf
  import thr_pkg::*;
  import thr_rx_pkg::*;
#(
    parameter int unsigned CTRL_VC = 0,
    parameter int unsigned DEPTH = VC0_CREDITS,
    parameter int unsigned MAX_FLITS = 1 + MAX_PAYLOAD_FLITS,
    localparam int unsigned PtrW = $clog2(DEPTH),
    localparam int unsigned FreeW = $clog2(MAX_FLITS + 1)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input logic     init_done_i,
    input thr_cfg_t cfg_i,

    // flits of this channel
    input  logic              flit_valid_i,
    input  logic              flit_last_i,
    input  logic [FLIT_W-1:0] flit_i,
    output logic              credit_o,

    // checked packets
    output logic                           good_o,
    output logic           [  AHEAD_W-1:0] good_ahead_min_o,
    output logic           [  AHEAD_W-1:0] good_ahead_max_o,
    output logic                           bad_o,
    output thr_err_cause_e                 bad_cause_o,
    output logic           [WIRE_EP_W-1:0] bad_src_o,

    // reader
    output logic [    PtrW:0] commit_ptr_o,
    input  logic [  PtrW-1:0] rd_addr_a_i,
    output logic [FLIT_W-1:0] rd_data_a_o,
    input  logic [  PtrW-1:0] rd_addr_b_i,
    output logic [FLIT_W-1:0] rd_data_b_o,
    input  logic [ FreeW-1:0] free_i
);

  localparam int unsigned CountW = 4;
  localparam int unsigned CreditW = $clog2(DEPTH + 1) + 1;
  localparam logic [CountW-1:0] MaxFlits = CountW'(MAX_FLITS);
  localparam logic [CRC_W-1:0] CrcInit = '1;

  typedef logic [PtrW:0] ptr_t;

  logic              [  FLIT_W-1:0] mem_q             [DEPTH];

  ptr_t                             wr_ptr_q;
  ptr_t                             wr_ptr_d;
  ptr_t                             start_ptr_q;
  ptr_t                             start_ptr_d;
  ptr_t                             commit_ptr_q;
  ptr_t                             free_ptr_q;
  logic              [  CountW-1:0] count_q;
  logic              [  CountW-1:0] count_d;
  logic                             too_long_q;
  logic                             too_long_d;
  logic              [  FLIT_W-1:0] header_q;
  thr_rx_hdr_check_t                hdr_check_q;
  logic              [   CRC_W-1:0] crc_q;
  logic              [   CRC_W-1:0] crc_d;
  logic                             payload_err_q;
  logic                             payload_err_d;
  logic              [ AHEAD_W-1:0] ahead_min_q;
  logic              [ AHEAD_W-1:0] ahead_min_d;
  logic              [ AHEAD_W-1:0] ahead_max_q;
  logic              [ AHEAD_W-1:0] ahead_max_d;

  // check stage
  logic                             chk_valid_q;
  logic              [  FLIT_W-1:0] chk_header_q;
  // verilator lint_off UNUSEDSIGNAL
  // the listed count is only needed while the payload arrives
  thr_rx_hdr_check_t                chk_hdr_check_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                             chk_payload_err_q;
  logic                             chk_too_long_q;
  logic              [  CountW-1:0] chk_count_q;
  logic              [   CRC_W-1:0] chk_crc_q;
  ptr_t                             chk_start_q;
  ptr_t                             chk_end_q;
  logic              [ AHEAD_W-1:0] chk_ahead_min_q;
  logic              [ AHEAD_W-1:0] chk_ahead_max_q;

  logic                             init_seen_q;
  logic              [ CreditW-1:0] credit_pend_q;
  logic              [ CreditW-1:0] credits_out_q;

  // arrival
  logic                             arrive;
  logic                             is_header;
  logic                             store;
  logic                             discard;
  logic                             rollback;
  ptr_t                             write_ptr;
  thr_rx_hdr_check_t                new_check;
  thr_rx_hdr_check_t                cur_check;
  logic              [  FLIT_W-1:0] cur_header;
  // verilator lint_off UNUSEDSIGNAL
  // payload checks read only the event count and the emission tick
  thr_data_hdr_t                    cur_data_hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic              [   CRC_W-1:0] crc_payload;
  logic                             flit_err;
  logic              [ AHEAD_W-1:0] flit_ahead_min;
  logic              [ AHEAD_W-1:0] flit_ahead_max;
  logic              [NFLITS_W-1:0] payload_index;

  assign arrive = flit_valid_i && init_seen_q;
  assign is_header = count_q == '0;
  assign store = arrive && count_q < MaxFlits && !too_long_q;
  assign discard = arrive && !store;
  assign write_ptr = rollback ? chk_start_q : wr_ptr_q;
  assign new_check = check_header(flit_i, cfg_i, 1'(CTRL_VC));
  assign cur_check = is_header ? new_check : hdr_check_q;
  assign cur_header = is_header ? flit_i : header_q;
  assign cur_data_hdr = cur_header;
  assign payload_index = NFLITS_W'(count_q - 1'b1);

  thr_crc32_step #(
      .BYTES(FLIT_BYTES)
  ) u_crc_payload (
      .crc_i (crc_q),
      .data_i(flit_i),
      .crc_o (crc_payload)
  );

  // payload field checks
  always_comb begin
    flit_ahead_min = '1;
    flit_ahead_max = '0;
    if (CTRL_VC != 0) begin
      flit_err = check_tclose_slots(flit_i, payload_index, hdr_check_q.listed);
    end else begin
      flit_err = check_events(
        flit_i,
        payload_index,
        cur_data_hdr.nevents,
        cur_data_hdr.emit_tick,
        flit_ahead_min,
        flit_ahead_max
      );
    end
  end

  // packet in arrival
  always_comb begin
    count_d = count_q;
    too_long_d = too_long_q;
    crc_d = crc_q;
    payload_err_d = payload_err_q;
    ahead_min_d = ahead_min_q;
    ahead_max_d = ahead_max_q;
    start_ptr_d = start_ptr_q;
    wr_ptr_d = write_ptr + ptr_t'(store);
    if (arrive) begin
      if (is_header) begin
        start_ptr_d = write_ptr;
        crc_d = CrcInit;
        payload_err_d = 1'b0;
        ahead_min_d = '1;
        ahead_max_d = '0;
      end else begin
        crc_d = crc_payload;
        payload_err_d = payload_err_q || flit_err;
        if (flit_ahead_min < ahead_min_q) ahead_min_d = flit_ahead_min;
        if (flit_ahead_max > ahead_max_q) ahead_max_d = flit_ahead_max;
      end
      too_long_d = too_long_q || count_q >= MaxFlits;
      count_d = (count_q == '1) ? count_q : count_q + 1'b1;
      if (flit_last_i) begin
        count_d = '0;
        too_long_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      start_ptr_q <= '0;
      count_q <= '0;
      too_long_q <= 1'b0;
      crc_q <= CrcInit;
      payload_err_q <= 1'b0;
      ahead_min_q <= '1;
      ahead_max_q <= '0;
      hdr_check_q <= '0;
      header_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      start_ptr_q <= start_ptr_d;
      count_q <= count_d;
      too_long_q <= too_long_d;
      crc_q <= crc_d;
      payload_err_q <= payload_err_d;
      ahead_min_q <= ahead_min_d;
      ahead_max_q <= ahead_max_d;
      if (arrive && is_header) begin
        hdr_check_q <= new_check;
        header_q <= flit_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      mem_q[write_ptr[PtrW-1:0]] <= flit_i;
    end
  end

  // tail moves to the check stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q <= 1'b0;
      chk_header_q <= '0;
      chk_hdr_check_q <= '0;
      chk_payload_err_q <= 1'b0;
      chk_too_long_q <= 1'b0;
      chk_count_q <= '0;
      chk_crc_q <= CrcInit;
      chk_start_q <= '0;
      chk_end_q <= '0;
      chk_ahead_min_q <= '0;
      chk_ahead_max_q <= '0;
    end else begin
      chk_valid_q <= arrive && flit_last_i;
      if (arrive && flit_last_i) begin
        chk_header_q <= cur_header;
        chk_hdr_check_q <= cur_check;
        chk_payload_err_q <= !is_header && payload_err_d;
        chk_too_long_q <= too_long_q || count_q >= MaxFlits;
        chk_count_q <= (count_q == '1) ? count_q : count_q + 1'b1;
        chk_crc_q <= is_header ? CrcInit : crc_payload;
        chk_start_q <= is_header ? write_ptr : start_ptr_q;
        chk_end_q <= wr_ptr_d;
        chk_ahead_min_q <= ahead_min_d;
        chk_ahead_max_q <= ahead_max_d;
      end
    end
  end

  // check stage: crc over the header, then the verdict
  logic           [CRC_W-1:0] crc_header;
  logic                       crc_err;
  logic                       length_err;
  thr_err_cause_e             cause;
  // verilator lint_off UNUSEDSIGNAL
  // the verdict reads only the crc and the source
  thr_data_hdr_t              chk_data_hdr;
  // verilator lint_on UNUSEDSIGNAL

  assign chk_data_hdr = chk_header_q;

  thr_crc32_step #(
      .BYTES(HDR_CRC_BYTES)
  ) u_crc_header (
      .crc_i (chk_crc_q),
      .data_i(chk_header_q[HDR_CRC_BYTES*8-1:0]),
      .crc_o (crc_header)
  );

  assign crc_err = ~crc_header != chk_data_hdr.crc;
  assign length_err = chk_too_long_q || chk_hdr_check_q.length_err ||
      chk_count_q != chk_hdr_check_q.length;

  always_comb begin
    cause = ERR_NONE;
    if (crc_err) cause = ERR_CRC;
    else if (length_err) cause = ERR_LENGTH;
    else if (chk_hdr_check_q.type_err) cause = ERR_TYPE;
    else if (chk_hdr_check_q.field_err || chk_payload_err_q) cause = ERR_FIELD;
    else if (chk_hdr_check_q.dest_err) cause = ERR_DEST;
    else if (chk_hdr_check_q.source_err) cause = ERR_SOURCE;
  end

  assign rollback = chk_valid_q && cause != ERR_NONE;
  assign good_o = chk_valid_q && cause == ERR_NONE;
  assign good_ahead_min_o = chk_ahead_min_q;
  assign good_ahead_max_o = chk_ahead_max_q;
  assign bad_o = rollback;
  assign bad_cause_o = cause;
  assign bad_src_o = chk_data_hdr.src;

  // committed flits and free space
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ptr_q <= '0;
      free_ptr_q   <= '0;
    end else begin
      if (good_o) begin
        commit_ptr_q <= chk_end_q;
      end
      free_ptr_q <= free_ptr_q + ptr_t'(free_i);
    end
  end

  assign commit_ptr_o = commit_ptr_q;
  assign rd_data_a_o  = mem_q[rd_addr_a_i];
  assign rd_data_b_o  = mem_q[rd_addr_b_i];

  // credit return, one pulse per cycle
  // The pulse leaves from a register loaded from the next pending count, so the port keeps the
  // cycle of a pulse taken straight from the count.
  logic [CreditW-1:0] credit_add;
  logic [CreditW-1:0] credit_pend_d;
  logic               init_seen_d;
  logic               credit_q;

  assign credit_o = credit_q;
  assign credit_add = CreditW'(free_i) + CreditW'(discard) +
      (rollback ? CreditW'(ptr_t'(chk_end_q - chk_start_q)) : '0);

  always_comb begin
    if (!init_seen_q) begin
      init_seen_d   = init_done_i;
      credit_pend_d = init_done_i ? CreditW'(DEPTH) : '0;
    end else begin
      init_seen_d   = 1'b1;
      credit_pend_d = credit_pend_q + credit_add - CreditW'(credit_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q   <= 1'b0;
      credit_pend_q <= '0;
      credits_out_q <= '0;
      credit_q      <= 1'b0;
    end else begin
      init_seen_q   <= init_seen_d;
      credit_pend_q <= credit_pend_d;
      credits_out_q <= credits_out_q + CreditW'(credit_q) - CreditW'(arrive);
      credit_q      <= init_seen_d && credit_pend_d != '0;
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(flit_has_credit, flit_valid_i |-> credits_out_q != '0)
  `THR_ASSERT(credit_from_count, credit_q == (init_seen_q && credit_pend_q != '0))
  `THR_ASSERT(no_flit_before_init, flit_valid_i |-> init_seen_q)
  `THR_ASSERT(no_overflow, ptr_t'(wr_ptr_q - free_ptr_q) <= ptr_t'(DEPTH))
  `THR_ASSERT(commit_behind_write,
              ptr_t'(commit_ptr_q - free_ptr_q) <= ptr_t'(wr_ptr_q - free_ptr_q))
  `THR_ASSERT(
      credits_conserved,
      init_seen_q |-> credit_pend_q + credits_out_q + CreditW'(ptr_t'(wr_ptr_q - free_ptr_q)) == CreditW'(DEPTH))
  `THR_ASSERT(free_within_commit, ptr_t'(free_i) <= ptr_t'(commit_ptr_q - free_ptr_q))
  `THR_ASSERT_KNOWN(flit_valid_known, flit_valid_i)
  `THR_COVER(rollback_with_new_header, rollback && arrive)
  `THR_COVER(discard_long_packet, discard)
  // verilator lint_on SYNCASYNCNET

endmodule
