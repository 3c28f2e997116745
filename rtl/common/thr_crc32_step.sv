module thr_crc32_step #(
    parameter int unsigned BYTES = 16
) (
    input  logic [         31:0] crc_i,
    input  logic [8*BYTES-1 : 0] data_i,
    output logic [         31:0] crc_o
);

  localparam logic [31:0] Polynomial = 32'hEDB8_8320;

  // reflected crc, data bit 0 first
  always_comb begin
    logic [31:0] state;
    logic feedback;
    state = crc_i;
    for (int unsigned bit_index = 0; bit_index < 8 * BYTES; bit_index++) begin
      feedback = state[0] ^ data_i[bit_index];
      state = (state >> 1) ^ ({32{feedback}} & Polynomial);
    end
    crc_o = state;
  end

endmodule
