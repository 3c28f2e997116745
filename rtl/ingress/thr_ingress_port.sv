`include "thr_assert.svh"

module thr_ingress_port
  import thr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // block pins
    input  logic                       tick_i,
    input  logic       [   TICK_W-1:0] tick_num_i,
    input  logic       [NUM_CORES-1:0] ev_valid_i,
    output logic       [NUM_CORES-1:0] ev_ready_o,
    input  thr_event_t [NUM_CORES-1:0] ev_data_i,

    // ingress side, one cycle later
    output logic                       tick_o,
    output logic       [   TICK_W-1:0] tick_num_o,
    output logic       [NUM_CORES-1:0] ev_valid_o,
    input  logic       [NUM_CORES-1:0] ev_ready_i,
    input  logic       [NUM_CORES-1:0] ready_ahead_i,
    output thr_event_t [NUM_CORES-1:0] ev_data_o
);

  logic       [NUM_CORES-1:0] ready_q;
  logic       [NUM_CORES-1:0] taken;
  logic       [NUM_CORES-1:0] valid_q;
  thr_event_t [NUM_CORES-1:0] data_q;
  logic                       tick_q;
  logic       [   TICK_W-1:0] tick_num_q;

  assign taken = ev_valid_i & ready_q;

  // A port is offered only when the ingress will take its event in the next cycle, so the
  // pulse and the events of one cycle reach the ingress together and keep their order. The
  // cycle after a transfer is never ready, because that event may fill the port register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      valid_q <= '0;
      tick_q  <= 1'b0;
    end else begin
      ready_q <= ready_ahead_i & ~taken;
      valid_q <= taken;
      tick_q  <= tick_i;
    end
  end

  // data is read only with its valid or pulse
  always_ff @(posedge clk_i) begin
    data_q     <= ev_data_i;
    tick_num_q <= tick_num_i;
  end

  assign ev_ready_o = ready_q;
  assign ev_valid_o = valid_q;
  assign ev_data_o  = data_q;
  assign tick_o     = tick_q;
  assign tick_num_o = tick_num_q;

  `THR_ASSERT(taken_by_ingress, (valid_q & ~ev_ready_i) == '0)
  `THR_ASSERT_PAST(ready_after_transfer, 1, (ready_q & $past(taken)) == '0)
  `THR_ASSERT_KNOWN(valid_known, ev_valid_i)
  `THR_ASSERT_KNOWN(tick_pin_known, tick_i)

endmodule
