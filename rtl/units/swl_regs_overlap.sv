// Overlap of two spans of 2^log2 units that start at their bases. Ends and
// compares are built from prefix ANDs, because synthesis makes carry chains
// of adders and comparators, and one as wide as a table base takes most of
// a cycle.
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
  // The add is an incrementer from the size's bit up, built with a prefix AND
  // instead of a carry chain, which is too slow at the width of a table base.
  function automatic limit_t span_end(logic [BaseW-1:0] base, logic [Log2W-1:0] log2);
    logic [BaseW-1:0] below;
    logic [BaseW-1:0] ones;
    limit_t sum;
    for (int unsigned i = 0; i < BaseW; i++) begin
      below[i] = (i < 32'(log2));
    end

    // ones[i]: bits 0 to i of the base, with the bits below the size set, are all ones
    ones = base | below;
    for (int unsigned d = 1; d < BaseW; d = d * 2) begin
      ones = ones & ((ones << d) | ((BaseW)'(1) << d) - 1'b1);
    end

    sum[0] = base[0] ^ !below[0];
    for (int unsigned i = 1; i < BaseW; i++) begin
      sum[i] = base[i] ^ (!below[i] && ones[i-1]);
    end
    sum[BaseW] = ones[BaseW-1];
    return sum;
  endfunction

  // a below b: at the highest bit where they differ, a has the zero. The
  // bits above it agree, which a suffix AND finds, again without a chain.
  function automatic logic less(limit_t a, limit_t b);
    limit_t agree;
    limit_t above;
    agree = ~(a ^ b);

    // above[i]: a and b agree on every bit above i
    above = (agree >> 1) | {1'b1, {BaseW{1'b0}}};
    for (int unsigned d = 1; d <= BaseW; d = d * 2) begin
      above = above & ((above >> d) | ~({(BaseW + 1) {1'b1}} >> d));
    end
    return |(~a & b & above);
  endfunction

  limit_t a_end;
  limit_t b_end;

  assign a_end = span_end(a_base_i, a_log2_i);
  assign b_end = span_end(b_base_i, b_log2_i);
  assign overlap_o = less(limit_t'(a_base_i), b_end) && less(limit_t'(b_base_i), a_end);

  `SWL_ASSERT(OwnBaseCovered, (a_base_i == b_base_i) |-> overlap_o)

endmodule
