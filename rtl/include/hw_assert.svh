// =============================================================================
// hw_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef HW_ASSERT_SVH
`define HW_ASSERT_SVH

`ifndef SYNTHESIS

// Property holds on every clock edge outside reset
`define HW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("assertion %s failed", `"name`");

// Condition never holds outside reset
`define HW_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !(cond)) \
    else $error("assertion %s failed", `"name`");

// Signal carries no X or Z outside reset
`define HW_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("assertion %s failed", `"name`");

// A valid that is not taken stays up with stable payload, unless dropped in its cycle
`define HW_ASSERT_HANDSHAKE(name, valid, ready, payload, drop = 1'b0, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) \
    (valid && !ready && !(drop)) |=> (valid && $stable(payload))) \
    else $error("assertion %s failed", `"name`");

// At most one bit set
`define HW_ASSERT_ONEHOT0(name, vec, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) $onehot0(vec)) \
    else $error("assertion %s failed", `"name`");

`define HW_COVER(name, cond, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!rst_n) (cond));

`else

`define HW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define HW_ASSERT_NEVER(name, cond, clk = clk_i, rst_n = rst_ni)
`define HW_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define HW_ASSERT_HANDSHAKE(name, valid, ready, payload, drop = 1'b0, clk = clk_i, rst_n = rst_ni)
`define HW_ASSERT_ONEHOT0(name, vec, clk = clk_i, rst_n = rst_ni)
`define HW_COVER(name, cond, clk = clk_i, rst_n = rst_ni)

`endif

`endif
