`include "thr_assert.svh"

module thr_mcast
  import thr_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     init_done_i,
    output logic     init_done_o,
    // verilator lint_off UNUSEDSIGNAL
    // the shared settings carry every unit's fields, of which only sub_mask is read here
    input  thr_cfg_t cfg_i,
    // verilator lint_on UNUSEDSIGNAL

    input  logic           [1:0] in_valid_i,
    output logic           [1:0] in_ready_o,
    input  thr_ing_entry_t [1:0] in_entry_i,

    output logic      [1:0] out_valid_o,
    input  logic      [1:0] out_ready_i,
    output thr_copy_t [1:0] out_copy_o,

    // table access from the registers
    input  logic                     tbl_req_valid_i,
    output logic                     tbl_req_ready_o,
    input  logic                     tbl_req_write_i,
    input  logic [     MCAST_AW-1:0] tbl_req_addr_i,
    input  logic [NUM_ENDPOINTS-1:0] tbl_req_data_i,
    output logic                     tbl_rsp_valid_o,
    output logic [NUM_ENDPOINTS-1:0] tbl_rsp_data_o,

    output logic         [1:0] copies_o,
    output logic         [1:0] empty_map_o,
    output logic               ecc_cor_o,
    output logic               ecc_unc_o,
    output logic                  err_valid_o,
    output thr_err_rec_t          err_rec_o,
    output logic [ERR_LOST_W-1:0] err_lost_o,
    input  thr_inject_t        inject_i,
    output logic               inject_done_o
);

  localparam int unsigned LookupBankDepth = 4;
  localparam int unsigned LookupSlots = 2 * LookupBankDepth;
  localparam int unsigned LookupCountWidth = $clog2(LookupSlots + 1);
  localparam int unsigned OutBankDepth = 2;
  localparam int unsigned OutCountWidth = $clog2(2 * OutBankDepth + 1);

  typedef enum logic [1:0] {
    ITEM_EVENT  = 2'd0,
    ITEM_MARKER = 2'd1,
    ITEM_EMPTY  = 2'd2,
    ITEM_ECC    = 2'd3
  } item_kind_e;

  // Translated entry waiting for the duplicator. The two lowest endpoints are
  // found before the queue, so that a fresh entry needs no search after it.
  typedef struct packed {
    item_kind_e               kind;
    logic [EP_W-1:0]          first;
    logic [EP_W-1:0]          second;
    logic                     single;
    logic                     pair;
    logic [NUM_ENDPOINTS-1:0] rest;
    thr_ing_entry_t           entry;
  } lookup_item_t;

  localparam int unsigned ItemWidth = $bits(lookup_item_t);
  localparam int unsigned CopyWidth = $bits(thr_copy_t);

  function automatic logic [MCAST_AW-1:0] table_index(input logic [CORE_W-1:0] core,
                                                      input logic [GROUP_W-1:0] group);
    return {core, group};
  endfunction

  // The prefixes are built by doubling spans, because the usual x & -x
  // becomes a carry chain across the whole map in synthesis. Both lowest bits
  // come from one prefix of (any below, two or more below).
  function automatic logic [1:0][NUM_ENDPOINTS-1:0] lowest_two(
      input logic [NUM_ENDPOINTS-1:0] bits);
    logic [NUM_ENDPOINTS-1:0] any_below;
    logic [NUM_ENDPOINTS-1:0] two_below;
    logic [1:0][NUM_ENDPOINTS-1:0] lowest;
    any_below = bits << 1;
    two_below = '0;
    for (int unsigned span = 1; span < NUM_ENDPOINTS; span *= 2) begin
      two_below = two_below | (two_below << span) | (any_below & (any_below << span));
      any_below = any_below | (any_below << span);
    end
    lowest[0] = bits & ~any_below;
    lowest[1] = bits & any_below & ~two_below;
    return lowest;
  endfunction

  function automatic logic [EP_W-1:0] endpoint_of(input logic [NUM_ENDPOINTS-1:0] onehot);
    logic [EP_W-1:0] index;
    index = '0;
    for (int unsigned ep = 0; ep < NUM_ENDPOINTS; ep++) begin
      index |= onehot[ep] ? EP_W'(ep) : '0;
    end
    return index;
  endfunction

  function automatic thr_copy_t make_copy(input thr_ing_entry_t entry,
                                          input logic [EP_W-1:0] endpoint);
    thr_copy_t   copy;
    thr_stream_t stream;
    stream.core = entry.core;
    stream.ep = endpoint;
    copy.marker = entry.marker;
    copy.stream = copy.marker ? '0 : stream;
    copy.emit_tick = entry.emit_tick;
    copy.ev = entry.ev;
    return copy;
  endfunction

  // table copies, one per lane
  logic                          table_read;
  logic                          table_write;
  logic [1:0]                    take;
  logic [1:0]                    ram_rd_req;
  logic [1:0][     MCAST_AW-1:0] ram_rd_addr;
  logic [1:0][NUM_ENDPOINTS-1:0] ram_rd_data;
  logic [1:0]                    ram_init_done;
  logic [1:0]                    ram_err_cor;
  logic [1:0]                    ram_err_unc;
  logic [1:0]                    ram_inject_done;
  // verilator lint_off UNUSEDSIGNAL
  // each lane keeps its own lookup address
  logic [1:0][     MCAST_AW-1:0] ram_err_addr;
  // verilator lint_on UNUSEDSIGNAL

  // the own sweep gates too, so nothing is accepted while this unit is in reset
  logic                          open_for_requests;

  assign init_done_o = &ram_init_done;
  assign open_for_requests = init_done_i && init_done_o;
  assign tbl_req_ready_o = open_for_requests;
  assign table_read = tbl_req_valid_i && open_for_requests && !tbl_req_write_i;
  assign table_write = tbl_req_valid_i && open_for_requests && tbl_req_write_i;

  assign take = in_valid_i & in_ready_o;
  assign ram_rd_req[0] = table_read || (take[0] && !in_entry_i[0].marker);
  assign ram_rd_req[1] = take[1] && !in_entry_i[1].marker;
  assign ram_rd_addr[0] = table_read ? tbl_req_addr_i : table_index(
      in_entry_i[0].core, in_entry_i[0].ev.neuron[GROUP_LSB+:GROUP_W]
  );
  assign ram_rd_addr[1] = table_index(
      in_entry_i[1].core, in_entry_i[1].ev.neuron[GROUP_LSB+:GROUP_W]
  );

  for (genvar copy = 0; copy < 2; copy++) begin : g_table
    thr_ecc_ram #(
        .WORDS   (MCAST_ENTRIES),
        .WIDTH   (NUM_ENDPOINTS),
        .TWO_PORT(0)
    ) u_table (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .init_done_o(ram_init_done[copy]),
        .rd_req_i   (ram_rd_req[copy]),
        .rd_addr_i  (ram_rd_addr[copy]),
        .rd_data_o  (ram_rd_data[copy]),
        .wr_req_i   (table_write),
        .wr_addr_i  (tbl_req_addr_i),
        .wr_data_i  (tbl_req_data_i),
        .err_cor_o  (ram_err_cor[copy]),
        .err_unc_o  (ram_err_unc[copy]),
        .err_addr_o (ram_err_addr[copy]),
        .inj_arm_i  (inject_i.armed && inject_i.mem == MEM_MCAST),
        .inj_two_i  (inject_i.two_bits),
        .inj_done_o (ram_inject_done[copy])
    );
  end

  // both copies take the same write and flip the same bits
  assign inject_done_o = |ram_inject_done;

  // lookup pipeline
  logic           [              1:0]                    lookup_valid_q;
  thr_ing_entry_t [              1:0]                    lookup_entry_q;
  logic                                                  table_read_q;
  logic           [              1:0]                    result_valid_q;
  thr_ing_entry_t [              1:0]                    result_entry_q;
  logic           [              1:0][NUM_ENDPOINTS-1:0] result_bitmap_q;
  logic           [              1:0]                    result_unc_q;
  logic                                                  ecc_cor_q;
  logic                                                  ecc_unc_q;
  logic                                                  rsp_valid_q;
  logic           [NUM_ENDPOINTS-1:0]                    rsp_data_q;

  // a lane's flags count only when the lane read the table
  logic           [              1:0]                    lane_read_q;
  logic           [              1:0]                    lane_cor;
  logic           [              1:0]                    lane_unc;

  assign lane_cor = ram_err_cor & (lane_read_q | {1'b0, table_read_q});
  assign lane_unc = ram_err_unc & (lane_read_q | {1'b0, table_read_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= '0;
      lane_read_q <= '0;
      table_read_q <= 1'b0;
      result_valid_q <= '0;
      result_unc_q <= '0;
      ecc_cor_q <= 1'b0;
      ecc_unc_q <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= take;
      lane_read_q <= ram_rd_req & take;
      table_read_q <= table_read;
      result_valid_q <= lookup_valid_q;
      result_unc_q <= lane_unc & lane_read_q;
      ecc_cor_q <= |lane_cor;
      ecc_unc_q <= |lane_unc;
      rsp_valid_q <= table_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_entry_q  <= in_entry_i;
    result_entry_q  <= lookup_entry_q;
    result_bitmap_q <= ram_rd_data;
    // a software read of a word with an uncorrectable error returns an empty bitmap
    if (table_read_q) begin
      rsp_data_q <= ram_err_unc[0] ? '0 : ram_rd_data[0];
    end
  end

  assign tbl_rsp_valid_o = rsp_valid_q;
  assign tbl_rsp_data_o = rsp_data_q;
  assign ecc_cor_o = ecc_cor_q;
  assign ecc_unc_o = ecc_unc_q;

  // classify and queue
  lookup_item_t [                 1:0] push_item;
  logic         [                 1:0] lookup_push_ready;
  logic         [                 1:0] lookup_pop_valid;
  logic         [                 1:0] lookup_pop_ready;
  lookup_item_t [                 1:0] lookup_head;
  logic         [LookupCountWidth-1:0] lookup_count;
  logic         [                 2:0] in_flight;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      logic [NUM_ENDPOINTS-1:0] bitmap;
      logic [1:0][NUM_ENDPOINTS-1:0] lowest;
      bitmap = result_entry_q[lane].marker ? '0 : result_bitmap_q[lane] & cfg_i.sub_mask;
      lowest = lowest_two(bitmap);
      push_item[lane].entry = result_entry_q[lane];
      push_item[lane].first = endpoint_of(lowest[0]);
      push_item[lane].second = endpoint_of(lowest[1]);
      push_item[lane].rest = bitmap & ~lowest[0] & ~lowest[1];
      push_item[lane].single = lowest[1] == '0;
      push_item[lane].pair = push_item[lane].rest == '0;
      if (result_entry_q[lane].marker) begin
        push_item[lane].kind = ITEM_MARKER;
      end else if (result_unc_q[lane]) begin
        push_item[lane].kind = ITEM_ECC;
      end else if (bitmap == '0) begin
        push_item[lane].kind = ITEM_EMPTY;
      end else begin
        push_item[lane].kind = ITEM_EVENT;
      end
    end
  end

  thr_lane_fifo #(
      .WIDTH     (ItemWidth),
      .BANK_DEPTH(LookupBankDepth)
  ) u_lookup_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(result_valid_q),
      .push_ready_o(lookup_push_ready),
      .push_data_i (push_item),
      .pop_valid_o (lookup_pop_valid),
      .pop_ready_i (lookup_pop_ready),
      .pop_data_o  (lookup_head),
      .count_o     (lookup_count)
  );

  // Entries are accepted only when the queue has room for them and for all
  // lookups still in flight, because a table read cannot be held back.
  assign in_flight = 3'(lookup_valid_q[0]) + 3'(lookup_valid_q[1]) +
                     3'(result_valid_q[0]) + 3'(result_valid_q[1]);

  always_comb begin
    logic [LookupCountWidth:0] used;
    used = (LookupCountWidth + 1)'(lookup_count) + (LookupCountWidth + 1)'(in_flight);
    in_ready_o = '0;
    if (open_for_requests && !tbl_req_valid_i) begin
      in_ready_o[0] = used < (LookupCountWidth + 1)'(LookupSlots);
      in_ready_o[1] = used + 1'b1 < (LookupCountWidth + 1)'(LookupSlots);
    end
  end

  // duplicator
  lookup_item_t                                        head;
  // verilator lint_off UNUSEDSIGNAL
  // the pair flag of the second entry is read only once it is the head
  lookup_item_t                                        next;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                resume_q;
  logic                                                resume_d;
  logic         [NUM_ENDPOINTS-1:0]                    left_q;
  logic         [NUM_ENDPOINTS-1:0]                    left_d;
  logic         [              1:0][NUM_ENDPOINTS-1:0] left_lowest;
  logic         [NUM_ENDPOINTS-1:0]                    left_rest;
  logic         [NUM_ENDPOINTS-1:0]                    head_others;
  logic         [NUM_ENDPOINTS-1:0]                    next_others;
  logic         [         EP_W-1:0]                    head_first;
  logic         [         EP_W-1:0]                    head_second;
  logic                                                head_single;
  logic                                                head_pair_ends;
  logic                                                head_drop;
  logic                                                next_drop;
  logic                                                next_dropped;
  logic         [              1:0]                    dup_valid;
  thr_copy_t    [              1:0]                    dup_copy;
  logic         [              1:0]                    out_push_ready;
  logic         [              1:0]                    dup_move;
  // verilator lint_off UNUSEDSIGNAL
  // the duplicator reads the queue's ready lanes rather than its fill level
  logic         [OutCountWidth-1:0]                    out_count;
  // verilator lint_on UNUSEDSIGNAL

  assign head = lookup_head[0];
  assign next = lookup_head[1];

  // A partly copied entry continues from its own register of the endpoints
  // left, so the search runs from a flop and not from the queue read.
  assign left_lowest = lowest_two(left_q);
  assign left_rest = left_q & ~left_lowest[0] & ~left_lowest[1];
  assign head_others = head.rest | (NUM_ENDPOINTS'(1) << head.second);
  assign next_others = next.rest | (NUM_ENDPOINTS'(1) << next.second);

  assign head_first = resume_q ? endpoint_of(left_lowest[0]) : head.first;
  assign head_second = resume_q ? endpoint_of(left_lowest[1]) : head.second;
  assign head_single = resume_q ? left_lowest[1] == '0 : head.single;
  assign head_pair_ends = resume_q ? left_rest == '0 : head.pair;
  assign head_drop = lookup_pop_valid[0] && (head.kind inside {ITEM_EMPTY, ITEM_ECC});
  assign next_drop = lookup_pop_valid[1] && (next.kind inside {ITEM_EMPTY, ITEM_ECC});

  always_comb begin
    dup_valid = '0;
    dup_copy[0] = make_copy(head.entry, head_first);
    dup_copy[1] = head_single ? make_copy(next.entry, next.first) :
        make_copy(head.entry, head_second);
    if (lookup_pop_valid[0] && !head_drop) begin
      dup_valid[0] = 1'b1;
      dup_valid[1] = !head_single ||
                     (lookup_pop_valid[1] && (next.kind inside {ITEM_EVENT, ITEM_MARKER}));
    end
  end

  assign dup_move[0] = dup_valid[0] && out_push_ready[0];
  assign dup_move[1] = dup_valid[1] && out_push_ready[1] && dup_move[0];

  // pops and the endpoints left
  always_comb begin
    lookup_pop_ready = '0;
    resume_d = resume_q;
    left_d = left_q;
    if (head_drop) begin
      lookup_pop_ready = {next_drop, 1'b1};
      resume_d = 1'b0;
      left_d = '0;
    end else if (dup_move[0] && head_single) begin
      lookup_pop_ready[0] = 1'b1;
      resume_d = 1'b0;
      left_d = '0;
      if (dup_move[1]) begin
        lookup_pop_ready[1] = next.single;
        resume_d = !next.single;
        left_d = next.single ? '0 : next_others;
      end else begin
        lookup_pop_ready[1] = next_drop;
      end
    end else if (dup_move[0]) begin
      if (dup_move[1] && head_pair_ends) begin
        lookup_pop_ready[0] = 1'b1;
        resume_d = 1'b0;
        left_d = '0;
      end else begin
        resume_d = 1'b1;
        if (dup_move[1]) begin
          left_d = resume_q ? left_rest : head.rest;
        end else begin
          left_d = resume_q ? left_q & ~left_lowest[0] : head_others;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resume_q <= 1'b0;
      left_q   <= '0;
    end else begin
      resume_q <= resume_d;
      left_q   <= left_d;
    end
  end

  thr_lane_fifo #(
      .WIDTH     (CopyWidth),
      .BANK_DEPTH(OutBankDepth)
  ) u_out_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(dup_move),
      .push_ready_o(out_push_ready),
      .push_data_i (dup_copy),
      .pop_valid_o (out_valid_o),
      .pop_ready_i (out_ready_i),
      .pop_data_o  (out_copy_o),
      .count_o     (out_count)
  );

  // counts and the error log
  logic         [1:0] copies_q;
  logic         [1:0] empty_map_q;
  logic               err_valid_q;
  thr_err_rec_t       err_rec_q;
  logic               err_lost_q;
  logic         [1:0] copy_sent;

  assign copy_sent[0] = out_valid_o[0] && out_ready_i[0] && !out_copy_o[0].marker;
  assign copy_sent[1] = out_valid_o[1] && out_ready_i[1] && out_ready_i[0] && !out_copy_o[1].marker;

  // Up to two entries are dropped per cycle. The older one is logged and the other is passed
  // to the log as lost, because a unit reports at most one error per cycle.
  assign next_dropped = lookup_pop_ready[1] && next_drop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copies_q <= '0;
      empty_map_q <= '0;
      err_valid_q <= 1'b0;
      err_rec_q <= '0;
      err_lost_q <= 1'b0;
    end else begin
      copies_q <= 2'(copy_sent[0]) + 2'(copy_sent[1]);
      empty_map_q <= 2'(head_drop) + 2'(next_dropped);
      err_valid_q <= head_drop || next_dropped;
      err_lost_q <= head_drop && next_dropped;
      if (head_drop) begin
        err_rec_q.cause <= (head.kind == ITEM_ECC) ? ERR_TABLE_ECC : ERR_EMPTY_MAP;
        err_rec_q.id <= LOG_ID_W'(table_index(
            head.entry.core, head.entry.ev.neuron[GROUP_LSB+:GROUP_W]
        ));
        err_rec_q.tick <= head.entry.emit_tick;
      end else if (next_dropped) begin
        err_rec_q.cause <= (next.kind == ITEM_ECC) ? ERR_TABLE_ECC : ERR_EMPTY_MAP;
        err_rec_q.id <= LOG_ID_W'(table_index(
            next.entry.core, next.entry.ev.neuron[GROUP_LSB+:GROUP_W]
        ));
        err_rec_q.tick <= next.entry.emit_tick;
      end
    end
  end

  assign copies_o = copies_q;
  assign empty_map_o = empty_map_q;
  assign err_valid_o = err_valid_q;
  assign err_rec_o = err_rec_q;
  assign err_lost_o = ERR_LOST_W'(err_lost_q);

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(in_lanes_ordered, in_valid_i[1] |-> in_valid_i[0])
  `THR_ASSERT(in_ready_ordered, in_ready_o[1] |-> in_ready_o[0])
  `THR_ASSERT(out_lanes_ordered, out_valid_o[1] |-> out_valid_o[0])
  `THR_ASSERT(out_ready_ordered, out_ready_i[1] |-> out_ready_i[0])
  `THR_ASSERT(no_lookup_with_write, table_write |-> take == '0)
  `THR_ASSERT(table_after_init, tbl_req_valid_i && tbl_req_ready_o |-> init_done_i && init_done_o)
  `THR_ASSERT(lookup_room, result_valid_q[1] |-> lookup_push_ready[1])
  `THR_ASSERT(lookup_room_single, result_valid_q[0] |-> lookup_push_ready[0])
  `THR_ASSERT(left_within_map,
              resume_q |-> head.kind == ITEM_EVENT && (left_q & ~head_others) == '0)
  `THR_ASSERT(left_clear_when_idle, !lookup_pop_valid[0] |-> !resume_q)
  `THR_ASSERT(left_when_resuming, resume_q == (left_q != '0))
  `THR_ASSERT(copy_never_empty, dup_valid[0] && !dup_copy[0].marker |-> head.kind == ITEM_EVENT)
  `THR_ASSERT_PAST(out_lane0_hold, 1, $past(out_valid_o[0] && !out_ready_i[0]) |-> out_valid_o[0])
  `THR_ASSERT_PAST(out_lane0_stable, 1,
                   $past(out_valid_o[0] && !out_ready_i[0]) |-> $stable(out_copy_o[0]))
  `THR_ASSERT_PAST(out_lane1_hold, 1, $past(out_valid_o[1] && !out_ready_i[0]) |-> out_valid_o[1])
  `THR_ASSERT_PAST(out_lane1_stable, 1,
                   $past(out_valid_o[1] && !out_ready_i[0]) |-> $stable(out_copy_o[1]))
  `THR_ASSERT_PAST(rsp_after_read, 2, tbl_rsp_valid_o |-> $past(table_read, 2))
  `THR_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `THR_ASSERT_KNOWN(out_ready_known, out_ready_i)
  `THR_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `THR_COVER(two_copies_one_event, dup_move[1] && !head_single)
  `THR_COVER(two_events_one_cycle, lookup_pop_ready[1])
  `THR_COVER(two_drops_one_cycle, head_drop && next_dropped)
  `THR_COVER(drop_after_single_copy, !head_drop && next_dropped)
  `THR_COVER_PAST(write_between_lookups, 1, table_write && $past(take[0]))
  `THR_COVER(event_on_bad_entry, head_drop && head.kind == ITEM_ECC)
  `THR_COVER(software_read_of_bad_entry, table_read_q && ram_err_unc[0])
  // verilator lint_on SYNCASYNCNET

endmodule
