`include "thr_assert.svh"

module thr_send_admit
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // entries from the context pipeline, in close and acknowledgment order
    input  logic             push_i,
    input  thr_admit_t       push_entry_i,
    output logic       [3:0] count_o,

    input logic [NUM_ENDPOINTS-1:0] blocked_i,
    input logic [NUM_ENDPOINTS-1:0] ended_i,
    input logic [NUM_ENDPOINTS-1:0] up_i,
    input logic [NUM_ENDPOINTS-1:0] exempt_ok_i,

    // a held packet that has become the packet at U, sent ahead of the queue
    input  logic                release_valid_i,
    input  logic [  SLOT_W-1:0] release_slot_i,
    input  logic [NFLITS_W-1:0] release_nflits_i,
    output logic                release_take_o,

    // release of parked slots by (stream, sequence)
    output logic                dir_req_o,
    output logic                dir_resume_o,
    output logic [STREAM_W-1:0] dir_stream_o,
    output logic [   SEQ_W-1:0] dir_seq_o,
    input  logic                dir_hit_i,
    input  logic [  SLOT_W-1:0] dir_slot_i,
    input  logic [NFLITS_W-1:0] dir_nflits_i,
    input  logic                dir_exempt_i,
    input  logic                dir_renew_i,
    input  logic                dir_in_flight_i,
    output logic                dir_go_o,
    output logic                dir_wait_o,
    output logic                dir_paused_o,
    output logic                dir_exempt_hold_o,
    output logic                dir_exempt_ok_o,
    output logic                dir_first_o,
    output logic                hold_o,
    output logic [  SLOT_W-1:0] hold_slot_o,

    output logic           newq_valid_o,
    input  logic           newq_ready_i,
    output thr_txq_entry_t newq_o,

    output logic                resent_valid_o,
    output logic [STREAM_W-1:0] resent_stream_o
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic                       head_valid;
  thr_admit_t                 head;
  logic                       pop;
  logic                       push_ready;
  logic           [SEQ_W-1:0] offset_q;
  logic                       last;
  logic                       load;
  logic                       blocked;
  logic                       exempt;
  logic                       exempt_hold;
  logic                       exempt_ok;
  logic                       paused;
  logic                       skip;
  logic                       all_held;
  logic                       first;
  logic [EP_W-1:0]            head_peer;
  logic                       drop;
  logic                       room;
  logic                       release_load;
  logic                       advance;
  logic                       newq_valid_q;
  thr_txq_entry_t             newq_q;

  thr_fifo #(
      .WIDTH($bits(thr_admit_t)),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_i),
      .push_ready_o(push_ready),
      .push_data_i (push_entry_i),
      .pop_valid_o (head_valid),
      .pop_ready_i (pop),
      .pop_data_o  (head),
      .count_o     (count_o)
  );

  // Endpoint blocked at any time since the entry was queued. Such an entry is held even when
  // the block has ended meanwhile, because the resend of its stream at the end of the block comes
  // behind it in this queue and must not be overtaken. An exempt packet is held only by a pair
  // that went down.
  logic [DEPTH-1:0][EP_W-1:0] peer_q;
  logic [DEPTH-1:0]           seen_q;
  logic [DEPTH-1:0]           seen_down_q;
  logic [DEPTH-1:0]           stale_q;
  logic [DEPTH-1:0][SEQ_W-1:0] seq_mem_q;
  logic [SEQ_W-1:0]           seq_q;
  logic [SEQ_W-1:0]           seq_d;
  logic [PTR_W-1:0]           next_ptr;
  logic [PTR_W-1:0]           write_ptr_q;
  logic [PTR_W-1:0]           read_ptr_q;
  logic                       push;
  logic [NUM_ENDPOINTS-1:0]   ended_q;
  logic [NUM_ENDPOINTS-1:0]   ended_2_q;
  logic [NUM_ENDPOINTS-1:0]   ended_recent;

  assign push = push_i && push_ready;

  // A resend entry is stale once its endpoint has ended a block in or after the cycle before the
  // context pipeline read the block for it (S1, two cycles before the push). The walk stops a
  // cycle after the end, so the operation issued in the cycle of the end is stale too. ended_i
  // comes from a register, one cycle after the end. The end has noted a full resend of every
  // stream, so a stale entry is dropped whole.
  assign ended_recent = ended_i | ended_q | ended_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peer_q <= '0;
      seen_q <= '0;
      seen_down_q <= '0;
      stale_q <= '0;
      seq_mem_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      ended_q <= '0;
      ended_2_q <= '0;
    end else begin
      ended_q <= ended_i;
      ended_2_q <= ended_q;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        seen_q[i] <= seen_q[i] || blocked_i[peer_q[i]];
        seen_down_q[i] <= seen_down_q[i] || !up_i[peer_q[i]];
        stale_q[i] <= stale_q[i] || ended_i[peer_q[i]];
      end
      if (push) begin
        peer_q[write_ptr_q] <= push_entry_i.stream[EP_W-1:0];
        seen_q[write_ptr_q] <= blocked_i[push_entry_i.stream[EP_W-1:0]];
        seen_down_q[write_ptr_q] <= !up_i[push_entry_i.stream[EP_W-1:0]];
        stale_q[write_ptr_q] <= ended_recent[push_entry_i.stream[EP_W-1:0]];
        seq_mem_q[write_ptr_q] <= push_entry_i.seq;
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // one sequence per cycle
  assign drop = head.resume && stale_q[read_ptr_q];
  assign dir_req_o = head_valid && head.range && !drop;
  assign dir_resume_o = head.resume;
  assign dir_stream_o = head.stream;
  assign dir_seq_o = seq_q;

  // An entry of a blocked endpoint is held in the directory and does not wait for the register.
  // The pause does not hold an exempt packet, but the order behind a resend still does.
  assign head_peer = head.stream[EP_W-1:0];
  assign exempt_ok = exempt_ok_i[head_peer] && up_i[head_peer];
  // the first sequence of a resend range is the packet at U, which is exempt
  assign first = head.resume && (offset_q == '0);
  assign exempt = head.range ? first || (dir_exempt_i && exempt_ok) : head.exempt;
  assign exempt_hold = !up_i[head_peer] || head.down || seen_down_q[read_ptr_q];
  // The block follows the pair going down one cycle late, so a pair that is down counts as
  // paused here as well. Otherwise a range whose slots are all held would load the register over
  // an entry that waits for the scheduler.
  assign paused = blocked_i[head_peer] || head.blocked || seen_q[read_ptr_q] || exempt_hold;
  assign blocked = head.hold || (exempt ? exempt_hold : paused);

  // During a pause the resend of an RNR sends an exempt slot in flight only when that RNR made
  // it exempt. The others stay in flight for NAKs and expiries.
  assign skip = head.resume && !first && exempt && !head.hold && !exempt_hold && paused
                && dir_in_flight_i && !dir_renew_i;
  // A range waits for room in the register unless every slot it finds is held, because the
  // directory decides each slot from its own flags and the search result must not reach here.
  // A pair that is down holds exempt slots too, and it also counts as paused.
  assign all_held = head.hold || exempt_hold;
  assign release_load = release_valid_i && (!newq_valid_q || newq_ready_i);
  assign room = (!newq_valid_q || newq_ready_i) && !release_valid_i;
  assign advance = head_valid && (drop || (head.range ? all_held : blocked) || room);
  assign load = advance && !drop && !blocked && (!head.range || (dir_hit_i && !skip));
  assign dir_go_o = advance && head.range && !drop;
  assign dir_wait_o = head.hold;
  assign dir_paused_o = paused;
  assign dir_exempt_hold_o = exempt_hold;
  assign dir_exempt_ok_o = exempt_ok;
  assign dir_first_o = first;
  assign hold_o = advance && !head.range && blocked;
  assign hold_slot_o = head.slot;
  assign last = !head.range || drop || (offset_q + 1'b1 == head.count);
  assign pop = advance && last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      newq_valid_q <= 1'b0;
      newq_q <= '0;
    end else begin
      if (advance && head.range) begin
        offset_q <= last ? '0 : offset_q + 1'b1;
      end

      if (release_load) begin
        newq_valid_q  <= 1'b1;
        newq_q.slot   <= release_slot_i;
        newq_q.nflits <= release_nflits_i;
      end else if (load) begin
        newq_valid_q  <= 1'b1;
        newq_q.slot   <= head.range ? dir_slot_i : head.slot;
        newq_q.nflits <= head.range ? dir_nflits_i : head.nflits;
      end else if (newq_ready_i) begin
        newq_valid_q <= 1'b0;
      end
    end
  end

  // The sequence sent to the directory is kept in a register, head sequence plus offset, so the
  // queue read and the add stay out of the directory search. After a pop it takes the next
  // entry, or the one pushed in the same cycle when the queue empties.
  assign next_ptr = read_ptr_q + 1'b1;

  always_comb begin
    seq_d = seq_q;
    if (!head_valid) begin
      seq_d = push_entry_i.seq;
    end else if (pop) begin
      seq_d = (next_ptr == write_ptr_q) ? push_entry_i.seq : seq_mem_q[next_ptr];
    end else if (advance && head.range) begin
      seq_d = seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else begin
      seq_q <= seq_d;
    end
  end

  assign release_take_o = release_load;
  assign resent_valid_o = load && head.resume;
  assign resent_stream_o = head.stream;
  assign newq_valid_o = newq_valid_q;
  assign newq_o = newq_q;

  // checks
  // verilator lint_off SYNCASYNCNET
  `THR_ASSERT_HANDSHAKE(newq_handshake, newq_valid_o, newq_ready_i, newq_o)
  `THR_ASSERT(no_overflow, push_i |-> push_ready)
  `THR_ASSERT(range_not_empty, push_i && push_entry_i.range |-> push_entry_i.count != '0)
  `THR_ASSERT(seen_in_step, head_valid |-> peer_q[read_ptr_q] == head.stream[EP_W-1:0])
  `THR_ASSERT(one_load, !(release_load && load))
  `THR_ASSERT(seq_in_step, head_valid |-> seq_q == SEQ_W'(head.seq + offset_q))
  // verilator lint_on SYNCASYNCNET

endmodule
