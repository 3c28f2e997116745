// Stand-in for thr_ecc_ram in the proofs: a flop array with the same ports and read timing,
// ready from reset and without errors.
module thr_ecc_ram #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 64,
    parameter bit TWO_PORT = 0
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

  logic [WIDTH-1:0] mem_q[WORDS];
  logic [WIDTH-1:0] read_q;
  logic [$clog2(WORDS)-1:0] read_addr_q;
  logic read;

  // a single-port array keeps the write and drops the read
  assign read = rd_req_i && (TWO_PORT || !wr_req_i);

  // a read of the address being written returns the old word
  always_ff @(posedge clk_i) begin
    if (wr_req_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
    if (read) begin
      read_q <= mem_q[rd_addr_i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_addr_q <= '0;
    end else begin
      if (read) begin
        read_addr_q <= rd_addr_i;
      end
    end
  end

  assign init_done_o = 1'b1;
  assign err_unc_o = 1'b0;
  assign rd_data_o = read_q;
  assign err_cor_o = 1'b0;
  assign err_addr_o = read_addr_q;
  assign inj_done_o = 1'b0;

  logic unused;
  assign unused = inj_arm_i ^ inj_two_i;

endmodule
