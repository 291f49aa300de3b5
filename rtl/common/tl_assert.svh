// Assertion macros shared by every module
//
// Formal harnesses define FORMAL and write each proof property with TL_ASSERT_IMM or
// TL_ASSUME_IMM inside an always_ff block, because the proof flow reads only immediate
// assertions; the concurrent forms below are then empty.

`ifndef TL_ASSERT_SVH
`define TL_ASSERT_SVH

`ifdef SYNTHESIS
`define TL_NO_CONCURRENT_ASSERT
`elsif TL_NO_ASSERT
`define TL_NO_CONCURRENT_ASSERT
`elsif FORMAL
`define TL_NO_CONCURRENT_ASSERT
`endif

`ifdef TL_NO_CONCURRENT_ASSERT

`define TL_ASSERT_CLK(NAME, PROP, CLK, RST_N)
`define TL_ASSERT(NAME, PROP)
`define TL_ASSUME(NAME, PROP)
`define TL_COVER(NAME, PROP)
`define TL_ASSERT_KNOWN(NAME, SIG)
`define TL_ASSERT_INIT(NAME, COND)

`else

`define TL_ASSERT_CLK(NAME, PROP, CLK, RST_N) \
  NAME: assert property (@(posedge CLK) disable iff (!(RST_N)) (PROP)) \
    else $error(`"%m: assertion NAME failed`");

`define TL_ASSERT(NAME, PROP) \
  `TL_ASSERT_CLK(NAME, PROP, clk_i, rst_ni)

`define TL_ASSUME(NAME, PROP) \
  NAME: assume property (@(posedge clk_i) disable iff (!rst_ni) (PROP)) \
    else $error(`"%m: assumption NAME failed`");

`define TL_COVER(NAME, PROP) \
  NAME: cover property (@(posedge clk_i) disable iff (!rst_ni) (PROP));

`define TL_ASSERT_KNOWN(NAME, SIG) \
  `TL_ASSERT_CLK(NAME, !$isunknown(SIG), clk_i, rst_ni)

`define TL_ASSERT_INIT(NAME, COND) \
  initial begin : NAME \
    if (!(COND)) begin \
      $fatal(1, `"%m: parameter check NAME failed`"); \
    end \
  end

`endif

// Immediate forms, also kept for the proof flow
`ifdef FORMAL
`define TL_ASSERT_IMM(NAME, EXPR) NAME: assert (EXPR);
`define TL_ASSUME_IMM(NAME, EXPR) NAME: assume (EXPR);
`elsif SYNTHESIS
`define TL_ASSERT_IMM(NAME, EXPR)
`define TL_ASSUME_IMM(NAME, EXPR)
`elsif TL_NO_ASSERT
`define TL_ASSERT_IMM(NAME, EXPR)
`define TL_ASSUME_IMM(NAME, EXPR)
`else
`define TL_ASSERT_IMM(NAME, EXPR) \
  NAME: assert (EXPR) else $error(`"%m: assertion NAME failed`");
`define TL_ASSUME_IMM(NAME, EXPR) \
  NAME: assume (EXPR) else $error(`"%m: assumption NAME failed`");
`endif

`endif  // TL_ASSERT_SVH
