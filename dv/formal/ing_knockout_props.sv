module ing_knockout_props #(
    parameter int unsigned PORTS = 8,
    parameter int unsigned CAPACITY = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [PORTS-1:0] offer_i,
    input logic [      1:0] pop_i
);

  localparam int unsigned Sections = 4;
  localparam int unsigned IndexW = $clog2(PORTS);
  localparam int unsigned LimitW = $clog2(Sections + 1);
  localparam int unsigned CreditW = $clog2(CAPACITY + 1);

  // every event of a port carries its number, enough bits for all of them in flight
  localparam int unsigned SeqW = 3;

  // port registers and credits, as thr_ingress keeps them
  logic [PORTS-1:0] occupied_q;
  logic [PORTS-1:0][SeqW-1:0] port_seq_q;
  logic [PORTS-1:0] store;
  logic [PORTS-1:0] grant;
  logic [LimitW-1:0] limit;
  logic [LimitW-1:0] grant_count;
  logic [LimitW-1:0] owed;
  logic [Sections-1:0] win_valid;
  logic [Sections-1:0][IndexW-1:0] win_index;
  logic [CreditW-1:0] credits_q;
  logic [CreditW-1:0] queued_q;
  logic [1:0] pop;

  assign store = offer_i & ~occupied_q;
  assign limit = (credits_q >= CreditW'(Sections)) ? LimitW'(Sections) : LimitW'(credits_q);

  thr_knockout #(
      .NUM_INPUTS (PORTS),
      .NUM_OUTPUTS(Sections)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (occupied_q),
      .limit_i      (limit),
      .grant_o      (grant),
      .grant_count_o(grant_count),
      .owed_o       (owed),
      .win_valid_o  (win_valid),
      .win_index_o  (win_index)
  );

  // the queue as its count only, read up to two entries at a time, lane 1 only with lane 0
  assign pop[0] = pop_i[0] && queued_q != '0;
  assign pop[1] = pop_i[1] && pop[0] && queued_q > CreditW'(1);

  // winners of each port on their way into the queue
  logic [PORTS-1:0][SeqW-1:0] winning;

  always_comb begin
    winning = '0;
    for (int j = 0; j < Sections; j++) begin
      if (win_valid[j]) winning[win_index[j]] += SeqW'(1);
    end
  end

  // events numbered per port as they are stored, and counted per port as they enter the queue
  logic [PORTS-1:0][SeqW-1:0] stored_q;
  logic [PORTS-1:0][SeqW-1:0] pushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      credits_q  <= CreditW'(CAPACITY);
      queued_q   <= '0;
      stored_q   <= '0;
      pushed_q   <= '0;
    end else begin
      occupied_q <= store | (occupied_q & ~grant);
      credits_q  <= credits_q - CreditW'(grant_count) + CreditW'(pop[0]) + CreditW'(pop[1]);
      queued_q   <= queued_q + CreditW'($countones(win_valid)) - CreditW'(pop[0]) -
          CreditW'(pop[1]);
      for (int c = 0; c < PORTS; c++) begin
        if (store[c]) stored_q[c] <= stored_q[c] + 1'b1;
        pushed_q[c] <= pushed_q[c] + winning[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < PORTS; c++) begin
      if (store[c]) port_seq_q[c] <= stored_q[c];
    end
  end

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  always_comb begin
    if (rst_ni && started) begin
      // grants only to stored events, winners packed, at most one per port
      assert ((grant & ~occupied_q) == '0);
      assert (((win_valid + 1'b1) & win_valid) == '0);
      for (int c = 0; c < PORTS; c++) assert (winning[c] <= SeqW'(1));

      // per port: every stored event is in its register or on its way into the queue, and
      // enters the queue once, in the order it was stored
      for (int c = 0; c < PORTS; c++) begin
        assert (SeqW'(stored_q[c] - pushed_q[c]) == winning[c] + SeqW'(occupied_q[c]));
        if (occupied_q[c]) assert (port_seq_q[c] == SeqW'(stored_q[c] - 1'b1));
      end
      for (int j = 0; j < Sections; j++) begin
        if (win_valid[j]) begin
          assert (port_seq_q[win_index[j]] == pushed_q[win_index[j]]);
          assert (!occupied_q[win_index[j]]);
        end
      end

      // the queue never takes more than it has room for
      assert (32'(credits_q) + 32'(queued_q) + 32'($countones(win_valid)) + 32'(owed) ==
              CAPACITY);
      assert (32'(queued_q) <= CAPACITY);
    end
  end

  // the concentrator's second stage, for induction
  always_comb begin
    if (rst_ni && started) begin
      assert ((dut.carry_q & ~dut.busy_q) == '0);
      assert ((dut.busy_q & ~occupied_q) == '0);
      assert (dut.last_count == owed);
      assert (32'(dut.carry_limit_q) <= Sections / 2);
    end
  end

  always_comb begin
    if (rst_ni && started) begin
      cover (win_valid == 4'b1111);
      cover (owed != '0 && limit < LimitW'(Sections));
      cover (credits_q == '0);
      cover ((offer_i & dut.busy_q) != '0);
    end
  end

endmodule
