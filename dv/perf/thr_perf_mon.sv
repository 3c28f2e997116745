// counters per category, sampled at every clock edge out of reset
module thr_perf_ctr #(
    parameter int unsigned N = 4,
    parameter int unsigned W = 1
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [N-1:0][W-1:0] inc_i
);
  logic [N-1:0][31:0] count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count <= '0;
    end else begin
      for (int unsigned k = 0; k < N; k++) begin
        count[k] <= count[k] + 32'(inc_i[k]);
      end
    end
  end
endmodule

// valid and ready, valid only, ready only, neither
module thr_perf_hs (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic ready_i
);
  thr_perf_ctr #(.N(4)) u_ctr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inc_i ({!valid_i && !ready_i, !valid_i && ready_i, valid_i && !ready_i, valid_i && ready_i})
  );
endmodule

// handshakes between the units of thr_top
module thr_perf_mon
  import thr_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [NUM_CORES-1:0] ev_valid,
    input logic [NUM_CORES-1:0] ev_ready,
    input logic [1:0]           ing_valid,
    input logic [1:0]           ing_ready,
    input logic [1:0]           copy_valid,
    input logic [1:0]           copy_ready,
    input logic                 slot_valid,
    input logic                 slot_take,
    input logic                 row_wr_valid,
    input logic                 row_wr_ready,
    input logic                 desc_wr_valid,
    input logic                 desc_wr_ready,
    input logic [NEVENTS_W-1:0] desc_wr_nevents,
    input logic                 close_valid,
    input logic                 close_ready,
    input logic                 close_marker,
    input logic                 newq_valid,
    input logic                 newq_ready,
    input logic                 retxq_valid,
    input logic                 retxq_ready,
    input logic                 rd_req_valid,
    input logic                 rd_req_ready,
    input logic                 rd_info_valid,
    input logic                 rd_info_ready,
    input logic                 rd_flit_valid,
    input logic                 rd_flit_ready,
    input logic                 link_tx_valid,
    input logic                 link_tx_vc,
    input logic                 link_tx_last,
    input logic [CREDIT_W:0]    vc0_credits,
    input logic                 link_rx_valid,
    input logic                 ack_valid,
    input logic                 ack_ready,
    input logic                 ctrl_valid,
    input logic                 ctrl_ready,
    input logic                 adm_valid,
    input logic                 adm_ready,
    input logic [1:0]           rx_ev_valid,
    input logic [1:0]           rx_ev_ready,
    input logic                 m_axis_tvalid,
    input logic                 m_axis_tready
);
  localparam int unsigned CW = $clog2(NUM_CORES + 1);

  // event ports, summed over cores
  logic [CW-1:0] ev_both;
  logic [CW-1:0] ev_wait;
  logic [CW-1:0] ev_free;
  logic [CW-1:0] ev_none;

  always_comb begin
    ev_both = '0;
    ev_wait = '0;
    ev_free = '0;
    ev_none = '0;
    for (int unsigned c = 0; c < NUM_CORES; c++) begin
      ev_both += CW'(ev_valid[c] && ev_ready[c]);
      ev_wait += CW'(ev_valid[c] && !ev_ready[c]);
      ev_free += CW'(!ev_valid[c] && ev_ready[c]);
      ev_none += CW'(!ev_valid[c] && !ev_ready[c]);
    end
  end

  thr_perf_ctr #(.N(4), .W(CW)) u_ev (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inc_i ({ev_none, ev_free, ev_wait, ev_both})
  );

  // two-lane paths
  thr_perf_hs u_ing0 (.clk_i, .rst_ni, .valid_i(ing_valid[0]), .ready_i(ing_ready[0]));
  thr_perf_hs u_ing1 (.clk_i, .rst_ni, .valid_i(ing_valid[1]), .ready_i(ing_ready[1]));
  thr_perf_hs u_copy0 (.clk_i, .rst_ni, .valid_i(copy_valid[0]), .ready_i(copy_ready[0]));
  thr_perf_hs u_copy1 (.clk_i, .rst_ni, .valid_i(copy_valid[1]), .ready_i(copy_ready[1]));
  thr_perf_hs u_rx_ev0 (.clk_i, .rst_ni, .valid_i(rx_ev_valid[0]), .ready_i(rx_ev_ready[0]));
  thr_perf_hs u_rx_ev1 (.clk_i, .rst_ni, .valid_i(rx_ev_valid[1]), .ready_i(rx_ev_ready[1]));

  // assembler to send side
  thr_perf_hs u_slot (.clk_i, .rst_ni, .valid_i(slot_valid), .ready_i(slot_take));
  thr_perf_hs u_row_wr (.clk_i, .rst_ni, .valid_i(row_wr_valid), .ready_i(row_wr_ready));
  thr_perf_hs u_desc_wr (.clk_i, .rst_ni, .valid_i(desc_wr_valid), .ready_i(desc_wr_ready));
  thr_perf_hs u_close (.clk_i, .rst_ni, .valid_i(close_valid), .ready_i(close_ready));

  // packets closed, their events, markers
  thr_perf_ctr #(.N(3), .W(NEVENTS_W)) u_pkt (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inc_i ({NEVENTS_W'(close_valid && close_ready && close_marker),
               desc_wr_valid && desc_wr_ready ? desc_wr_nevents : '0,
               NEVENTS_W'(desc_wr_valid && desc_wr_ready)})
  );

  // send side to transmit
  thr_perf_hs u_newq (.clk_i, .rst_ni, .valid_i(newq_valid), .ready_i(newq_ready));
  thr_perf_hs u_retxq (.clk_i, .rst_ni, .valid_i(retxq_valid), .ready_i(retxq_ready));
  thr_perf_hs u_rd_req (.clk_i, .rst_ni, .valid_i(rd_req_valid), .ready_i(rd_req_ready));
  thr_perf_hs u_rd_info (.clk_i, .rst_ni, .valid_i(rd_info_valid), .ready_i(rd_info_ready));
  thr_perf_hs u_rd_flit (.clk_i, .rst_ni, .valid_i(rd_flit_valid), .ready_i(rd_flit_ready));

  // link: data flits, control flits, packets, idle with and without data credit, flits in
  thr_perf_ctr #(.N(6)) u_link (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .inc_i ({link_rx_valid,
               !link_tx_valid && vc0_credits != '0,
               !link_tx_valid && vc0_credits == '0,
               link_tx_valid && link_tx_last,
               link_tx_valid && link_tx_vc,
               link_tx_valid && !link_tx_vc})
  );

  // receive side
  thr_perf_hs u_ack (.clk_i, .rst_ni, .valid_i(ack_valid), .ready_i(ack_ready));
  thr_perf_hs u_ctrl (.clk_i, .rst_ni, .valid_i(ctrl_valid), .ready_i(ctrl_ready));
  thr_perf_hs u_adm (.clk_i, .rst_ni, .valid_i(adm_valid), .ready_i(adm_ready));
  thr_perf_hs u_m_axis (.clk_i, .rst_ni, .valid_i(m_axis_tvalid), .ready_i(m_axis_tready));
endmodule
