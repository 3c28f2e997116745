module tb_pair
  import thr_pkg::*;
(
    input logic clk,

    // instance a
    input logic a_rst_n,
    input logic [NUM_CORES-1:0] a_ev_valid,
    output logic [NUM_CORES-1:0] a_ev_ready,
    input logic [NUM_CORES*EVENT_W-1:0] a_ev_data,
    output logic a_m_axis_tvalid,
    input logic a_m_axis_tready,
    output logic [FLIT_W-1:0] a_m_axis_tdata,
    output logic [FLIT_BYTES-1:0] a_m_axis_tkeep,
    output logic a_m_axis_tlast,
    output logic [TICK_W:0] a_m_axis_tuser,
    input logic a_apb_psel,
    input logic a_apb_penable,
    input logic a_apb_pwrite,
    input logic [APB_AW-1:0] a_apb_paddr,
    input logic [APB_DW-1:0] a_apb_pwdata,
    input logic [APB_DW/8-1:0] a_apb_pstrb,
    input logic [2:0] a_apb_pprot,
    output logic [APB_DW-1:0] a_apb_prdata,
    output logic a_apb_pready,
    output logic a_apb_pslverr,
    input logic a_tick,
    input logic [TICK_W-1:0] a_tick_num,
    output logic a_irq,
    output logic a_link_down,
    output logic a_link_tx_valid,
    output logic a_link_tx_vc,
    output logic a_link_tx_last,
    output logic [FLIT_W-1:0] a_link_tx_flit,
    input logic [NUM_VC-1:0] a_link_tx_credit,
    input logic a_link_rx_valid,
    input logic a_link_rx_vc,
    input logic a_link_rx_last,
    input logic [FLIT_W-1:0] a_link_rx_flit,
    output logic [NUM_VC-1:0] a_link_rx_credit,

    // instance b
    input logic b_rst_n,
    input logic [NUM_CORES-1:0] b_ev_valid,
    output logic [NUM_CORES-1:0] b_ev_ready,
    input logic [NUM_CORES*EVENT_W-1:0] b_ev_data,
    output logic b_m_axis_tvalid,
    input logic b_m_axis_tready,
    output logic [FLIT_W-1:0] b_m_axis_tdata,
    output logic [FLIT_BYTES-1:0] b_m_axis_tkeep,
    output logic b_m_axis_tlast,
    output logic [TICK_W:0] b_m_axis_tuser,
    input logic b_apb_psel,
    input logic b_apb_penable,
    input logic b_apb_pwrite,
    input logic [APB_AW-1:0] b_apb_paddr,
    input logic [APB_DW-1:0] b_apb_pwdata,
    input logic [APB_DW/8-1:0] b_apb_pstrb,
    input logic [2:0] b_apb_pprot,
    output logic [APB_DW-1:0] b_apb_prdata,
    output logic b_apb_pready,
    output logic b_apb_pslverr,
    input logic b_tick,
    input logic [TICK_W-1:0] b_tick_num,
    output logic b_irq,
    output logic b_link_down,
    output logic b_link_tx_valid,
    output logic b_link_tx_vc,
    output logic b_link_tx_last,
    output logic [FLIT_W-1:0] b_link_tx_flit,
    input logic [NUM_VC-1:0] b_link_tx_credit,
    input logic b_link_rx_valid,
    input logic b_link_rx_vc,
    input logic b_link_rx_last,
    input logic [FLIT_W-1:0] b_link_rx_flit,
    output logic [NUM_VC-1:0] b_link_rx_credit
);

  thr_top u_a (
      .clk_i           (clk),
      .rst_ni          (a_rst_n),
      .ev_valid_i      (a_ev_valid),
      .ev_ready_o      (a_ev_ready),
      .ev_data_i       (a_ev_data),
      .m_axis_tvalid_o (a_m_axis_tvalid),
      .m_axis_tready_i (a_m_axis_tready),
      .m_axis_tdata_o  (a_m_axis_tdata),
      .m_axis_tkeep_o  (a_m_axis_tkeep),
      .m_axis_tlast_o  (a_m_axis_tlast),
      .m_axis_tuser_o  (a_m_axis_tuser),
      .psel_i          (a_apb_psel),
      .penable_i       (a_apb_penable),
      .pwrite_i        (a_apb_pwrite),
      .paddr_i         (a_apb_paddr),
      .pwdata_i        (a_apb_pwdata),
      .pstrb_i         (a_apb_pstrb),
      .pprot_i         (a_apb_pprot),
      .prdata_o        (a_apb_prdata),
      .pready_o        (a_apb_pready),
      .pslverr_o       (a_apb_pslverr),
      .tick_i          (a_tick),
      .tick_num_i      (a_tick_num),
      .irq_o           (a_irq),
      .link_down_o     (a_link_down),
      .link_tx_valid_o (a_link_tx_valid),
      .link_tx_vc_o    (a_link_tx_vc),
      .link_tx_last_o  (a_link_tx_last),
      .link_tx_flit_o  (a_link_tx_flit),
      .link_tx_credit_i(a_link_tx_credit),
      .link_rx_valid_i (a_link_rx_valid),
      .link_rx_vc_i    (a_link_rx_vc),
      .link_rx_last_i  (a_link_rx_last),
      .link_rx_flit_i  (a_link_rx_flit),
      .link_rx_credit_o(a_link_rx_credit)
  );

  thr_top u_b (
      .clk_i           (clk),
      .rst_ni          (b_rst_n),
      .ev_valid_i      (b_ev_valid),
      .ev_ready_o      (b_ev_ready),
      .ev_data_i       (b_ev_data),
      .m_axis_tvalid_o (b_m_axis_tvalid),
      .m_axis_tready_i (b_m_axis_tready),
      .m_axis_tdata_o  (b_m_axis_tdata),
      .m_axis_tkeep_o  (b_m_axis_tkeep),
      .m_axis_tlast_o  (b_m_axis_tlast),
      .m_axis_tuser_o  (b_m_axis_tuser),
      .psel_i          (b_apb_psel),
      .penable_i       (b_apb_penable),
      .pwrite_i        (b_apb_pwrite),
      .paddr_i         (b_apb_paddr),
      .pwdata_i        (b_apb_pwdata),
      .pstrb_i         (b_apb_pstrb),
      .pprot_i         (b_apb_pprot),
      .prdata_o        (b_apb_prdata),
      .pready_o        (b_apb_pready),
      .pslverr_o       (b_apb_pslverr),
      .tick_i          (b_tick),
      .tick_num_i      (b_tick_num),
      .irq_o           (b_irq),
      .link_down_o     (b_link_down),
      .link_tx_valid_o (b_link_tx_valid),
      .link_tx_vc_o    (b_link_tx_vc),
      .link_tx_last_o  (b_link_tx_last),
      .link_tx_flit_o  (b_link_tx_flit),
      .link_tx_credit_i(b_link_tx_credit),
      .link_rx_valid_i (b_link_rx_valid),
      .link_rx_vc_i    (b_link_rx_vc),
      .link_rx_last_i  (b_link_rx_last),
      .link_rx_flit_i  (b_link_rx_flit),
      .link_rx_credit_o(b_link_rx_credit)
  );

  // checks at the ports of u_a
  logic [FLIT_W+FLIT_BYTES+TICK_W+1:0] a_axis_beat;
  assign a_axis_beat = {a_m_axis_tdata, a_m_axis_tkeep, a_m_axis_tlast, a_m_axis_tuser};

  a_a_axis_hold :
  assert property (@(posedge clk) disable iff (!a_rst_n)
    a_m_axis_tvalid && !a_m_axis_tready |=> a_m_axis_tvalid && $stable(
      a_axis_beat
  ));

  a_a_quiet_in_reset :
  assert property (@(posedge clk) !a_rst_n |-> !a_m_axis_tvalid && !a_link_tx_valid
    && (a_link_rx_credit == '0) && (a_ev_ready == '0));

  a_a_no_flit_while_down :
  assert property (@(posedge clk) a_link_down |-> !a_link_tx_valid && (a_link_rx_credit == '0));

  // checks at the ports of u_b
  logic [FLIT_W+FLIT_BYTES+TICK_W+1:0] b_axis_beat;
  assign b_axis_beat = {b_m_axis_tdata, b_m_axis_tkeep, b_m_axis_tlast, b_m_axis_tuser};

  a_b_axis_hold :
  assert property (@(posedge clk) disable iff (!b_rst_n)
    b_m_axis_tvalid && !b_m_axis_tready |=> b_m_axis_tvalid && $stable(
      b_axis_beat
  ));

  a_b_quiet_in_reset :
  assert property (@(posedge clk) !b_rst_n |-> !b_m_axis_tvalid && !b_link_tx_valid
    && (b_link_rx_credit == '0) && (b_ev_ready == '0));

  a_b_no_flit_while_down :
  assert property (@(posedge clk) b_link_down |-> !b_link_tx_valid && (b_link_rx_credit == '0));

endmodule
