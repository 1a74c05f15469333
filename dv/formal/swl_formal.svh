// Properties proved by the formal tool and checked in simulation
`ifndef SWL_FORMAL_SVH
`define SWL_FORMAL_SVH

`include "swl_assert.svh"

// The proof flow reads the sources with SYNTHESIS defined, which empties the
// SWL_ASSERT macros, and it takes only a clocked assertion of one expression.
// Under FORMAL we emit exactly that, and in simulation the same expression
// goes through SWL_ASSERT.
//
// SWL_ASSUME states what a block needs from its neighbours. It is assumed only
// in the proof of that block (AssumeInputs set by the module from its own
// define). Where the block sits inside another unit under proof, or in
// simulation, it is asserted, so the real neighbours are held to it.
`ifdef FORMAL

`define SWL_PROVE(__name, __prop) \
  __name: assert property (@(posedge clk_i) disable iff (!rst_ni) (__prop));

`define SWL_ASSUME(__name, __prop) \
  if (AssumeInputs) begin : gen_``__name \
    __name: assume property (@(posedge clk_i) disable iff (!rst_ni) (__prop)); \
  end else begin : gen_``__name \
    __name: assert property (@(posedge clk_i) disable iff (!rst_ni) (__prop)); \
  end

`else

`define SWL_PROVE(__name, __prop) `SWL_ASSERT(__name, __prop)

`define SWL_ASSUME(__name, __prop) `SWL_ASSERT(__name, __prop)

`endif

`endif
