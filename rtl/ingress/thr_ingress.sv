`include "thr_assert.svh"

module thr_ingress
  import thr_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         init_done_i,
  input  thr_cfg_t                     cfg_i,
  input  thr_police_cfg_t [NUM_CORES-1:0] police_cfg_i,

  // tick from the timestep synchronizer
  input  logic                         tick_i,
  input  logic [TICK_W-1:0]            tick_num_i,
  output logic [TICK_W-1:0]            cur_tick_o,
  output logic                         tick_seen_o,

  // event ports
  input  logic [NUM_CORES-1:0]         ev_valid_i,
  output logic [NUM_CORES-1:0]         ev_ready_o,
  input  thr_event_t [NUM_CORES-1:0]   ev_data_i,

  // two-lane queue output, lane 0 oldest
  output logic [1:0]                   out_valid_o,
  input  logic [1:0]                   out_ready_i,
  output thr_ing_entry_t [1:0]         out_entry_o,

  // drops and counts
  output logic [NUM_CORES-1:0]         core_drop_valid_o,
  output thr_drop_cause_e [NUM_CORES-1:0] core_drop_cause_o,
  output logic [STAT_INC_W-1:0]        accepted_o
);
endmodule
