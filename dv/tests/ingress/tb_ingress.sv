// flattens the setting and entry structs so that the testbench does not depend on their layout
module tb_ingress
  import thr_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               init_done_i,
    input  logic                               cfg_enable_i,
    input  logic [ WIRE_EP_W-1:0]              cfg_local_ep_i,
    input  logic [ NUM_CORES-1:0]              cfg_core_enable_i,
    input  logic [ NUM_CORES-1:0]              police_enable_i,
    input  logic [ NUM_CORES-1:0][        7:0] police_peak_depth_i,
    input  logic [ NUM_CORES-1:0][       11:0] police_burst_i,
    input  logic [ NUM_CORES-1:0][       15:0] police_peak_rate_i,
    input  logic [ NUM_CORES-1:0][       15:0] police_sustained_rate_i,
    input  logic                               tick_i,
    input  logic [    TICK_W-1:0]              tick_num_i,
    output logic [    TICK_W-1:0]              cur_tick_o,
    output logic                               tick_seen_o,
    input  logic [ NUM_CORES-1:0]              ev_valid_i,
    output logic [ NUM_CORES-1:0]              ev_ready_o,
    input  logic [ NUM_CORES-1:0][EVENT_W-1:0] ev_data_i,
    output logic [           1:0]              out_valid_o,
    input  logic [           1:0]              out_ready_i,
    output logic [           1:0]              out_marker_o,
    output logic [           1:0][ CORE_W-1:0] out_core_o,
    output logic [           1:0][ TICK_W-1:0] out_emit_tick_o,
    output logic [           1:0][EVENT_W-1:0] out_event_o,
    output logic [ NUM_CORES-1:0]              core_drop_valid_o,
    output logic [ NUM_CORES-1:0][        1:0] core_drop_cause_o,
    output logic [STAT_INC_W-1:0]              accepted_o
);

  thr_cfg_t cfg;
  thr_police_cfg_t [NUM_CORES-1:0] police_cfg;
  thr_event_t [NUM_CORES-1:0] ev_data;
  thr_ing_entry_t [1:0] out_entry;
  thr_drop_cause_e [NUM_CORES-1:0] drop_cause;

  always_comb begin
    cfg = '0;
    cfg.enable = cfg_enable_i;
    cfg.local_ep = cfg_local_ep_i;
    cfg.core_enable = cfg_core_enable_i;
    for (int c = 0; c < NUM_CORES; c++) begin
      police_cfg[c].enable = police_enable_i[c];
      police_cfg[c].peak_depth = police_peak_depth_i[c];
      police_cfg[c].burst = police_burst_i[c];
      police_cfg[c].peak_rate = police_peak_rate_i[c];
      police_cfg[c].sustained_rate = police_sustained_rate_i[c];
      ev_data[c] = ev_data_i[c];
      core_drop_cause_o[c] = drop_cause[c];
    end
    for (int j = 0; j < 2; j++) begin
      out_marker_o[j] = out_entry[j].marker;
      out_core_o[j] = out_entry[j].core;
      out_emit_tick_o[j] = out_entry[j].emit_tick;
      out_event_o[j] = out_entry[j].ev;
    end
  end

  thr_ingress u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_i),
      .cfg_i            (cfg),
      .police_cfg_i     (police_cfg),
      .tick_i           (tick_i),
      .tick_num_i       (tick_num_i),
      .cur_tick_o       (cur_tick_o),
      .tick_seen_o      (tick_seen_o),
      .ev_valid_i       (ev_valid_i),
      .ev_ready_o       (ev_ready_o),
      .ev_data_i        (ev_data),
      .ready_ahead_o    (),
      .out_valid_o      (out_valid_o),
      .out_ready_i      (out_ready_i),
      .out_entry_o      (out_entry),
      .core_drop_valid_o(core_drop_valid_o),
      .core_drop_cause_o(drop_cause),
      .accepted_o       (accepted_o)
  );

endmodule
