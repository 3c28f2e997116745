// Bernoulli offers at every port and a two-per-cycle drain, counted in SystemVerilog so that long
// runs need no per-cycle work in Python
module tb_ingress_holdback
  import thr_pkg::*;
(
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic [31:0] threshold_i,
    input  logic [31:0] seed_i,
    input  logic [31:0] warmup_i,
    input  logic [31:0] cycles_i,
    output logic        done_o,
    output logic [63:0] offers_o,
    output logic [63:0] events_o,
    output logic [63:0] held_o,
    output logic [63:0] early_o,
    output logic [63:0] popped_o,
    output logic [63:0] cycle_count_o
);

  logic clk = 1'b0;
  always #1 clk = ~clk;

  thr_cfg_t cfg;
  thr_police_cfg_t [NUM_CORES-1:0] police_cfg;
  logic tick;
  logic [NUM_CORES-1:0] ev_valid, ev_ready;
  logic [NUM_CORES-1:0] held_q, fresh;
  thr_event_t [NUM_CORES-1:0] ev_data;
  logic [1:0] out_valid;
  thr_ing_entry_t [1:0] out_entry;
  logic [NUM_CORES-1:0] drop_valid;
  thr_drop_cause_e [NUM_CORES-1:0] drop_cause;
  logic [STAT_INC_W-1:0] accepted;
  logic [TICK_W-1:0] cur_tick;
  logic tick_seen;
  logic [NUM_CORES-1:0][31:0] random_q;
  logic [31:0] cycle_q;
  logic started_q, ticked_q;
  logic measuring;

  // An event taken at once is granted in the cycle after its transfer, and the ready of its port
  // returns one cycle later. An event whose ready returns later than that is held back.
  localparam int unsigned AtOnce = 2;
  logic [NUM_CORES-1:0] waiting_q;
  logic [NUM_CORES-1:0][7:0] since_q;
  logic [NUM_CORES-1:0] returned, late, early;

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.core_enable = '1;
    police_cfg = '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      ev_data[c] = '0;
      ev_data[c].neuron = 14'(c);
      ev_data[c].tick = 16'd1;
    end
  end

  // A port without a waiting offer raises one with probability threshold / 2^32 in every cycle,
  // and keeps it until accepted.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      fresh[c] = ticked_q && !done_o && random_q[c] < threshold_i;
    end
  end

  assign ev_valid = held_q | fresh;

  // one tick at the start opens the ports and no marker follows
  assign tick = started_q && !ticked_q;
  assign measuring = started_q && cycle_q >= warmup_i && cycle_q < warmup_i + cycles_i;

  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      returned[c] = waiting_q[c] && ev_ready[c];
      late[c] = returned[c] && since_q[c] > 8'(AtOnce);
      early[c] = returned[c] && since_q[c] < 8'(AtOnce);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      ticked_q <= 1'b0;
      cycle_q <= '0;
      done_o <= 1'b0;
      held_q <= '0;
      offers_o <= '0;
      events_o <= '0;
      held_o <= '0;
      early_o <= '0;
      waiting_q <= '0;
      since_q <= '0;
      popped_o <= '0;
      cycle_count_o <= '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        random_q[c] <= seed_i ^ (32'h9e3779b9 * (c + 1));
      end
    end else if (start_i || started_q) begin
      started_q <= 1'b1;
      ticked_q  <= started_q;
      if (ticked_q) begin
        cycle_q <= cycle_q + 1;
      end
      done_o <= cycle_q >= warmup_i + cycles_i;
      held_q <= ev_valid & ~ev_ready;
      waiting_q <= (ev_valid & ev_ready) | (waiting_q & ~ev_ready);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (ev_valid[c] && ev_ready[c]) begin
          since_q[c] <= 8'd1;
        end else if (since_q[c] != '1) begin
          since_q[c] <= since_q[c] + 1'b1;
        end
      end

      for (int c = 0; c < NUM_CORES; c++) begin
        logic [31:0] x;
        x = random_q[c];
        x = x ^ (x << 13);
        x = x ^ (x >> 17);
        x = x ^ (x << 5);
        random_q[c] <= x;
      end

      // events counted at the ports, when their ready returns
      if (measuring) begin
        cycle_count_o <= cycle_count_o + 1;
        offers_o <= offers_o + 64'($countones(ev_valid & ev_ready));
        events_o <= events_o + 64'($countones(returned));
        held_o <= held_o + 64'($countones(late));
        early_o <= early_o + 64'($countones(early));
        popped_o <= popped_o + 64'(out_valid[0]) + 64'(out_valid[1]);
      end
    end
  end

  thr_ingress u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .init_done_i      (1'b1),
      .cfg_i            (cfg),
      .police_cfg_i     (police_cfg),
      .tick_i           (tick),
      .tick_num_i       (16'd0),
      .cur_tick_o       (cur_tick),
      .tick_seen_o      (tick_seen),
      .ev_valid_i       (ev_valid),
      .ev_ready_o       (ev_ready),
      .ev_data_i        (ev_data),
      .ready_ahead_o    (),
      .out_valid_o      (out_valid),
      .out_ready_i      (2'b11),
      .out_entry_o      (out_entry),
      .core_drop_valid_o(drop_valid),
      .core_drop_cause_o(drop_cause),
      .accepted_o       (accepted)
  );

endmodule
