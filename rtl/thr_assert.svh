`ifndef THR_ASSERT_SVH
`define THR_ASSERT_SVH

// concurrent checks, off in synthesis
`ifndef SYNTHESIS
`define THR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define THR_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define THR_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (prop));

// Edges since reset release, saturating at 3. A check that looks back depth cycles waits
// for depth edges, because $past returns values from before the reset, and a reset shorter
// than a cycle is seen by no edge.
`define THR_RESET_AGE(age, clk, rst_n) \
  logic [1:0] age; \
  always_ff @(posedge clk or negedge rst_n) begin \
    if (!rst_n) age <= '0; \
    else if (age != 2'd3) age <= age + 2'd1; \
  end

// prop looks back at most depth cycles with $past or $stable, and has no |=> or ##
`define THR_ASSERT_PAST(name, depth, prop, clk = clk_i, rst_n = rst_ni) \
  `THR_RESET_AGE(name``_age_q, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!rst_n) \
    name``_age_q >= 2'(depth) |-> (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define THR_ASSUME_PAST(name, depth, prop, clk = clk_i, rst_n = rst_ni) \
  `THR_RESET_AGE(name``_age_q, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!rst_n) \
    name``_age_q >= 2'(depth) |-> (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define THR_COVER_PAST(name, depth, prop, clk = clk_i, rst_n = rst_ni) \
  `THR_RESET_AGE(name``_age_q, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!rst_n) \
    name``_age_q >= 2'(depth) && (prop));

// valid held and payload stable until accepted
`define THR_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni) \
  `THR_RESET_AGE(name``_age_q, clk, rst_n) \
  name``_hold: assert property (@(posedge clk) disable iff (!rst_n) \
    name``_age_q != '0 && $past((valid) && !(ready)) |-> (valid)) \
    else $error("%m: valid dropped before ready (%s)", `"name`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!rst_n) \
    name``_age_q != '0 && $past((valid) && !(ready)) |-> $stable(data)) \
    else $error("%m: payload changed before ready (%s)", `"name`");

`define THR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"name`");
`else
`define THR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define THR_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define THR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define THR_RESET_AGE(age, clk, rst_n)
`define THR_ASSERT_PAST(name, depth, prop, clk = clk_i, rst_n = rst_ni)
`define THR_ASSUME_PAST(name, depth, prop, clk = clk_i, rst_n = rst_ni)
`define THR_COVER_PAST(name, depth, prop, clk = clk_i, rst_n = rst_ni)
`define THR_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni)
`define THR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
