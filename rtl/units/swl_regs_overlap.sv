// Overlap of two spans of 2^log2 units that start at their bases. The span
// ends are registered before the compare, so the result is that of the
// inputs one cycle earlier.
module swl_regs_overlap #(
    parameter int unsigned BaseW = 12,
    parameter int unsigned Log2W = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [BaseW-1:0] a_base_i,
    input logic [Log2W-1:0] a_log2_i,
    input logic [BaseW-1:0] b_base_i,
    input logic [Log2W-1:0] b_log2_i,
    output logic overlap_o
);

  `include "swl_assert.svh"

  typedef logic [BaseW:0] limit_t;

  // A span of 2^BaseW units or more already reaches past every base, so we
  // clamp its size there and one bit above the base is enough for the end.
  function automatic limit_t span_end(logic [BaseW-1:0] base, logic [Log2W-1:0] log2);
    limit_t size;
    size = (32'(log2) < BaseW) ? limit_t'(1) << log2 : limit_t'(1) << BaseW;
    return limit_t'(base) + size;
  endfunction

  // Span ends

  limit_t a_base_q;
  limit_t a_end_q;
  limit_t b_base_q;
  limit_t b_end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_base_q <= '0;
      a_end_q  <= '0;
      b_base_q <= '0;
      b_end_q  <= '0;
    end else begin
      a_base_q <= limit_t'(a_base_i);
      a_end_q  <= span_end(a_base_i, a_log2_i);
      b_base_q <= limit_t'(b_base_i);
      b_end_q  <= span_end(b_base_i, b_log2_i);
    end
  end

  // Compare

  assign overlap_o = (a_base_q < b_end_q) && (b_base_q < a_end_q);

  `SWL_ASSERT(OwnBaseCovered, $past(rst_ni) && $past(a_base_i == b_base_i) |-> overlap_o)

endmodule
