module err_log_props
  import thr_pkg::*;
#(
    parameter int unsigned OVF_W = 3
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic         [NUM_ERR_SRC-1:0] err_valid_i,
    input thr_err_rec_t [NUM_ERR_SRC-1:0] err_rec_i,
    input logic         [NUM_ERR_SRC-1:0][ERR_LOST_W-1:0] err_lost_i,
    input logic                             pop_i,
    input logic                             clear_overflow_i
);

  localparam int unsigned CountW = $clog2(LOG_DEPTH + 1);
  localparam int unsigned RecW = $bits(thr_err_rec_t);

  thr_err_rec_t head;
  logic [CountW-1:0] count;
  logic [OVF_W-1:0] overflow;
  logic logged, lost;

  thr_err_log #(
      .LOG_OVF_W(OVF_W)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .err_valid_i     (err_valid_i),
      .err_rec_i       (err_rec_i),
      .err_lost_i      (err_lost_i),
      .pop_i           (pop_i),
      .clear_overflow_i(clear_overflow_i),
      .head_o          (head),
      .count_o         (count),
      .overflow_o      (overflow),
      .logged_o        (logged),
      .lost_o          (lost)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // expected record and loss count of this cycle
  thr_err_rec_t first;
  int reports;
  logic accept, pop;

  always_comb begin
    first = '0;
    reports = 0;
    for (int src = 0; src < NUM_ERR_SRC; src++) begin
      reports += int'(err_valid_i[src]) + int'(err_lost_i[src]);
    end
    for (int src = NUM_ERR_SRC - 1; src >= 0; src--) begin
      if (err_valid_i[src]) first = err_rec_i[src];
    end
  end

  assign accept = (err_valid_i != '0) && count != CountW'(LOG_DEPTH);
  assign pop = pop_i && count != '0;

  // reference log and overflow count
  thr_err_rec_t model_q[LOG_DEPTH];
  logic [CountW-1:0] model_count;
  logic [OVF_W-1:0] model_overflow;
  int overflow_next;

  always_comb begin
    overflow_next = (clear_overflow_i ? 0 : int'(model_overflow)) + reports - int'(accept);
    if (overflow_next > 2 ** OVF_W - 1) overflow_next = 2 ** OVF_W - 1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count <= '0;
      model_overflow <= '0;
    end else begin
      for (int i = 0; i < LOG_DEPTH; i++) begin
        if (pop) model_q[i] <= (i + 1 < LOG_DEPTH) ? model_q[i+1] : model_q[i];
      end
      if (accept) model_q[pop ? model_count - 1 : model_count] <= first;
      model_count <= model_count + CountW'(accept) - CountW'(pop);
      model_overflow <= OVF_W'(overflow_next);
    end
  end

  // outputs follow the reference
  always_comb begin
    if (rst_ni && started) begin
      assert (count == model_count);
      assert (model_count <= LOG_DEPTH);
      assert (overflow == model_overflow);
      assert (logged == accept);
      assert (lost == (reports != int'(accept)));
`ifdef CHECK_RECORDS
      assert (head == (model_count != '0 ? model_q[0] : '0));
`endif
    end
  end

  // storage and pointers hold the reference, for induction
  always_comb begin
    if (rst_ni && started) begin
      assert (dut.u_fifo.write_ptr_q < LOG_DEPTH && dut.u_fifo.read_ptr_q < LOG_DEPTH);
      assert (CountW'(dut.u_fifo.write_ptr_q - dut.u_fifo.read_ptr_q) % LOG_DEPTH
              == model_count % LOG_DEPTH);
`ifdef CHECK_RECORDS
      for (int i = 0; i < LOG_DEPTH; i++) begin
        if (i < model_count)
          assert (dut.u_fifo.mem_q[(dut.u_fifo.read_ptr_q + i) % LOG_DEPTH] == RecW'(model_q[i]));
      end
`endif
    end
  end

endmodule
