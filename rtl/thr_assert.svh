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

// valid held and payload stable until accepted
`define THR_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready) |=> (valid))) \
    else $error("%m: valid dropped before ready (%s)", `"name`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!rst_n) \
    ((valid) && !(ready) |=> $stable(data))) \
    else $error("%m: payload changed before ready (%s)", `"name`");

`define THR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"name`");
`else
`define THR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define THR_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define THR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define THR_ASSERT_HANDSHAKE(name, valid, ready, data, clk = clk_i, rst_n = rst_ni)
`define THR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
