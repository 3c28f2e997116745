module thr_crc32_step #(
    parameter int unsigned BYTES = 16
) (
    input  logic [         31:0] crc_i,
    input  logic [8*BYTES-1 : 0] data_i,
    output logic [         31:0] crc_o
);

  localparam int unsigned DataW = 8 * BYTES;
  localparam int unsigned InW = 32 + DataW;
  localparam logic [31:0] Polynomial = 32'hEDB8_8320;

  typedef logic [31:0][InW-1:0] matrix_t;

  // constant table: which inputs ({data, crc}) feed each output bit
  function automatic matrix_t step_matrix();
    matrix_t matrix;
    logic [31:0][InW-1:0] state;
    logic [InW-1:0] feedback;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      state[bit_index] = '0;
      state[bit_index][bit_index] = 1'b1;
    end
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      feedback = state[0];
      feedback[32+bit_index] = feedback[32+bit_index] ^ 1'b1;
      for (int unsigned out = 0; out < 31; out++) begin
        state[out] = state[out+1] ^ (Polynomial[out] ? feedback : '0);
      end
      state[31] = Polynomial[31] ? feedback : '0;
    end
    matrix = state;
    return matrix;
  endfunction

  localparam matrix_t StepMatrix = step_matrix();

  // each output is one balanced xor tree over its inputs
  logic [InW-1:0] step_in;

  assign step_in = {data_i, crc_i};

  always_comb begin
    for (int unsigned out = 0; out < 32; out++) begin
      crc_o[out] = ^(step_in & StepMatrix[out]);
    end
  end

endmodule
