`include "thr_assert.svh"

module thr_retx_buf
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic enable_i,
    output logic init_done_o,

    // writes from the assembler
    input  logic         row_wr_valid_i,
    output logic         row_wr_ready_o,
    input  thr_row_wr_t  row_wr_i,
    input  logic         desc_wr_valid_i,
    output logic         desc_wr_ready_o,
    input  thr_desc_wr_t desc_wr_i,

    // packet read
    input  logic                       rd_req_valid_i,
    output logic                       rd_req_ready_o,
    input  logic          [SLOT_W-1:0] rd_req_slot_i,
    output logic                       rd_info_valid_o,
    input  logic                       rd_info_ready_i,
    output thr_pkt_info_t              rd_info_o,
    output logic                       rd_flit_valid_o,
    input  logic                       rd_flit_ready_i,
    output logic          [FLIT_W-1:0] rd_flit_o,

    // directory
    output logic           [SLOT_W-1:0] lookup_slot_o,
    // the retransmit flag is the directory's own
    // verilator lint_off UNUSEDSIGNAL
    input  thr_dir_entry_t              lookup_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        discard_o,
    output logic           [SLOT_W-1:0] discard_slot_o,
    output logic                        done_o,
    output logic           [SLOT_W-1:0] done_slot_o,

    // errors
    output logic         ecc_cor_o,
    output logic         ecc_unc_o,
    output logic         err_valid_o,
    output thr_err_rec_t err_rec_o,
    input  thr_inject_t  inject_i,
    output logic         inject_done_o
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned FLIT_SLOTS = 4;
  localparam int unsigned FLIT_PTR_W = $clog2(FLIT_SLOTS);

  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [NFLITS_W-1:0] nflits;
    logic [STREAM_W-1:0] stream;
    logic [TICK_W-1:0]   emit_tick;
  } job_t;

  logic desc_init_done;
  logic data_init_done;
  logic running;

  assign init_done_o = desc_init_done && data_init_done;
  assign running = enable_i && init_done_o;

  // request and descriptor read
  logic                   req_valid_q;
  logic [     SLOT_W-1:0] req_slot_q;
  logic                   desc_rd_q;
  logic [     SLOT_W-1:0] desc_slot_q;
  logic [QUEUE_CNT_W-1:0] info_count;
  logic [QUEUE_CNT_W-1:0] job_count;
  logic                   issue;

  assign issue = running && req_valid_q
                 && (info_count + QUEUE_CNT_W'(desc_rd_q) < QUEUE_CNT_W'(QUEUE_DEPTH))
                 && (job_count + QUEUE_CNT_W'(desc_rd_q) < QUEUE_CNT_W'(QUEUE_DEPTH));
  assign rd_req_ready_o = running && (!req_valid_q || issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_slot_q  <= '0;
      desc_rd_q   <= 1'b0;
      desc_slot_q <= '0;
    end else begin
      if (rd_req_valid_i && rd_req_ready_o) begin
        req_valid_q <= 1'b1;
        req_slot_q  <= rd_req_slot_i;
      end else if (issue) begin
        req_valid_q <= 1'b0;
      end
      desc_rd_q <= issue;
      if (issue) begin
        desc_slot_q <= req_slot_q;
      end
    end
  end

  // descriptor ram, reads take precedence over assembler writes
  thr_desc_t desc_rd_data;
  logic      desc_cor;
  logic      desc_unc;

  assign desc_wr_ready_o = running && !issue;

  logic desc_inject_done;
  logic data_inject_done;

  thr_ecc_ram #(
      .WORDS   (NUM_SLOTS),
      .WIDTH   (DESC_W),
      .TWO_PORT(1'b0)
  ) u_desc_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(desc_init_done),
      .rd_req_i   (issue),
      .rd_addr_i  (req_slot_q),
      .rd_data_o  (desc_rd_data),
      .wr_req_i   (desc_wr_valid_i && desc_wr_ready_o),
      .wr_addr_i  (desc_wr_i.slot),
      .wr_data_i  (desc_wr_i.desc),
      .err_cor_o  (desc_cor),
      .err_unc_o  (desc_unc),
      // verilator lint_off PINCONNECTEMPTY
      .err_addr_o (),
      // verilator lint_on PINCONNECTEMPTY
      .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_RETX_DESC),
      .inj_two_i  (inject_i.two_bits),
      .inj_done_o (desc_inject_done)
  );

  // packet info from the descriptor and the directory
  thr_pkt_info_t info;
  job_t          job_in;
  logic          live;
  logic          info_push_ready;
  logic          job_push_ready;

  assign lookup_slot_o = desc_slot_q;
  assign live = !lookup_i.acked;

  always_comb begin
    info.live = live;
    info.ecc_err = desc_unc;
    info.stream = lookup_i.stream;
    info.seq = lookup_i.seq;
    info.desc = desc_rd_data;
    info.desc.nflits = lookup_i.nflits;
    job_in.slot = desc_slot_q;
    job_in.nflits = lookup_i.nflits;
    job_in.stream = lookup_i.stream;
    job_in.emit_tick = desc_rd_data.emit_tick;
  end

  // A read that sends no flits (acknowledged, or a descriptor that cannot be corrected) ends here.
  assign discard_o = desc_rd_q && (!live || desc_unc);
  assign discard_slot_o = desc_slot_q;

  thr_fifo #(
      .WIDTH($bits(thr_pkt_info_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_info_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(desc_rd_q),
      .push_ready_o(info_push_ready),
      .push_data_i (info),
      .pop_valid_o (rd_info_valid_o),
      .pop_ready_i (rd_info_ready_i),
      .pop_data_o  (rd_info_o),
      .count_o     (info_count)
  );

  // row streaming
  logic                 job_valid;
  logic                 job_pop;
  job_t                 job;
  logic                 write_phase_q;
  logic [ROW_IDX_W-1:0] row_q;
  logic                 row_rd;
  logic                 row_last;
  logic [          2:0] flit_count_q;

  thr_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_job_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(desc_rd_q && live && !desc_unc),
      .push_ready_o(job_push_ready),
      .push_data_i (job_in),
      .pop_valid_o (job_valid),
      .pop_ready_i (job_pop),
      .pop_data_o  (job),
      .count_o     (job_count)
  );

  // Read and write cycles alternate, so one row (two flits) leaves every other cycle. A row is
  // read only while the flit buffer can take both its flits.
  assign row_last = row_q == ROW_IDX_W'((job.nflits - 1'b1) >> 1);
  assign row_rd = running && !write_phase_q && job_valid && (flit_count_q <= 3'd2);
  assign job_pop = row_rd && row_last;
  assign row_wr_ready_o = running && write_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_phase_q <= 1'b1;
      row_q <= '0;
    end else begin
      if (running) begin
        write_phase_q <= !write_phase_q;
      end
      if (row_rd) begin
        row_q <= row_last ? '0 : row_q + 1'b1;
      end
    end
  end

  logic [ROW_W-1:0] row_rd_data;
  logic             data_cor;
  logic             data_unc;

  thr_ecc_ram #(
      .WORDS   (RETX_ROWS),
      .WIDTH   (ROW_W),
      .TWO_PORT(1'b0)
  ) u_data_ram (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(data_init_done),
      .rd_req_i   (row_rd),
      .rd_addr_i  ({job.slot, row_q}),
      .rd_data_o  (row_rd_data),
      .wr_req_i   (row_wr_valid_i && row_wr_ready_o),
      .wr_addr_i  ({row_wr_i.slot, row_wr_i.row}),
      .wr_data_i  (row_wr_i.data),
      .err_cor_o  (data_cor),
      .err_unc_o  (data_unc),
      // verilator lint_off PINCONNECTEMPTY
      .err_addr_o (),
      // verilator lint_on PINCONNECTEMPTY
      .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_RETX_DATA),
      .inj_two_i  (inject_i.two_bits),
      .inj_done_o (data_inject_done)
  );

  assign inject_done_o = desc_inject_done || data_inject_done;

  // row in flight
  logic                row_valid_q;
  logic                row_two_q;
  logic                row_last_q;
  logic [  SLOT_W-1:0] row_slot_q;
  logic [STREAM_W-1:0] row_stream_q;
  logic [  TICK_W-1:0] row_tick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_two_q <= 1'b0;
      row_last_q <= 1'b0;
      row_slot_q <= '0;
      row_stream_q <= '0;
      row_tick_q <= '0;
    end else begin
      row_valid_q <= row_rd;
      if (row_rd) begin
        row_two_q <= !row_last || !job.nflits[0];
        row_last_q <= row_last;
        row_slot_q <= job.slot;
        row_stream_q <= job.stream;
        row_tick_q <= job.emit_tick;
      end
    end
  end

  assign done_o = row_valid_q && row_last_q;
  assign done_slot_o = row_slot_q;

  // flit buffer, two in and one out per cycle
  logic [FLIT_SLOTS-1:0][FLIT_W-1:0] flit_q;
  logic [FLIT_PTR_W-1:0]             flit_wr_q;
  logic [FLIT_PTR_W-1:0]             flit_rd_q;
  logic                              flit_pop;
  logic [           2:0]             flit_push_count;

  assign flit_pop = rd_flit_valid_o && rd_flit_ready_i;
  assign flit_push_count = row_valid_q ? (row_two_q ? 3'd2 : 3'd1) : 3'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_wr_q <= '0;
      flit_rd_q <= '0;
      flit_count_q <= '0;
    end else begin
      flit_wr_q <= flit_wr_q + FLIT_PTR_W'(flit_push_count);
      flit_rd_q <= flit_rd_q + FLIT_PTR_W'(flit_pop);
      flit_count_q <= flit_count_q + flit_push_count - 3'(flit_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_valid_q) begin
      flit_q[flit_wr_q] <= row_rd_data[FLIT_W-1:0];
      if (row_two_q) begin
        flit_q[flit_wr_q+1'b1] <= row_rd_data[ROW_W-1:FLIT_W];
      end
    end
  end

  assign rd_flit_valid_o = flit_count_q != '0;
  assign rd_flit_o = flit_q[flit_rd_q];

  // errors
  thr_err_rec_t err_rec;

  always_comb begin
    err_rec.cause = ERR_RETX_ECC;
    err_rec.id = LOG_ID_W'(desc_unc ? lookup_i.stream : row_stream_q);
    err_rec.tick = desc_unc ? desc_rd_data.emit_tick : row_tick_q;
  end

  assign ecc_cor_o   = (desc_rd_q && desc_cor) || (row_valid_q && data_cor);
  assign ecc_unc_o   = (desc_rd_q && desc_unc) || (row_valid_q && data_unc);
  assign err_valid_o = ecc_unc_o;
  assign err_rec_o   = err_rec;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(info_handshake, rd_info_valid_o, rd_info_ready_i, rd_info_o)
  `THR_ASSERT_HANDSHAKE(flit_handshake, rd_flit_valid_o, rd_flit_ready_i, rd_flit_o)
  `THR_ASSERT(info_room, desc_rd_q |-> info_push_ready && (job_push_ready || !live))
  `THR_ASSERT(flit_room, flit_count_q <= 3'(FLIT_SLOTS))
  `THR_ASSERT(read_of_queued, desc_rd_q |-> lookup_i.state == SLOT_QUEUED)
  `THR_ASSERT(one_data_access, !(row_rd && row_wr_ready_o))
  `THR_ASSERT(one_desc_access, !(issue && desc_wr_valid_i && desc_wr_ready_o))
  `THR_ASSERT(nflits_range, job_valid |-> job.nflits != '0)
  // verilator lint_on SYNCASYNCNET

endmodule
