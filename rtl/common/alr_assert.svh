// Assertion macros used by every module
`ifndef ALR_ASSERT_SVH
`define ALR_ASSERT_SVH

`ifndef SYNTHESIS
`define ALR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define ALR_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!rst_n) (prop));

`define ALR_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));

`define ALR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  `ALR_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Valid must hold with stable payload until ready. Pass the soft reset as clear:
// an offer may change or go in the cycle of the clear, and one standing in that
// cycle need not be there after it. The clear sits in the property and not in
// disable iff, because disable iff reads the current value and an event
// simulator would then check the edge after the clear.
`define ALR_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni, clear = 1'b0) \
  name``_hold : assert property (@(posedge clk) disable iff (!(rst_n)) \
      (valid) && !(ready) && !(clear) |=> (valid) || (clear)) \
    else $error("%m: %s_hold", `"name`"); \
  name``_stable : assert property (@(posedge clk) disable iff (!(rst_n)) \
      (valid) && !(ready) && !(clear) |=> (clear) || $stable(payload)) \
    else $error("%m: %s_stable", `"name`");

`define ALR_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  `ALR_ASSERT(name, $onehot0(sig), clk, rst_n)
`else
`define ALR_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define ALR_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define ALR_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define ALR_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define ALR_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni, clear = 1'b0)
`define ALR_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`endif

`endif
