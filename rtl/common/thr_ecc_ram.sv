`include "thr_assert.svh"
`include "common/thr_ecc.svh"

module thr_ecc_ram #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 64,
    parameter bit TWO_PORT = 0,
    localparam int unsigned CODE_W = `THR_ECC_CODE_W(WIDTH)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    output logic                     init_done_o,
    input  logic                     rd_req_i,
    input  logic [$clog2(WORDS)-1:0] rd_addr_i,
    output logic [        WIDTH-1:0] rd_data_o,
    input  logic                     wr_req_i,
    input  logic [$clog2(WORDS)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    output logic                     err_cor_o,
    output logic                     err_unc_o,
    output logic [$clog2(WORDS)-1:0] err_addr_o,
    input  logic                     inj_arm_i,
    input  logic                     inj_two_i,
    output logic                     inj_done_o
);

  localparam int unsigned AddrWidth = unsigned'($clog2(WORDS));
  localparam int unsigned SliceWidth = 64;
  localparam int unsigned SliceCodeWidth = `THR_SECDED_CODE_W(SliceWidth);
  localparam int unsigned Slices = (WIDTH + SliceWidth - 1) / SliceWidth;
  localparam int unsigned LastSliceWidth = WIDTH - (Slices - 1) * SliceWidth;
  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(WORDS - 1);

  logic init_active_q;
  logic [AddrWidth-1:0] init_addr_q;
  logic read;
  logic write;
  logic [CODE_W-1:0] write_code;
  logic [CODE_W-1:0] ram_wdata;
  logic [CODE_W-1:0] ram_rdata;
  logic [Slices-1:0] slice_cor;
  logic [Slices-1:0] slice_unc;
  logic read_valid_q;
  logic [AddrWidth-1:0] read_addr_q;
  logic inject;
  logic inj_taken_q;
  logic inj_done_q;
  logic [CODE_W-1:0] flip_mask;

  // init sweep, one zero code word per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_addr_q   <= '0;
    end else if (init_active_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == LastAddr) begin
        init_active_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !init_active_q;

  // A single-port array cannot serve a read and a write together. The write is kept and the
  // read is dropped.
  assign write = init_done_o && wr_req_i;
  assign read = init_done_o && rd_req_i && (TWO_PORT || !wr_req_i);

  // encode per slice
  for (genvar s = 0; s < Slices; s++) begin : g_slice
    localparam int unsigned DataWidth = (s == Slices - 1) ? LastSliceWidth : SliceWidth;
    localparam int unsigned CodeWidth = `THR_SECDED_CODE_W(DataWidth);
    localparam int unsigned DataBase = s * SliceWidth;
    localparam int unsigned CodeBase = s * SliceCodeWidth;

    thr_secded_enc #(
        .DATA_W(DataWidth)
    ) u_enc (
        .data_i(wr_data_i[DataBase+:DataWidth]),
        .code_o(write_code[CodeBase+:CodeWidth])
    );

    thr_secded_dec #(
        .DATA_W(DataWidth)
    ) u_dec (
        .code_i(ram_rdata[CodeBase+:CodeWidth]),
        .data_o(rd_data_o[DataBase+:DataWidth]),
        .err_cor_o(slice_cor[s]),
        .err_unc_o(slice_unc[s])
    );
  end

  // error injection
  // A request stays armed until the done pulse has travelled back to the registers, so the
  // taken flag holds off a second flip until the arm input has dropped. The mask does not wait
  // for the write request, which keeps that request off the write data path.
  assign inject = write && inj_arm_i && !inj_taken_q;
  assign flip_mask = (inj_arm_i && !inj_taken_q && !init_active_q) ?
      (inj_two_i ? CODE_W'(3) : CODE_W'(1)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_taken_q <= 1'b0;
      inj_done_q  <= 1'b0;
    end else begin
      inj_taken_q <= inj_arm_i && (inj_taken_q || inject);
      inj_done_q  <= inject;
    end
  end

  assign inj_done_o = inj_done_q;

  assign ram_wdata  = (init_active_q ? '0 : write_code) ^ flip_mask;

  // array
  if (TWO_PORT) begin : g_two_port
    thr_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk_i(clk_i),
        .re_i(read),
        .raddr_i(rd_addr_i),
        .rdata_o(ram_rdata),
        .we_i(init_active_q || write),
        .waddr_i(init_active_q ? init_addr_q : wr_addr_i),
        .wdata_i(ram_wdata)
    );
  end else begin : g_single_port
    thr_ram_1p #(
        .WORDS(WORDS),
        .WIDTH(CODE_W)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(init_active_q || write || read),
        .we_i(init_active_q || write),
        .addr_i(init_active_q ? init_addr_q : (write ? wr_addr_i : rd_addr_i)),
        .wdata_i(ram_wdata),
        .rdata_o(ram_rdata)
    );
  end

  // read status
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_addr_q  <= '0;
    end else begin
      read_valid_q <= read;
      if (read) begin
        read_addr_q <= rd_addr_i;
      end
    end
  end

  assign err_cor_o  = read_valid_q && (|slice_cor);
  assign err_unc_o  = read_valid_q && (|slice_unc);
  assign err_addr_o = read_addr_q;

  // checks
  // The checks sample rst_ni through disable iff, which Verilator reports as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(no_request_during_init, !init_done_o |-> !rd_req_i && !wr_req_i)
  if (!TWO_PORT) begin : g_single_port_check
    `THR_ASSERT(one_access_per_cycle, !(rd_req_i && wr_req_i))
  end
  `THR_ASSERT_PAST(init_done_stays, 1, $past(init_done_o) |-> init_done_o)
  `THR_ASSERT_KNOWN(rd_req_known, rd_req_i)
  `THR_ASSERT_KNOWN(wr_req_known, wr_req_i)
  `THR_ASSERT_KNOWN(inj_arm_known, inj_arm_i)
  `THR_ASSERT_PAST(one_flip_per_arm, 1, $past(inject) |-> inj_done_o && !inject)
  `THR_ASSERT_KNOWN(read_data_known, read_valid_q ? rd_data_o : '0)
  `THR_COVER(corrected_seen, err_cor_o)
  `THR_COVER(uncorrectable_seen, err_unc_o)
  `THR_COVER(back_to_back_reads, read_valid_q && read)
  `THR_COVER(injected, inj_done_o)
  // verilator lint_on SYNCASYNCNET

endmodule
