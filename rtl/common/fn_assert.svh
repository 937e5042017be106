// Assertion macros shared by every module
`ifndef FN_ASSERT_SVH
`define FN_ASSERT_SVH

// Assertions are on in simulation and formal and off in synthesis.
`ifndef SYNTHESIS
`define FN_ASSERTIONS_ON
`endif

`ifdef FN_ASSERTIONS_ON

// Concurrent property, disabled while reset is asserted
`define FN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %m failed");

// Value must be known whenever the qualifier is set
`define FN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("assertion %m failed: %s unknown", `"sig`");

// Valid must hold, and payload stay stable, until ready
`define FN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni) \
  name``_hold: assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> (valid)) else $error("assertion %m failed: valid dropped"); \
  name``_stable: assert property (@(posedge clk) disable iff (!(rst_n)) \
    (valid) && !(ready) |=> $stable(payload)) else $error("assertion %m failed: payload changed");

// At most one bit set
`define FN_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else $error("assertion %m failed: %s not one-hot", `"sig`");

// Immediate check for use inside procedural code and formal
`define FN_ASSERT_I(name, expr) \
  name: assert (expr) else $error("assertion %m failed");

// Cover point
`define FN_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Register chain that carries a check qualifier beside a pipeline, for checks only
`define FN_CHECK_PIPE(name, depth, sig, clk = clk_i, rst_n = rst_ni) \
  logic [(depth)-1:0] name; \
  always_ff @(posedge clk or negedge rst_n) begin \
    if (!(rst_n)) name <= '0; \
    else name <= (depth)'({name, (sig)}); \
  end

`else

`define FN_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define FN_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define FN_ASSERT_HANDSHAKE(name, valid, ready, payload, clk = clk_i, rst_n = rst_ni)
`define FN_ASSERT_ONEHOT0(name, sig, clk = clk_i, rst_n = rst_ni)
`define FN_ASSERT_I(name, expr)
`define FN_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define FN_CHECK_PIPE(name, depth, sig, clk = clk_i, rst_n = rst_ni)

`endif

`endif
