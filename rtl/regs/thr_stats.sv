`include "thr_assert.svh"

module thr_stats
  import thr_pkg::*;
#(
    parameter int unsigned STAT_IDX_W = $clog2(NUM_STATS),
    parameter int unsigned CORE_IDX_W = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // increments
    input thr_stat_inc_t                   stat_inc_i,
    input logic            [NUM_CORES-1:0] core_drop_valid_i,
    input thr_drop_cause_e [NUM_CORES-1:0] core_drop_cause_i,

    // read ports
    input  logic [STAT_IDX_W-1:0] stat_index_i,
    output logic [    STAT_W-1:0] stat_data_o,
    input  logic [CORE_IDX_W-1:0] core_index_i,
    input  logic                  core_word_i,
    output logic [    APB_DW-1:0] core_data_o
);

  localparam int unsigned NumCauses = 3;
  localparam int unsigned DropCountW = $clog2(NUM_CORES + 1);
  localparam logic [CORE_CNT_W-1:0] CoreCountMax = '1;

  // Every counter is kept in flops because each one can take an increment in every cycle,
  // which a RAM port cannot give. The arrays stay below 4,096 bits at both sizes.
  logic            [NUM_STATS-1:0][   STAT_W-1:0]                 stat_q;
  logic            [NUM_CORES-1:0][NumCauses-1:0][CORE_CNT_W-1:0] drop_q;

  // inputs registered
  thr_stat_inc_t                                                  inc_q;
  logic            [NUM_CORES-1:0]                                drop_valid_q;
  thr_drop_cause_e [NUM_CORES-1:0]                                drop_cause_q;
  logic            [DropCountW-1:0]                               drop_total;
  thr_stat_inc_t                                                  inc_d;

  always_comb begin
    drop_total = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      drop_total = drop_total + DropCountW'(core_drop_valid_i[core]);
    end
  end

  // An event dropped by the port checks was accepted at its port, so it counts in both
  // STAT_EV_ACCEPTED and STAT_EV_DROPPED. The ingress reports it only as a drop.
  always_comb begin
    inc_d = stat_inc_i;
    inc_d[STAT_EV_ACCEPTED] = stat_inc_i[STAT_EV_ACCEPTED] + STAT_INC_W'(drop_total);
    inc_d[STAT_EV_DROPPED] = STAT_INC_W'(drop_total);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q        <= '0;
      drop_valid_q <= '0;
      drop_cause_q <= {NUM_CORES{DROP_POLICE}};
    end else begin
      inc_q        <= inc_d;
      drop_valid_q <= core_drop_valid_i;
      drop_cause_q <= core_drop_cause_i;
    end
  end

  // wrapping counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      for (int i = 0; i < NUM_STATS; i++) begin
        stat_q[i] <= stat_q[i] + STAT_W'(inc_q[i]);
      end
    end
  end

  // saturating per-core drop counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      for (int core = 0; core < NUM_CORES; core++) begin
        for (int cause = 0; cause < NumCauses; cause++) begin
          if (drop_valid_q[core] && drop_cause_q[core] == thr_drop_cause_e'(cause) &&
              drop_q[core][cause] != CoreCountMax) begin
            drop_q[core][cause] <= drop_q[core][cause] + 1'b1;
          end
        end
      end
    end
  end

  // read muxes
  always_comb begin
    stat_data_o = '0;
    for (int i = 0; i < NUM_STATS; i++) begin
      stat_data_o |= {STAT_W{stat_index_i == STAT_IDX_W'(i)}} & stat_q[i];
    end
  end

  always_comb begin
    core_data_o = '0;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (core_index_i == CORE_IDX_W'(core)) begin
        core_data_o = core_word_i ? APB_DW'(drop_q[core][DROP_DISABLED])
                                  : {drop_q[core][DROP_RANGE], drop_q[core][DROP_POLICE]};
      end
    end
  end

  // checks
  logic [NUM_CORES-1:0] cause_illegal;

  always_comb begin
    for (int core = 0; core < NUM_CORES; core++) begin
      cause_illegal[core] = !(core_drop_cause_i[core] inside {DROP_POLICE, DROP_RANGE,
                                                               DROP_DISABLED});
    end
  end

  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_KNOWN(stat_inc_known, stat_inc_i)
  `THR_ASSERT(dropped_from_drop_ports, stat_inc_i[STAT_EV_DROPPED] == '0)
  `THR_ASSERT(one_event_per_port,
              (STAT_INC_W + 1)'(stat_inc_i[STAT_EV_ACCEPTED]) + (STAT_INC_W + 1)'(drop_total)
              <= (STAT_INC_W + 1)'(NUM_CORES))
  `THR_ASSERT_KNOWN(drop_valid_known, core_drop_valid_i)
  `THR_ASSERT(drop_cause_legal, (core_drop_valid_i & cause_illegal) == '0)
  // verilator lint_on SYNCASYNCNET

endmodule
