package thr_asm_pkg;

  import thr_pkg::*;

  parameter int unsigned ENTRY_W = $clog2(OPEN_ASM);
  parameter int unsigned EVENTS_PER_ROW = ROW_W / EVENT_W;
  parameter int unsigned POS_W = $clog2(EVENTS_PER_ROW);
  parameter int unsigned STAGED = EVENTS_PER_ROW - 1;
  parameter int unsigned AGE_W = $clog2(ASM_AGE_LIMIT + 1);

  // input window
  parameter int unsigned WINDOW_SLOTS = 4;
  parameter int unsigned WINDOW_COUNT_W = $clog2(WINDOW_SLOTS + 1);

  // close queue and row write queue
  parameter int unsigned CLOSE_BANK_DEPTH = OPEN_ASM / 2 + 2;
  parameter int unsigned CLOSE_SLOTS = 2 * CLOSE_BANK_DEPTH;
  parameter int unsigned CLOSE_COUNT_W = $clog2(CLOSE_SLOTS + 1);
  parameter int unsigned ROW_QUEUE_DEPTH = 8;
  parameter int unsigned ROW_COUNT_W = $clog2(ROW_QUEUE_DEPTH + 1);

  // Row and descriptor tags are compared as signed distances. Fewer than
  // OPEN_ASM * ROWS_PER_SLOT rows can be written while a close waits, so ten
  // bits do not wrap.
  parameter int unsigned TAG_W = 10;

  parameter logic [CRC_W-1:0] CRC_INIT = '1;

  // events held in the staging row of one entry
  typedef logic [STAGED-1:0][EVENT_W-1:0] thr_staging_t;

  // close queue item, an entry index or a tick marker
  typedef struct packed {
    logic              marker;
    logic [TICK_W-1:0] value;
  } thr_close_item_t;

  // The prefix is built by doubling spans of ORs, because the usual x & -x
  // becomes a carry chain of 64 cells in synthesis.
  function automatic logic [OPEN_ASM-1:0] lowest_entry(input logic [OPEN_ASM-1:0] entries);
    logic [OPEN_ASM-1:0] below;
    below = entries << 1;
    for (int unsigned span = 1; span < OPEN_ASM; span *= 2) begin
      below |= below << span;
    end
    return entries & ~below;
  endfunction

  function automatic logic [ENTRY_W-1:0] entry_index(input logic [OPEN_ASM-1:0] onehot);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int unsigned entry = 0; entry < OPEN_ASM; entry++) begin
      index |= onehot[entry] ? ENTRY_W'(entry) : '0;
    end
    return index;
  endfunction

endpackage
