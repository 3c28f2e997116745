module ing_banks_props
  import thr_pkg::*;
#(
    parameter int unsigned BANK_DEPTH = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic           [3:0] push_valid_i,
    input thr_ing_entry_t [3:0] push_entry_i,
    input logic           [1:0] pop_ready_i
);

  localparam int unsigned Banks = 4;
  localparam int unsigned Capacity = Banks * BANK_DEPTH;
  localparam int unsigned CountW = $clog2(Capacity + 1);
  localparam int unsigned PtrW = $clog2(BANK_DEPTH);
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned ModelW = $clog2(Capacity + 2);

  logic [1:0] pop_valid;
  thr_ing_entry_t [1:0] pop_entry;
  logic [CountW-1:0] count;
  logic [1:0] pop;

  thr_ingress_fifo #(
      .NUM_BANKS (Banks),
      .BANK_DEPTH(BANK_DEPTH)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_entry_i(push_entry_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_entry_o (pop_entry),
      .count_o     (count)
  );

  assign pop = pop_valid & pop_ready_i;

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // The concentrator writes its winners packed from lane 0 and only into free entries, and
  // lane 1 is read only with lane 0. The banks move whole entries, so entries that differ in
  // their core field alone stand for any data.
  logic [ModelW-1:0] push_count;
  logic [ModelW-1:0] pop_count;

  always_comb begin
    push_count = '0;
    for (int j = 0; j < Banks; j++) push_count += ModelW'(push_valid_i[j]);
    pop_count = ModelW'(pop[0]) + ModelW'(pop[1]);
  end

  always_comb begin
    assume (((push_valid_i + 1'b1) & push_valid_i) == '0);
    assume (32'(count) + 32'(push_count) <= Capacity);
    assume (!pop_ready_i[1] || pop_ready_i[0]);
    for (int j = 0; j < Banks; j++) begin
      thr_ing_entry_t data;
      data = '0;
      data.core = push_entry_i[j].core;
      assume (push_entry_i[j] == data);
    end
  end

  // reference queue, head at slot zero, pushed in lane order
  thr_ing_entry_t model_q[Capacity];
  logic [ModelW-1:0] model_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count <= '0;
    end else begin
      for (int i = 0; i < Capacity; i++) begin
        logic [ModelW:0] source;
        logic [ModelW:0] lane;
        source = (ModelW + 1)'(i) + (ModelW + 1)'(pop_count);
        lane   = (ModelW + 1)'(i) + (ModelW + 1)'(pop_count) - (ModelW + 1)'(model_count);
        if (source < (ModelW + 1)'(model_count)) begin
          model_q[i] <= model_q[source[$clog2(Capacity)-1:0]];
        end else if (lane < (ModelW + 1)'(Banks) && push_valid_i[lane[BankW-1:0]]) begin
          model_q[i] <= push_entry_i[lane[BankW-1:0]];
        end
      end
      model_count <= model_count + push_count - pop_count;
    end
  end

  // the banks act as the reference queue
  always_comb begin
    if (rst_ni && started) begin
      assert (32'(model_count) <= Capacity);
      assert (32'(count) == 32'(model_count));
      assert (pop_valid[0] == (model_count != '0));
      assert (pop_valid[1] == (model_count > ModelW'(1)));
      if (pop_valid[0]) assert (pop_entry[0] == model_q[0]);
      if (pop_valid[1]) assert (pop_entry[1] == model_q[1]);
    end
  end

  // bank contents, pulled out of the generate blocks
  thr_ing_entry_t bank_mem[Banks][BANK_DEPTH];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar i = 0; i < BANK_DEPTH; i++) begin : g_slot
      assign bank_mem[b][i] = dut.gen_bank[b].mem_q[i];
    end
  end

  // bank pointers and contents hold the reference, for induction
  always_comb begin
    if (rst_ni && started) begin
      assert (BankW'(dut.write_bank_q - dut.read_bank_q) == BankW'(model_count));
      for (int b = 0; b < Banks; b++) begin
        logic [ModelW-1:0] held;
        logic [PtrW:0] fill;
        held = '0;
        for (int p = 0; p < Capacity; p++) begin
          if (ModelW'(p) < model_count && BankW'(dut.read_bank_q + BankW'(p)) == BankW'(b))
            held += ModelW'(1);
        end
        fill = dut.write_ptr_q[b] - dut.read_ptr_q[b];
        assert (ModelW'(fill) == held);
      end
      for (int p = 0; p < Capacity; p++) begin
        logic [BankW-1:0] bank;
        logic [PtrW:0] slot;
        bank = dut.read_bank_q + BankW'(p);
        slot = dut.read_ptr_q[bank] + (PtrW + 1)'(p / Banks);
        if (ModelW'(p) < model_count) begin
          assert (bank_mem[bank][slot[PtrW-1:0]] == model_q[p]);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && started) begin
      cover (model_count == ModelW'(Capacity));
      cover (push_valid_i == 4'b1111 && pop == 2'b11);
    end
  end

endmodule
