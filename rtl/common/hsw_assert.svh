// Assertion macros, clocked on clk_i and disabled in reset
`ifndef HSW_ASSERT_SVH
`define HSW_ASSERT_SVH

`ifndef SYNTHESIS
`define HSW_ASSERT(name_, prop_) \
  name_: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop_)) \
    else $error("%m: assertion %s failed", `"name_`");

`define HSW_ASSERT_KNOWN(name_, sig_) \
  name_: assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig_))) \
    else $error("%m: %s is unknown", `"name_`");

// valid stays up with stable payload until ready
`define HSW_ASSERT_HANDSHAKE(name_, valid_, ready_, data_) \
  name_: assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid_) && !(ready_) |=> (valid_) && $stable(data_))) \
    else $error("%m: handshake %s dropped or changed", `"name_`");

`define HSW_COVER(name_, prop_) \
  name_: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop_));
`else
`define HSW_ASSERT(name_, prop_)
`define HSW_ASSERT_KNOWN(name_, sig_)
`define HSW_ASSERT_HANDSHAKE(name_, valid_, ready_, data_)
`define HSW_COVER(name_, prop_)
`endif

`endif
