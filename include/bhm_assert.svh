`ifndef BHM_ASSERT_SVH
`define BHM_ASSERT_SVH

// elaboration-time parameter checks, kept in synthesis
`define BHM_ASSERT_INIT(name, cond) \
  if (!(cond)) begin : g_assert_``name \
    $fatal(1, "parameter check %s failed", `"name`"); \
  end

`ifndef SYNTHESIS

`define BHM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

`define BHM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"name`");

`define BHM_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else

`define BHM_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define BHM_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define BHM_COVER(name, prop, clk = clk_i, rst_n = rst_ni)

`endif

`endif
