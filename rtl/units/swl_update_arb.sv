// Round-robin arbiter over the update contexts. From two groups of eight up
// we arbitrate in two levels, which keeps every carry chain short where a
// flat 32-way arbiter does not. Fewer requesters take one flat arbiter.
module swl_update_arb #(
    parameter  int unsigned N      = 32,
    parameter  int unsigned GroupW = 8,
    localparam int unsigned IdxW   = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [N-1:0] req_i,
    input logic advance_i,
    output logic gnt_valid_o,
    output logic [N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o
);

  `include "swl_assert.svh"

  if (N < 2 * GroupW) begin : gen_flat
    swl_rr_arb #(
        .N(N)
    ) u_flat (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(req_i),
        .advance_i(advance_i),
        .gnt_valid_o(gnt_valid_o),
        .gnt_o(gnt_o),
        .gnt_idx_o(gnt_idx_o)
    );
  end else begin : gen_levels
    localparam int unsigned Groups = N / GroupW;
    localparam int unsigned MemberW = $clog2(GroupW);
    localparam int unsigned GroupIdxW = $clog2(Groups);

    logic [Groups-1:0] group_req;
    logic [Groups-1:0] group_gnt;
    logic [GroupIdxW-1:0] group_idx;
    logic [Groups-1:0][GroupW-1:0] member_gnt;
    logic [Groups-1:0][MemberW-1:0] member_idx;

    for (genvar g = 0; g < Groups; g++) begin : gen_group
      assign group_req[g] = |req_i[g*GroupW+:GroupW];

      swl_rr_arb #(
          .N(GroupW)
      ) u_member (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .req_i(req_i[g*GroupW+:GroupW]),
          .advance_i(advance_i && group_gnt[g]),
          /* verilator lint_off PINCONNECTEMPTY */
          .gnt_valid_o(),
          /* verilator lint_on PINCONNECTEMPTY */
          .gnt_o(member_gnt[g]),
          .gnt_idx_o(member_idx[g])
      );

      assign gnt_o[g*GroupW+:GroupW] = group_gnt[g] ? member_gnt[g] : '0;
    end

    swl_rr_arb #(
        .N(Groups)
    ) u_group (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(group_req),
        .advance_i(advance_i),
        .gnt_valid_o(gnt_valid_o),
        .gnt_o(group_gnt),
        .gnt_idx_o(group_idx)
    );

    assign gnt_idx_o = {group_idx, member_idx[group_idx]};

    if (N % GroupW != 0) begin : gen_size_check
      $error("swl_update_arb: N must be a multiple of GroupW");
    end
  end

  `SWL_ASSERT_ONEHOT0(GrantOneHot, gnt_o)
  `SWL_ASSERT(GrantIsRequested, (gnt_o & ~req_i) == '0)
  `SWL_ASSERT(GrantWhenRequested, (req_i != '0) == gnt_valid_o)

endmodule
