`include "thr_assert.svh"

module thr_apb_port
  import thr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // block pins
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [  APB_AW-1:0] paddr_i,
    input  logic [  APB_DW-1:0] pwdata_i,
    input  logic [APB_DW/8-1:0] pstrb_i,
    input  logic [         2:0] pprot_i,
    output logic [  APB_DW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,

    // register block side
    output logic                psel_o,
    output logic                penable_o,
    output logic                pwrite_o,
    output logic [  APB_AW-1:0] paddr_o,
    output logic [  APB_DW-1:0] pwdata_o,
    output logic [APB_DW/8-1:0] pstrb_o,
    output logic [         2:0] pprot_o,
    input  logic [  APB_DW-1:0] prdata_i,
    input  logic                pready_i,
    input  logic                pslverr_i
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS,
    APB_DONE
  } apb_state_e;

  apb_state_e                state_d;
  apb_state_e                state_q;
  logic                      write_q;
  logic       [  APB_AW-1:0] addr_q;
  logic       [  APB_DW-1:0] wdata_q;
  logic       [APB_DW/8-1:0] strb_q;
  logic       [         2:0] prot_q;
  logic       [  APB_DW-1:0] rdata_q;
  logic                      ready_q;
  logic                      error_q;
  logic                      inner_done;

  // The register block sees its setup phase in the first cycle of the pin access phase and its
  // access phase from the second, and the pins complete one cycle after the register block.
  assign inner_done = state_q == APB_ACCESS && pready_i;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      // An access that the master held across a reset is seen with PENABLE already high, and
      // is started again as if its setup phase were the first cycle after the reset.
      APB_IDLE: begin
        if (psel_i) begin
          state_d = APB_SETUP;
        end
      end
      APB_SETUP:  state_d = APB_ACCESS;
      APB_ACCESS: begin
        if (pready_i) begin
          state_d = APB_DONE;
        end
      end
      APB_DONE:   state_d = APB_IDLE;
      default:    state_d = APB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= APB_IDLE;
      ready_q <= 1'b0;
      error_q <= 1'b0;
      write_q <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
      strb_q  <= '0;
      prot_q  <= '0;
      rdata_q <= '0;
    end else begin
      state_q <= state_d;
      ready_q <= inner_done;
      error_q <= inner_done && pslverr_i;

      // request held from the setup phase, answer from the register block
      if (state_q == APB_IDLE) begin
        write_q <= pwrite_i;
        addr_q  <= paddr_i;
        wdata_q <= pwdata_i;
        strb_q  <= pstrb_i;
        prot_q  <= pprot_i;
      end
      if (inner_done) begin
        rdata_q <= prdata_i;
      end
    end
  end

  assign psel_o    = state_q == APB_SETUP || state_q == APB_ACCESS;
  assign penable_o = state_q == APB_ACCESS;
  assign pwrite_o  = write_q;
  assign paddr_o   = addr_q;
  assign pwdata_o  = wdata_q;
  assign pstrb_o   = strb_q;
  assign pprot_o   = prot_q;

  assign prdata_o  = rdata_q;
  assign pready_o  = ready_q;
  assign pslverr_o = error_q;

  `THR_ASSERT(ready_in_access, ready_q |-> psel_i && penable_i)
  `THR_ASSERT(access_held, state_q != APB_IDLE |-> psel_i && penable_i)
  `THR_ASSERT(request_stable, state_q != APB_IDLE |-> paddr_i == addr_q && pwrite_i == write_q)
  `THR_ASSERT(done_after_access, state_q == APB_DONE |-> ready_q)
  `THR_ASSERT_KNOWN(select_known, psel_i)

endmodule
