`include "thr_assert.svh"

module thr_send_dir_free
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 enable_i,
    input logic [NUM_SLOTS-1:0] is_free_i,
    input logic                 backlog_full_i,

    // offer to the assembler
    output logic              slot_valid_o,
    output logic [SLOT_W-1:0] slot_id_o,
    input  logic              slot_take_i,

    // registered take for the directory
    output logic              take_o,
    output logic [SLOT_W-1:0] take_slot_o,

    output logic [SLOT_W:0] free_slots_o,
    output logic            slots_low_o
);

  localparam int unsigned GROUP = 32;
  localparam int unsigned NUM_GROUPS = NUM_SLOTS / GROUP;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP + 1);
  localparam int unsigned GROUP_SEL_W = $clog2(NUM_GROUPS);
  localparam int unsigned GROUP_INDEX_W = $clog2(GROUP);
  localparam int unsigned OFFER_DEPTH = 4;

  // Free slots are found by a registered search per group of 32 and queued ahead of the offer.
  // A queued slot stays free in the directory and is held out of the search until its take has
  // been written.
  logic [  NUM_SLOTS-1:0]                    held_q;
  logic [  NUM_SLOTS-1:0]                    held_d;
  logic [  NUM_SLOTS-1:0]                    avail;

  logic [ NUM_GROUPS-1:0]                    pick_valid_q;
  logic [ NUM_GROUPS-1:0][GROUP_INDEX_W-1:0] pick_index_q;
  logic [ NUM_GROUPS-1:0]                    pick_valid_d;
  logic [ NUM_GROUPS-1:0][GROUP_INDEX_W-1:0] pick_index_d;
  logic                                      push;
  logic                                      push_ready;
  logic [GROUP_SEL_W-1:0]                    push_group;
  logic [     SLOT_W-1:0]                    push_slot;
  logic                                      offer_valid;
  logic [     SLOT_W-1:0]                    offer_slot;
  logic                                      take;
  logic                                      take_q;
  logic [     SLOT_W-1:0]                    take_slot_q;

  assign avail = is_free_i & ~held_q;

  // queue the lowest group that has a candidate
  always_comb begin
    push_group = '0;
    for (int g = NUM_GROUPS - 1; g >= 0; g--) begin
      if (pick_valid_q[g]) begin
        push_group = GROUP_SEL_W'(g);
      end
    end
  end

  assign push = enable_i && push_ready && (|pick_valid_q);
  assign push_slot = {push_group, pick_index_q[push_group]};

  // The group that is queuing masks its own candidate, since the held bit is set only at the
  // end of this cycle.
  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      logic [GROUP-1:0] open;
      open = avail[g*GROUP+:GROUP];
      if (push && (push_group == GROUP_SEL_W'(g))) begin
        open[pick_index_q[g]] = 1'b0;
      end
      pick_valid_d[g] = |open;
      pick_index_d[g] = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (open[i]) begin
          pick_index_d[g] = GROUP_INDEX_W'(i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= '0;
      pick_index_q <= '0;
    end else begin
      pick_valid_q <= pick_valid_d;
      pick_index_q <= pick_index_d;
    end
  end

  thr_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(OFFER_DEPTH)
  ) u_offer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_slot),
      .pop_valid_o (offer_valid),
      .pop_ready_i (take),
      .pop_data_o  (offer_slot),
      // verilator lint_off PINCONNECTEMPTY
      .count_o     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign take = slot_valid_o && slot_take_i;

  // The take reaches the directory one cycle late, so that the entry update starts from flops
  // and not from the assembler's handshake.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
      take_slot_q <= '0;
    end else begin
      take_q <= take;
      if (take) begin
        take_slot_q <= offer_slot;
      end
    end
  end

  assign take_o = take_q;
  assign take_slot_o = take_slot_q;

  always_comb begin
    held_d = held_q;
    if (take_q) begin
      held_d[take_slot_q] = 1'b0;
    end
    if (push) begin
      held_d[push_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  // An offer is withdrawn while the unsent backlog is at its bound, even one already shown, because
  // the assembler takes a slot only when it opens a packet.
  assign slot_valid_o = offer_valid && enable_i && !backlog_full_i;
  assign slot_id_o = offer_slot;

  // free count in two steps
  logic [NUM_GROUPS-1:0][GROUP_CNT_W-1:0] group_free_q;
  logic [      SLOT_W:0]                  free_slots_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_free_q <= '0;
      free_slots_q <= '0;
    end else begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        group_free_q[g] <= GROUP_CNT_W'($countones(is_free_i[g*GROUP+:GROUP]));
      end
      free_slots_q <= sum_groups(group_free_q);
    end
  end

  function automatic logic [SLOT_W:0] sum_groups(
      input logic [NUM_GROUPS-1:0][GROUP_CNT_W-1:0] groups);
    logic [SLOT_W:0] sum;
    sum = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      sum += (SLOT_W + 1)'(groups[g]);
    end
    return sum;
  endfunction

  assign free_slots_o = free_slots_q;

  // age hold for the assembler
  // Packets closed by age while the backlog is at its bound, or while fewer slots are free than
  // assemblers could open, would not leave sooner and only take slots with few events each.
  logic slots_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_low_q <= 1'b0;
    end else begin
      slots_low_q <= free_slots_q < (SLOT_W + 1)'(SLOTS_LOW);
    end
  end

  assign slots_low_o = slots_low_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT(offer_kept, offer_valid && !take |=> offer_valid && $stable(offer_slot))
  `THR_ASSERT(offer_is_free, offer_valid |-> is_free_i[offer_slot] && held_q[offer_slot])
  `THR_ASSERT(push_not_held, push |-> is_free_i[push_slot] && !held_q[push_slot])
  `THR_ASSERT(held_is_free, (held_q & ~is_free_i) == '0)
  `THR_ASSERT(take_needs_offer, slot_take_i |-> slot_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
