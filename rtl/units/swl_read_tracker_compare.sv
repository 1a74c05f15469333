// Entry compare for one 24-byte window of a bucket half, registered
module swl_read_tracker_compare
  import swl_lpm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic [V6EntryBytes*8-1:0] window_i,
    input family_e family_i,
    input tenant_t tenant_i,
    input len_t length_i,
    input key_t masked_key_i,
    output logic [1:0] match_o,
    output nexthop_t [1:0] nexthop_o
);

  `include "swl_assert.svh"

  localparam int unsigned Positions = (V6EntryBytes / V4EntryBytes);
  localparam int unsigned V4KeyW = 32;

  // Reserved entry fields are not compared
  /* verilator lint_off UNUSEDSIGNAL */
  v4_entry_t [Positions-1:0] v4_entry;
  v6_entry_t v6_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Positions-1:0] match_d;
  nexthop_t [Positions-1:0] nexthop_d;
  logic [Positions-1:0] match_q;
  nexthop_t [Positions-1:0] nexthop_q;

  assign v4_entry = window_i;
  assign v6_entry = window_i;

  // Raw match, valid bits applied later
  always_comb begin
    for (int p = 0; p < Positions; p++) begin
      if (family_i == FamilyV4) begin
        match_d[p] = (v4_entry[p].tenant == tenant_i) &&
                     (v4_entry[p].length == length_i) &&
                     (v4_entry[p].prefix == masked_key_i[KeyW-1-:V4KeyW]);
        nexthop_d[p] = v4_entry[p].nexthop;
      end else begin
        match_d[p] = (p == 0) &&
                     (v6_entry.tenant == tenant_i) &&
                     (v6_entry.length == length_i) &&
                     (v6_entry.prefix == masked_key_i);
        nexthop_d[p] = v6_entry.nexthop;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      match_q   <= match_d;
      nexthop_q <= nexthop_d;
    end
  end

  assign match_o   = match_q;
  assign nexthop_o = nexthop_q;

  `SWL_ASSERT_KNOWN(KeyKnown, valid_i ? {family_i, tenant_i, length_i, masked_key_i} : '0)
  `SWL_ASSERT(V6OnePosition, valid_i && (family_i == FamilyV6) |=> !match_o[1])

endmodule
