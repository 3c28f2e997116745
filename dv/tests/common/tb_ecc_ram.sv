`include "common/thr_ecc.svh"

// wraps the wrapper so the test can also force any flip pattern onto the code word
module tb_ecc_ram #(
    parameter  int unsigned WORDS    = 256,
    parameter  int unsigned WIDTH    = 64,
    parameter  bit          TWO_PORT = 0,
    localparam int unsigned CODE_W   = `THR_ECC_CODE_W(WIDTH)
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
    output logic                     inj_done_o,
    input  logic                     flip_enable_i,
    input  logic [       CODE_W-1:0] flip_mask_i
);

  thr_ecc_ram #(
      .WORDS   (WORDS),
      .WIDTH   (WIDTH),
      .TWO_PORT(TWO_PORT)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(init_done_o),
      .rd_req_i   (rd_req_i),
      .rd_addr_i  (rd_addr_i),
      .rd_data_o  (rd_data_o),
      .wr_req_i   (wr_req_i),
      .wr_addr_i  (wr_addr_i),
      .wr_data_i  (wr_data_i),
      .err_cor_o  (err_cor_o),
      .err_unc_o  (err_unc_o),
      .err_addr_o (err_addr_o),
      .inj_arm_i  (inj_arm_i),
      .inj_two_i  (inj_two_i),
      .inj_done_o (inj_done_o)
  );

  always @(flip_enable_i or flip_mask_i) begin
    if (flip_enable_i) begin
      force u_dut.flip_mask = flip_mask_i;
    end else begin
      release u_dut.flip_mask;
    end
  end

endmodule
