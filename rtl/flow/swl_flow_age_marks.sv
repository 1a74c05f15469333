// Merging buffer of hit marks that lost the age RAM write port. We keep at
// most one entry per slot, drain one entry per way in any cycle that leaves
// that way's write port free, and ask admission for an empty slot when the
// buffer fills faster than it drains.
module swl_flow_age_marks
  import swl_flow_pkg::*;
#(
    parameter  int unsigned Depth          = 16,
    parameter  int unsigned DrainThreshold = 10,
    parameter  int unsigned HoleDelay      = 11,
    parameter  int unsigned IdxW           = 12,
    localparam int unsigned CountW         = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot of the request in the write stage, and the source of a copy
    input way_t dst_way_i,
    input logic [IdxW-1:0] dst_index_i,
    input way_t src_way_i,
    input logic [IdxW-1:0] src_index_i,
    output logic src_marked_o,
    output tenant_t src_tenant_o,

    // Slot of the sweeper's visit
    input way_t visit_way_i,
    input logic [IdxW-1:0] visit_index_i,
    output logic visit_marked_o,
    output tenant_t visit_tenant_o,
    input logic drop_visit_i,

    // Updates of the write stage
    input logic drop_dst_i,
    input logic drop_src_i,
    input logic insert_i,
    input tenant_t insert_tenant_i,

    // Drains, one per way with a free write port
    input logic [Ways-1:0] drain_enable_i,
    output logic [Ways-1:0] drain_valid_o,
    output logic [Ways-1:0][IdxW-1:0] drain_index_o,
    output tenant_t [Ways-1:0] drain_tenant_o,

    output logic full_o,
    output logic drain_req_o
);

  `include "swl_assert.svh"

  localparam int unsigned PendingW = $clog2(HoleDelay + 2);
  localparam int unsigned SumW = CountW + PendingW;

  typedef struct packed {
    way_t way;
    logic [IdxW-1:0] index;
    tenant_t tenant;
  } mark_t;

  logic  [ Depth-1:0] valid_q;
  mark_t [ Depth-1:0] mark_q;
  logic  [ Depth-1:0] valid_d;

  logic  [ Depth-1:0] dst_match;
  logic  [ Depth-1:0] src_match;
  logic  [ Depth-1:0] visit_match;
  logic  [ Depth-1:0] free_first;
  logic  [ Depth-1:0] alloc;
  logic  [ Depth-1:0] merge;
  logic  [ Depth-1:0] drained;
  logic  [CountW-1:0] count;

  // Slot compares
  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      dst_match[e] = valid_q[e] && mark_q[e].way == dst_way_i && mark_q[e].index == dst_index_i;
      src_match[e] = valid_q[e] && mark_q[e].way == src_way_i && mark_q[e].index == src_index_i;
      visit_match[e] = valid_q[e] && mark_q[e].way == visit_way_i &&
          mark_q[e].index == visit_index_i;
    end
  end

  assign visit_marked_o = |visit_match;
  assign src_marked_o   = |src_match;

  always_comb begin
    visit_tenant_o = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (visit_match[e]) begin
        visit_tenant_o = mark_q[e].tenant;
      end
    end
  end

  always_comb begin
    src_tenant_o = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (src_match[e]) begin
        src_tenant_o = mark_q[e].tenant;
      end
    end
  end

  // Lowest free entry
  always_comb begin
    free_first = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_first = '0;
        free_first[e] = 1'b1;
      end
    end
  end

  assign full_o = &valid_q;
  assign merge  = insert_i ? dst_match : '0;
  assign alloc  = (insert_i && !(|dst_match)) ? free_first : '0;

  // Drain pick per way, lowest entry first
  always_comb begin
    drained = '0;
    drain_valid_o = '0;
    drain_index_o = '0;
    drain_tenant_o = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      logic [Depth-1:0] pick;
      pick = '0;
      for (int e = Depth - 1; e >= 0; e--) begin
        if (valid_q[e] && mark_q[e].way == way_t'(w)) begin
          pick = '0;
          pick[e] = 1'b1;
        end
      end
      if (drain_enable_i[w] && |pick) begin
        drained |= pick;
        drain_valid_o[w] = 1'b1;
        for (int unsigned e = 0; e < Depth; e++) begin
          if (pick[e]) begin
            drain_index_o[w]  = mark_q[e].index;
            drain_tenant_o[w] = mark_q[e].tenant;
          end
        end
      end
    end
  end

  // Entry updates
  always_comb begin
    valid_d = valid_q & ~drained;
    if (drop_dst_i) begin
      valid_d &= ~dst_match;
    end
    if (drop_src_i) begin
      valid_d &= ~src_match;
    end
    if (drop_visit_i) begin
      valid_d &= ~visit_match;
    end
    valid_d |= alloc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Depth; e++) begin
      if (alloc[e]) begin
        mark_q[e].way   <= dst_way_i;
        mark_q[e].index <= dst_index_i;
      end
      if (alloc[e] || merge[e]) begin
        mark_q[e].tenant <= insert_tenant_i;
      end
    end
  end

  // Drain requests
  //
  // A request leaves one slot empty, and that slot reaches the write stage
  // HoleDelay cycles later. We count the requests still on their way and ask
  // again only for entries they do not cover, so a full buffer costs one
  // empty slot per entry and not one per cycle of the wait.
  logic drain_req_q;
  logic [HoleDelay-1:0] hole_q;
  logic [PendingW-1:0] pending_q;

  always_comb begin
    count = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      count += CountW'(valid_q[e]);
    end
  end

  assign drain_req_o = drain_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_req_q <= 1'b0;
      hole_q <= '0;
      pending_q <= '0;
    end else begin
      drain_req_q <= SumW'(count) > SumW'(DrainThreshold) + SumW'(pending_q) + SumW'(drain_req_q);
      hole_q <= {hole_q[HoleDelay-2:0], drain_req_q};
      pending_q <= pending_q + PendingW'(drain_req_q) - PendingW'(hole_q[HoleDelay-1]);
    end
  end

  // Checks
  function automatic logic slots_unique(logic [Depth-1:0] valid, mark_t [Depth-1:0] marks);
    for (int unsigned a = 0; a < Depth; a++) begin
      for (int unsigned b = a + 1; b < Depth; b++) begin
        if (valid[a] && valid[b] && marks[a].way == marks[b].way &&
            marks[a].index == marks[b].index) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  `SWL_ASSERT(NeverOverflows, insert_i && !(|dst_match) |-> !full_o)
  `SWL_ASSERT(OneEntryPerSlot, slots_unique(valid_q, mark_q))
  `SWL_ASSERT_ONEHOT0(OneAllocation, alloc)
  `SWL_ASSERT(PendingBounded, pending_q <= PendingW'(HoleDelay + 1))

endmodule
