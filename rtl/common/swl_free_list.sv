// Free list of Depth identifiers as a bitmap. Two releases per cycle are
// taken, and up to three identifiers wait in a short queue at the output; all
// are free after reset, so no initialization pass is needed.
module swl_free_list #(
    parameter int unsigned Depth = 512,
    localparam int unsigned IdW = $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    output logic alloc_valid_o,
    input logic alloc_ready_i,
    output logic [IdW-1:0] alloc_id_o,
    input logic [1:0] release_valid_i,
    input logic [1:0][IdW-1:0] release_id_i,
    output logic [CountW-1:0] free_count_o
);

  `include "swl_assert.svh"

  // The bitmap is searched and cleared by the queue level alone, so the
  // consumer's ready reaches the queue and not the bitmap
  localparam int unsigned HeldDepth = 3;
  localparam int unsigned HeldCountW = $clog2(HeldDepth + 1);

  logic [Depth-1:0] free_q;
  logic [Depth-1:0] free_d;
  logic [HeldDepth-1:0][IdW-1:0] held_q;
  logic [HeldDepth-1:0][IdW-1:0] held_d;
  logic [HeldCountW-1:0] held_count_q;
  logic [HeldCountW-1:0] held_kept;
  logic [CountW-1:0] count_q;
  logic load;
  logic found;
  logic [IdW-1:0] first_free;
  logic take;

  // Lowest free identifier, found in groups of 16 so that the search is two
  // short priority encoders instead of one ripple chain over Depth bits. Below
  // 32 entries (proof harnesses) we split the bitmap into two halves instead.
  localparam int unsigned GroupW = (Depth >= 32) ? 16 : Depth / 2;
  localparam int unsigned Groups = Depth / GroupW;
  localparam int unsigned GroupIdxW = $clog2(Groups);
  localparam int unsigned BitIdxW = $clog2(GroupW);

  logic [Groups-1:0] group_any;
  logic [GroupIdxW-1:0] group_sel;
  logic [GroupW-1:0] group_bits;
  logic [BitIdxW-1:0] bit_sel;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_any[g] = |free_q[g*GroupW+:GroupW];
    end

    group_sel = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_any[g]) begin
        group_sel = GroupIdxW'(g);
      end
    end

    group_bits = free_q[group_sel*GroupW+:GroupW];
    bit_sel = '0;
    for (int i = GroupW - 1; i >= 0; i--) begin
      if (group_bits[i]) begin
        bit_sel = BitIdxW'(i);
      end
    end
  end

  assign found = |group_any;
  assign first_free = {group_sel, bit_sel};

  assign take = (held_count_q != '0) && alloc_ready_i;
  assign load = (held_count_q < HeldCountW'(HeldDepth)) && found;

  always_comb begin
    free_d = free_q;
    if (load) begin
      free_d[first_free] = 1'b0;
    end
    for (int p = 0; p < 2; p++) begin
      if (release_valid_i[p]) begin
        free_d[release_id_i[p]] = 1'b1;
      end
    end
  end

  // Output queue, head in entry 0
  always_comb begin
    held_d = held_q;
    held_kept = held_count_q;
    if (take) begin
      for (int unsigned i = 0; i + 1 < HeldDepth; i++) begin
        held_d[i] = held_q[i+1];
      end
      held_kept = held_count_q - HeldCountW'(1);
    end
    if (load) begin
      held_d[held_kept] = first_free;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      held_q <= '0;
      held_count_q <= '0;
      count_q <= CountW'(Depth);
    end else begin
      free_q <= free_d;
      held_q <= held_d;
      held_count_q <= held_kept + HeldCountW'(load);
      count_q <= count_q - CountW'(take) + CountW'(release_valid_i[0]) + CountW'(release_valid_i[1]);
    end
  end

  assign alloc_valid_o = (held_count_q != '0);
  assign alloc_id_o = held_q[0];
  assign free_count_o = count_q;

  `SWL_ASSERT(ReleaseNotFree0, release_valid_i[0] |-> !free_q[release_id_i[0]])
  `SWL_ASSERT(ReleaseNotFree1, release_valid_i[1] |-> !free_q[release_id_i[1]])
  for (genvar i = 0; i < HeldDepth; i++) begin : gen_held_check
    `SWL_ASSERT(
        ReleaseNotHeld0,
        release_valid_i[0] && held_count_q > HeldCountW'(i) |-> release_id_i[0] != held_q[i])
    `SWL_ASSERT(
        ReleaseNotHeld1,
        release_valid_i[1] && held_count_q > HeldCountW'(i) |-> release_id_i[1] != held_q[i])
  end
  `SWL_ASSERT(ReleasesDiffer, &release_valid_i |-> release_id_i[0] != release_id_i[1])
  `SWL_ASSERT(CountInRange, count_q <= CountW'(Depth))

  localparam bit DepthValid = (Depth >= 4) && ((GroupW & (GroupW - 1)) == 0) &&
      (Depth % GroupW == 0) && (Groups >= 2);

  if (!DepthValid) begin : gen_depth_check
    $error("swl_free_list: Depth must be 4, 8, 16, or a multiple of 16 from 32");
  end

endmodule
