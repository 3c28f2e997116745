module asm_window_props
  import thr_pkg::*;
  import thr_asm_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           run_i,
    input logic            [         1:0] in_valid_i,
    input logic            [STREAM_W-1:0] in_stream_a_i,
    input logic            [STREAM_W-1:0] in_stream_b_i,
    input logic            [         1:0] consumed_i,
    input logic            [OPEN_ASM-1:0] open_i,
    input logic            [OPEN_ASM-1:0] free_pick_i,
    input logic                           open_a_i,
    input logic                           open_b_i,
    input logic            [OPEN_ASM-1:0] close_set_i
);

  localparam int unsigned Slots = WINDOW_SLOTS;
  localparam int unsigned ModelW = $clog2(Slots + 3);

  logic [1:0] in_ready;
  thr_copy_t [1:0] in_copy;
  thr_copy_t [1:0] head;
  logic [1:0] head_valid;
  logic [1:0][OPEN_ASM-1:0] match;
  logic [OPEN_ASM-1:0][STREAM_W-1:0] stream;

  // The window moves whole copies, so copies that differ in their stream alone stand for any
  // data.
  always_comb begin
    in_copy = '0;
    in_copy[0].stream = in_stream_a_i;
    in_copy[1].stream = in_stream_b_i;
    stream = '0;
  end

  thr_asm_window dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run_i),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready),
      .in_copy_i   (in_copy),
      .head_o      (head),
      .head_valid_o(head_valid),
      .consumed_i  (consumed_i),
      .open_i      (open_i),
      .stream_i    (stream),
      .free_pick_i (free_pick_i),
      .open_a_i    (open_a_i),
      .open_b_i    (open_b_i),
      .close_set_i (close_set_i),
      .match_o     (match)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // the multicast unit offers lane 1 only with lane 0, and the decide stage takes only copies
  // it holds, lane 1 only with lane 0
  always_comb begin
    assume (!in_valid_i[1] || in_valid_i[0]);
    assume (!consumed_i[1] || consumed_i[0]);
    assume (!consumed_i[0] || head_valid[0]);
    assume (!consumed_i[1] || head_valid[1]);
  end

  // reference queue, head at slot zero, filled in lane order
  logic [STREAM_W-1:0] model_q[Slots];
  logic [ModelW-1:0] model_count;
  logic [ModelW-1:0] push_count;
  logic [ModelW-1:0] pop_count;

  assign push_count = ModelW'(in_ready[0]) + ModelW'(in_ready[1]);
  assign pop_count = ModelW'(consumed_i[0]) + ModelW'(consumed_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        logic [ModelW:0] source;
        logic [ModelW:0] lane;
        source = (ModelW + 1)'(i) + (ModelW + 1)'(pop_count);
        lane   = source - (ModelW + 1)'(model_count);
        if (source < (ModelW + 1)'(model_count)) begin
          model_q[i] <= model_q[source[$clog2(Slots)-1:0]];
        end else if (lane < (ModelW + 1)'(2) && in_ready[lane[0]]) begin
          model_q[i] <= in_copy[lane[0]].stream;
        end
      end
      model_count <= model_count + push_count - pop_count;
    end
  end

  // the window takes copies only with room and gives them to the lanes in order, each once
  always_comb begin
    if (rst_ni && started) begin
      assert (32'(model_count) <= Slots);
      assert (32'(model_count) + 32'(push_count) <= Slots + 32'(pop_count));
      assert ((in_ready & ~in_valid_i) == '0);
      assert (!in_ready[1] || in_ready[0]);
      if (run_i && in_valid_i[0] && model_count < ModelW'(Slots - 1)) assert (in_ready == in_valid_i);
      assert (head_valid[0] == (model_count != '0));
      assert (head_valid[1] == (model_count > ModelW'(1)));
      if (head_valid[0]) assert (head[0].stream == model_q[0] && !head[0].marker);
      if (head_valid[1]) assert (head[1].stream == model_q[1] && !head[1].marker);
    end
  end

  // window state behind the reference, for induction
  always_comb begin
    if (rst_ni && started) begin
      assert (32'(dut.window_count_q) == 32'(model_count));
      for (int i = 0; i < Slots; i++) begin
        if (ModelW'(i) < model_count) begin
          assert (dut.window_q[i] == in_copy_of(model_q[i]));
        end
      end
    end
  end

  function automatic thr_copy_t in_copy_of(logic [STREAM_W-1:0] value);
    thr_copy_t copy;
    copy = '0;
    copy.stream = value;
    return copy;
  endfunction

  always_comb begin
    if (rst_ni && started) begin
      cover (model_count == ModelW'(Slots));
      cover (in_ready == 2'b11 && consumed_i == 2'b11);
      cover (in_valid_i == 2'b11 && in_ready == 2'b01);
    end
  end

endmodule
