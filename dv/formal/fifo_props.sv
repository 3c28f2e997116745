module fifo_props #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_valid_i,
    input logic [WIDTH-1:0] push_data_i,
    input logic             pop_ready_i
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam int unsigned PtrWidth = $clog2(DEPTH);

  logic push_ready, pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [CountWidth-1:0] count;

  thr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // reference queue, head at slot zero
  logic [WIDTH-1:0] model_q[DEPTH];
  logic [CountWidth-1:0] model_count;
  logic push, pop;

  assign push = push_valid_i && push_ready;
  assign pop = pop_valid && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (pop) model_q[i] <= (i + 1 < DEPTH) ? model_q[i+1] : model_q[i];
      end
      if (push) model_q[pop ? model_count - 1 : model_count] <= push_data_i;
      model_count <= model_count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // outputs follow the reference
  always_comb begin
    if (rst_ni && started) begin
      assert (count == model_count);
      assert (model_count <= DEPTH);
      assert (push_ready == (model_count != DEPTH));
      assert (pop_valid == (model_count != 0));
      if (pop_valid) assert (pop_data == model_q[0]);
    end
  end

  // storage and pointers hold the reference, for induction
  always_comb begin
    if (rst_ni && started) begin
      assert (dut.write_ptr_q < DEPTH && dut.read_ptr_q < DEPTH);
      assert ((PtrWidth + 1)'(dut.write_ptr_q + DEPTH - dut.read_ptr_q) % DEPTH == model_count % DEPTH);
      for (int i = 0; i < DEPTH; i++) begin
        if (i < model_count) assert (dut.mem_q[(dut.read_ptr_q + i) % DEPTH] == model_q[i]);
      end
    end
  end

endmodule
