module fakeram_32x46 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [4:0] addr_in,
    input logic [45:0] wd_in,
    output logic [45:0] rd_out
);

  thr_fakeram_model #(
      .WORDS(32),
      .BITS (46)
  ) u_model (
      .clk_i(clk),
      .ce_i(ce_in),
      .we_i(we_in),
      .addr_i(addr_in),
      .wdata_i(wd_in),
      .rdata_o(rd_out)
  );

endmodule
