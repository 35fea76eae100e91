// Assertion macros
`ifndef TSK_ASSERT_SVH
`define TSK_ASSERT_SVH

// A check of parameters in a generate if, so that lint, synthesis and every simulator evaluate
// it at elaboration. Verilator reports the $fatal as the warning USERFATAL, which -Wno-fatal lets
// through, so every Verilator build with -Wno-fatal also needs -Werror-USERFATAL.
`define TSK_ASSERT_ELAB(name, cond) \
  if (!(cond)) begin : name \
    $fatal(1, "[%m] elaboration check %s failed", `"name`"); \
  end

`ifndef SYNTHESIS
`define TSK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("[%m] assertion %s failed", `"name`");

`define TSK_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(prop)) \
    else $error("[%m] assertion %s failed", `"name`");

`define TSK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("[%m] %s is unknown", `"sig`");

`define TSK_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// A check of combinational logic, skipped while an input is unknown
`define TSK_ASSERT_COMB(name, cond) \
  always_comb begin : name \
    if (!$isunknown(cond)) assert (cond) else $error("[%m] assertion %s failed", `"name`"); \
  end
`else
`define TSK_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define TSK_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define TSK_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define TSK_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define TSK_ASSERT_COMB(name, cond)
`endif

`endif
