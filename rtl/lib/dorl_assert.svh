`ifndef DORL_ASSERT_SVH
`define DORL_ASSERT_SVH

// assertions are compiled only where DORL_ASSERT_ON is defined (simulation)
`ifdef DORL_ASSERT_ON
`define DORL_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("assertion %m failed");
`define DORL_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("assertion %m failed");
`define DORL_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define DORL_ASSERT(name, prop)
`define DORL_ASSERT_KNOWN(name, sig)
`define DORL_COVER(name, prop)
`endif

`endif
