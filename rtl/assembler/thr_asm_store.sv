`include "thr_assert.svh"

// State of the open assemblers and the append stage: staging writes, one
// CRC step per completed flit and the rows for the write queue.
module thr_asm_store
  import thr_pkg::*;
  import thr_asm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // decisions
    // verilator lint_off UNUSEDSIGNAL
    // the marker bit of a lane is not stored
    input thr_copy_t       [         1:0]                head_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                          slot_take_i,
    input logic            [  SLOT_W-1:0]                slot_id_i,
    input logic            [OPEN_ASM-1:0]                free_pick_i,
    input logic            [OPEN_ASM-1:0]                free_entries_i,
    input logic                                          open_a_i,
    input logic            [         1:0]                append_i,
    input logic            [         1:0][ OPEN_ASM-1:0] append_entry_i,
    input logic            [         1:0][  ENTRY_W-1:0] append_index_i,
    input logic            [         1:0][    POS_W-1:0] append_pos_i,
    input logic            [         1:0][ROW_IDX_W-1:0] append_row_i,
    input logic            [OPEN_ASM-1:0]                append_one_i,
    input logic            [OPEN_ASM-1:0]                append_two_i,
    input logic                                          pair_i,
    input logic            [OPEN_ASM-1:0]                close_set_i,
    input logic            [OPEN_ASM-1:0]                free_set_i,
    input logic            [         1:0]                push_valid_i,
    input thr_close_item_t [         1:0]                push_item_i,
    input logic            [         1:0]                port_valid_i,
    input logic            [         1:0][ OPEN_ASM-1:0] port_entry_i,
    input logic            [         1:0][  ENTRY_W-1:0] port_index_i,
    input logic            [         1:0][ROW_IDX_W-1:0] port_row_i,
    input logic            [         1:0][      POS_W:0] port_fill_i,

    // open assemblers
    output logic         [OPEN_ASM-1:0]                open_o,
    output logic         [OPEN_ASM-1:0]                closing_o,
    output logic         [OPEN_ASM-1:0][ STREAM_W-1:0] stream_o,
    output logic         [OPEN_ASM-1:0][   SLOT_W-1:0] slot_o,
    output logic         [OPEN_ASM-1:0][NEVENTS_W-1:0] count_o,
    output logic         [OPEN_ASM-1:0][    AGE_W-1:0] age_o,
    output logic         [OPEN_ASM-1:0][   TICK_W-1:0] tick_o,
    output thr_staging_t [OPEN_ASM-1:0]                staging_o,
    output logic         [OPEN_ASM-1:0][    CRC_W-1:0] crc_o,

    // append stage out
    output logic            [1:0] push_valid_o,
    output thr_close_item_t [1:0] push_item_o,
    output logic            [1:0] row_valid_o,
    output thr_row_wr_t     [1:0] row_o
);

  // The staging rows are flops (64 x 192 bits, above the 4,096-bit rule)
  // because two appends per cycle can write two different entries, which no
  // RAM macro allows.
  logic         [OPEN_ASM-1:0]                open_q;
  logic         [OPEN_ASM-1:0]                closing_q;
  logic         [OPEN_ASM-1:0][ STREAM_W-1:0] stream_q;
  logic         [OPEN_ASM-1:0][   SLOT_W-1:0] slot_q;
  logic         [OPEN_ASM-1:0][NEVENTS_W-1:0] count_q;
  logic         [OPEN_ASM-1:0][    AGE_W-1:0] age_q;
  logic         [OPEN_ASM-1:0][   TICK_W-1:0] tick_q;
  thr_staging_t [OPEN_ASM-1:0]                staging_q;
  logic         [OPEN_ASM-1:0][    CRC_W-1:0] crc_q;

  assign open_o = open_q;
  assign closing_o = closing_q;
  assign stream_o = stream_q;
  assign slot_o = slot_q;
  assign count_o = count_q;
  assign age_o = age_q;
  assign tick_o = tick_q;
  assign staging_o = staging_q;
  assign crc_o = crc_q;

  // append stage registers
  logic            [1:0]                y_append_q;
  logic            [1:0][ OPEN_ASM-1:0] y_entry_q;
  logic            [1:0][  ENTRY_W-1:0] y_index_q;
  logic            [1:0][    POS_W-1:0] y_pos_q;
  logic            [1:0][ROW_IDX_W-1:0] y_row_q;
  logic            [1:0][  EVENT_W-1:0] y_event_q;
  logic                                 y_pair_q;
  logic            [1:0]                y_port_q;
  logic            [1:0][ OPEN_ASM-1:0] y_port_entry_q;
  logic            [1:0][  ENTRY_W-1:0] y_port_index_q;
  logic            [1:0][ROW_IDX_W-1:0] y_port_row_q;
  logic            [1:0][      POS_W:0] y_port_fill_q;
  logic            [1:0]                y_push_valid_q;
  thr_close_item_t [1:0]                y_push_item_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      y_append_q <= '0;
      y_port_q <= '0;
      y_push_valid_q <= '0;
    end else begin
      y_append_q <= append_i;
      y_port_q <= port_valid_i;
      y_push_valid_q <= push_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    y_entry_q <= append_entry_i;
    y_pos_q <= append_pos_i;
    y_row_q <= append_row_i;
    y_event_q <= {head_i[1].ev, head_i[0].ev};
    y_pair_q <= pair_i;
    y_port_entry_q <= port_entry_i;
    y_port_row_q <= port_row_i;
    y_port_fill_q <= port_fill_i;
    y_push_item_q <= push_item_i;
    y_index_q <= append_index_i;
    y_port_index_q <= port_index_i;
  end

  assign push_valid_o = y_push_valid_q;
  assign push_item_o  = y_push_item_q;
  assign row_valid_o  = y_port_q;

  // staging writes, flit CRC and rows
  thr_staging_t [1:0]             y_staging;
  logic         [1:0][ CRC_W-1:0] y_crc;
  logic         [1:0]             y_flit;
  logic         [1:0][FLIT_W-1:0] y_flit_data;
  logic         [1:0][ CRC_W-1:0] y_crc_next;
  thr_staging_t [1:0]             y_port_staging;

  always_comb begin
    for (int unsigned lane = 0; lane < 2; lane++) begin
      y_staging[lane] = '0;
      y_crc[lane] = '0;
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        y_staging[lane] |= y_entry_q[lane][entry] ? staging_q[entry] : '0;
        y_crc[lane] |= y_entry_q[lane][entry] ? crc_q[entry] : '0;
      end
      y_flit[lane] = y_append_q[lane] && y_pos_q[lane][0];
    end
    y_flit_data[0] = {y_event_q[0], y_staging[0][{y_pos_q[0][POS_W-1], 1'b0}]};
    y_flit_data[1] = {
      y_event_q[1], y_pair_q ? y_event_q[0] : y_staging[1][{y_pos_q[1][POS_W-1], 1'b0}]
    };

    // events appended this cycle are not in the staging flops yet
    for (int unsigned port = 0; port < 2; port++) begin
      y_port_staging[port] = '0;
      row_o[port].slot = '0;
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        y_port_staging[port] |= y_port_entry_q[port][entry] ? staging_q[entry] : '0;
        row_o[port].slot |= y_port_entry_q[port][entry] ? slot_q[entry] : '0;
      end
      row_o[port].row  = y_port_row_q[port];
      row_o[port].data = '0;
      for (int unsigned pos = 0; pos < EVENTS_PER_ROW; pos++) begin
        if ((POS_W + 1)'(pos) < y_port_fill_q[port]) begin
          if (pos < STAGED) begin
            row_o[port].data[pos*EVENT_W+:EVENT_W] = y_port_staging[port][pos];
          end
          for (int unsigned lane = 0; lane < 2; lane++) begin
            if (y_append_q[lane] && y_index_q[lane] == y_port_index_q[port] &&
                y_row_q[lane] == y_port_row_q[port] && y_pos_q[lane] == POS_W'(pos)) begin
              row_o[port].data[pos*EVENT_W+:EVENT_W] = y_event_q[lane];
            end
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_flit_crc
    thr_crc32_step #(
        .BYTES(FLIT_BYTES)
    ) u_flit_crc (
        .crc_i (y_crc[lane]),
        .data_i(y_flit_data[lane]),
        .crc_o (y_crc_next[lane])
    );
  end

  // entry state
  logic [OPEN_ASM-1:0][NEVENTS_W-1:0] count_base;

  always_comb begin
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      count_base[entry] = free_entries_i[entry] ? '0 : count_q[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      closing_q <= '0;
      count_q <= '0;
      age_q <= '0;
    end else begin
      open_q <= (open_q | (slot_take_i ? free_pick_i : '0)) & ~close_set_i;
      closing_q <= (closing_q | close_set_i) & ~free_set_i;
      for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
        if (append_one_i[entry] && append_two_i[entry]) begin
          count_q[entry] <= count_base[entry] + NEVENTS_W'(2);
        end else if (append_one_i[entry] || append_two_i[entry]) begin
          count_q[entry] <= count_base[entry] + NEVENTS_W'(1);
        end else begin
          count_q[entry] <= count_base[entry];
        end
        if (slot_take_i && free_pick_i[entry]) begin
          age_q[entry] <= AGE_W'(1);
        end else if (open_q[entry] && age_q[entry] != AGE_W'(ASM_AGE_LIMIT)) begin
          age_q[entry] <= age_q[entry] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      if (slot_take_i && free_pick_i[entry]) begin
        stream_q[entry] <= open_a_i ? head_i[0].stream : head_i[1].stream;
        tick_q[entry] <= open_a_i ? head_i[0].emit_tick : head_i[1].emit_tick;
        slot_q[entry] <= slot_id_i;
        crc_q[entry] <= CRC_INIT;
      end else begin
        for (int unsigned lane = 0; lane < 2; lane++) begin
          if (y_flit[lane] && y_entry_q[lane][entry]) begin
            crc_q[entry] <= y_crc_next[lane];
          end
        end
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (y_append_q[lane] && y_entry_q[lane][entry] &&
            y_pos_q[lane] != POS_W'(EVENTS_PER_ROW - 1)) begin
          staging_q[entry][y_pos_q[lane]] <= y_event_q[lane];
        end
      end
    end
  end

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(open_or_closing, (open_q & closing_q) == '0)
  `THR_ASSERT(free_only_closing, (free_set_i & ~closing_q) == '0)
  // verilator lint_on SYNCASYNCNET

endmodule
