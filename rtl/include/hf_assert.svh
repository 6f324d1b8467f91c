// ----------------------------------------------------------------------------
// hf_assert.svh : concurrent assertion and cover macros
// ----------------------------------------------------------------------------

`ifndef HF_ASSERT_SVH
`define HF_ASSERT_SVH

// Checks are left out of synthesis and of the formal builds that define
// HF_NO_SVA, where each proved property is restated in one-expression form.
`ifndef SYNTHESIS
`ifndef HF_NO_SVA

`define HF_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");

`define HF_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s has unknown bits", `"name`");

`define HF_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`endif
`endif

`ifndef HF_ASSERT
`define HF_ASSERT(name, prop)
`define HF_ASSERT_KNOWN(name, sig)
`define HF_COVER(name, prop)
`endif

`endif
