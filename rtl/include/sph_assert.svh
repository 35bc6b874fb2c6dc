// Assertion macros; compiled out for synthesis. They stay off while the reset
// is asserted or unknown, so a four-state start does not fire them.
`ifndef SPH_ASSERT_SVH
`define SPH_ASSERT_SVH

`ifndef SYNTHESIS
`define SPH_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (rst_n !== 1'b1) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define SPH_ASSUME(name, prop, clk, rst_n) \
  name : assume property (@(posedge clk) disable iff (rst_n !== 1'b1) (prop)) \
    else $error("%m: assumption %s failed", `"name`");

`define SPH_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (rst_n !== 1'b1) (prop));

// Valid stays up and the payload holds until accepted
`define SPH_ASSERT_STABLE(name, valid, ready, payload, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (rst_n !== 1'b1) \
    (valid && !ready) |=> (valid && $stable(payload))) \
    else $error("%m: handshake %s dropped or changed before ready", `"name`");

`define SPH_ASSERT_ONEHOT0(name, vec, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (rst_n !== 1'b1) $onehot0(vec)) \
    else $error("%m: %s has more than one bit set", `"name`");

`define SPH_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (rst_n !== 1'b1) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");
`else
`define SPH_ASSERT(name, prop, clk, rst_n)
`define SPH_ASSUME(name, prop, clk, rst_n)
`define SPH_COVER(name, prop, clk, rst_n)
`define SPH_ASSERT_STABLE(name, valid, ready, payload, clk, rst_n)
`define SPH_ASSERT_ONEHOT0(name, vec, clk, rst_n)
`define SPH_ASSERT_KNOWN(name, sig, clk, rst_n)
`endif

`endif
