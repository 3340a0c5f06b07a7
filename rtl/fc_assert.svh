`ifndef FC_ASSERT_SVH
`define FC_ASSERT_SVH

// concurrent checks on clk_i, disabled in reset and in synthesis
`ifndef SYNTHESIS
`define FC_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define FC_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define FC_ASSERT_INIT(name, expr) \
  initial begin : name \
    assert (expr) else $fatal(1, "%m: %s", `"name`"); \
  end
`else
`define FC_ASSERT(name, prop)
`define FC_COVER(name, prop)
`define FC_ASSERT_INIT(name, expr)
`endif

// valid is held and payload is stable until ready
`define FC_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  `FC_ASSERT(name``_held, (valid) && !(ready) |=> (valid)) \
  `FC_ASSERT(name``_stable, (valid) && !(ready) |=> $stable(payload))

`define FC_ASSERT_KNOWN(name, sig) \
  `FC_ASSERT(name``_known, !$isunknown(sig))

`endif
