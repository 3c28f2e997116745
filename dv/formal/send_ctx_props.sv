module send_ctx_props
  import thr_pkg::*;
  import thr_send_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input thr_cfg_t          cfg_i,
    input logic [TIME_W-1:0] now_i,
    input logic              rebuild_i,

    // operation and its word, free within the pipeline's rules
    input thr_ctx_req_t  op_i,
    input thr_send_ctx_t ram_ctx_i,
    input logic          fwd_i,
    input thr_send_ctx_t fwd_ctx_i,
    input logic          piped_i,
    input logic          seen_i,
    input logic          fwd_seen_i,
    input logic          unc_i,

    // endpoint state
    input logic              blocked_i,
    input logic              quiet_i,
    input logic              down_i,
    input logic              exempt_ok_i,
    input logic [TICK_W-1:0] release_tick_i,
    input logic              wait_i
);

  localparam logic [SEQ_W-1:0] Window = SEQ_W'(WINDOW);
  localparam logic [SEQ_W-1:0] HalfSpace = SEQ_W'(1 << (SEQ_W - 1));

  thr_ctx_result_t result;

  thr_send_ctx_update u_update (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .now_i         (now_i),
      .rebuild_i     (rebuild_i),
      .op_i          (op_i),
      .ram_ctx_i     (ram_ctx_i),
      .fwd_i         (fwd_i),
      .fwd_ctx_i     (fwd_ctx_i),
      .piped_i       (piped_i),
      .seen_i        (seen_i),
      .fwd_seen_i    (fwd_seen_i),
      .unc_i         (unc_i),
      .blocked_i     (blocked_i),
      .quiet_i       (quiet_i),
      .down_i        (down_i),
      .exempt_ok_i   (exempt_ok_i),
      .release_tick_i(release_tick_i),
      .wait_i        (wait_i),
      .result_o      (result)
  );

  // start in reset
  logic started = 1'b0;
  always_ff @(posedge clk_i) started <= 1'b1;
  always_comb if (!started) assume (!rst_ni);

  // the word in use and the generation the update inserts with
  thr_send_ctx_t    ctx;
  logic             clean;
  logic             gen;
  logic [SEQ_W-1:0] outstanding;
  logic [SEQ_W-1:0] new_outstanding;

  assign ctx = fwd_i ? fwd_ctx_i : ram_ctx_i;
  assign gen = u_update.gen;
  assign outstanding = ctx.next - ctx.unacked;
  assign new_outstanding = result.ctx.next - result.ctx.unacked;

  // A forwarded word was written by an op ahead, so only a word straight from the RAM can be
  // damaged. Every word written satisfies what the checks below assert of the result.
  assign clean = !unc_i || piped_i;

  always_comb begin
    assume (!fwd_i || piped_i);
    if (clean) begin
      // N - U is at most the window plus the parked slots, far below half the sequence space
      assume (outstanding < HalfSpace - 1'b1);
      assume (!ctx.failed || (outstanding == '0));
      assume (!((outstanding != '0) || ctx.skip_wait) || ctx.on_wheel);
    end
  end

  // sequences of a released or resent range, from its first one up to the one after its last
  logic [SEQ_W-1:0] range_start;
  logic [SEQ_W-1:0] range_end;

  assign range_start = result.admit_entry.seq - result.ctx.unacked;
  assign range_end = result.admit_entry.seq + result.admit_entry.count - result.ctx.unacked;

  always_comb begin
    if (rst_ni && started) begin
`ifdef CHECK_WINDOW
      // a close is admitted only below U + 32, and it keeps U
      if (result.close_wr.valid && result.close_wr.admit) begin
        assert (result.close_wr.seq - ctx.unacked < Window);
        assert (result.ctx.unacked == ctx.unacked);
        assert (result.admit && !result.admit_entry.range);
        assert (result.admit_entry.seq == result.close_wr.seq);
      end
      if (result.admit && !result.admit_entry.range) begin
        assert (result.close_wr.valid && result.close_wr.admit);
      end

      // A range ends at most at the new U + 32 and at N. Sequences of it that lie before the
      // new U have been freed by the same acknowledgment.
      if (result.admit && result.admit_entry.range) begin
        assert (result.admit_entry.count != '0);
        assert (range_end <= Window);
        assert (range_end <= new_outstanding);
        assert (range_start < Window || range_start >= HalfSpace);
      end

      // an expiry resends only the packet at U
      if (result.match.valid && (result.match.action == MATCH_RETX)
          && (op_i.op != OP_ACK)) begin
        assert (result.match.base == ctx.unacked);
        assert (result.match.mask == MATCH_W'(1));
        assert (!result.match.all && !result.match.below);
      end

      // every word written keeps N - U within half the space, U only moves up to N
      if (result.write) begin
        assert (new_outstanding < HalfSpace);
        if (clean && !result.ecc_fail && (op_i.op != OP_RESTART)) begin
          assert (result.ctx.unacked - ctx.unacked <= outstanding);
        end
      end
`endif

`ifdef CHECK_WHEEL
      // a stream with packets outstanding or a SKIP awaited is on the wheel by its word
      if (result.write) begin
        assert (!((new_outstanding != '0) || result.ctx.skip_wait) || result.ctx.on_wheel);
        assert (!result.ctx.failed || (new_outstanding == '0));
      end

      // An insertion is made only for a stream off the wheel: its word says so, the wheel has
      // just handed it over for its check, or a flush has dropped it since its last insertion.
      if (result.ins) begin
        assert (result.write && result.ctx.on_wheel && (result.ctx.gen == gen));
        if (clean) begin
          assert (!ctx.on_wheel || (op_i.op == OP_CHECK) || (ctx.gen != gen));
        end else begin
          assert (op_i.op == OP_CHECK);
        end
      end

      // a stream leaves the wheel only at its own check
      if (result.write && clean && ctx.on_wheel && !result.ctx.on_wheel) begin
        assert (op_i.op == OP_CHECK);
        assert (!result.ins);
      end
`endif

`ifdef CHECK_REACH
      // the cases the proofs must reach, with a clean word
      if (clean) begin
        cover (result.close_wr.admit && (result.close_wr.seq - ctx.unacked == Window - 1'b1));
        cover (result.close_wr.valid && !result.close_wr.admit && !result.close_wr.drop);
        cover (result.admit && result.admit_entry.range && (op_i.ack.kind == ACK_CUM)
               && (range_end == Window));
        cover (result.admit && result.admit_entry.range && (op_i.ack.kind == ACK_SKIP));
        cover (result.admit && result.admit_entry.resume && (result.admit_entry.count == Window));
        cover (result.ins && (op_i.op == OP_CLOSE));
        cover (result.ins && (op_i.op == OP_REARM));
        cover (result.write && ctx.on_wheel && !result.ctx.on_wheel);
      end
`endif
    end
  end

endmodule
