// Size, slot and drain properties of the hit-mark buffer (swl_flow_age_marks)
module swl_flow_age_marks_props
  import swl_flow_pkg::*;
#(
    parameter  int unsigned Depth  = 16,
    parameter  int unsigned IdxW   = 12,
    localparam int unsigned MarkW  = WayW + IdxW + TenantW,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input way_t dst_way_i,
    input logic [IdxW-1:0] dst_index_i,
    input way_t src_way_i,
    input logic [IdxW-1:0] src_index_i,
    input way_t visit_way_i,
    input logic [IdxW-1:0] visit_index_i,
    input logic drop_visit_i,
    input logic drop_dst_i,
    input logic drop_src_i,
    input logic insert_i,
    input tenant_t insert_tenant_i,
    input logic [Ways-1:0] drain_enable_i,
    input logic [Ways-1:0] drain_valid_o,
    input logic [Ways-1:0][IdxW-1:0] drain_index_o,
    input tenant_t [Ways-1:0] drain_tenant_o,
    input logic full_o,
    input logic [Depth-1:0] valid_q,
    input logic [Depth-1:0][MarkW-1:0] mark_q,
    input logic track_pick_i
);

  `include "swl_formal.svh"

  localparam int unsigned EntryW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned FreeW = CountW + 1;

  typedef struct packed {
    way_t way;
    logic [IdxW-1:0] index;
    tenant_t tenant;
  } mark_t;

  mark_t [Depth-1:0] marks;
  logic [CountW-1:0] count;
  logic dst_held;
  logic unique_slots;

  assign marks = mark_q;

  always_comb begin
    count = '0;
    dst_held = 1'b0;
    unique_slots = 1'b1;
    for (int unsigned e = 0; e < Depth; e++) begin
      count += CountW'(valid_q[e]);
      if (valid_q[e] && marks[e].way == dst_way_i && marks[e].index == dst_index_i) begin
        dst_held = 1'b1;
      end
      for (int unsigned f = e + 1; f < Depth; f++) begin
        if (valid_q[e] && valid_q[f] && marks[e].way == marks[f].way &&
            marks[e].index == marks[f].index) begin
          unique_slots = 1'b0;
        end
      end
    end
  end

  // One tracked entry, chosen freely when it is added. We count the cycles in
  // which its way's write port is free since the last entry of that way was
  // added, and note how it leaves.
  logic track_q;
  logic [EntryW-1:0] track_entry_q;
  logic [FreeW-1:0] free_q;
  logic left_by_rule_q;
  logic added;
  logic [EntryW-1:0] added_entry;
  mark_t tracked;
  logic tracked_held;
  logic drained;
  logic taken;

  always_comb begin
    added = 1'b0;
    added_entry = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        added_entry = EntryW'(e);
      end
    end
    added = insert_i && !dst_held && !full_o;
  end

  // Entries of the tracked way that drain before it
  logic [CountW-1:0] lower;

  always_comb begin
    lower = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (valid_q[e] && (EntryW'(e) < track_entry_q) && (marks[e].way == tracked.way)) begin
        lower += CountW'(1);
      end
    end
  end

  assign tracked = marks[track_entry_q];
  assign tracked_held = track_q && valid_q[track_entry_q];
  assign drained = drain_valid_o[tracked.way] && (drain_index_o[tracked.way] == tracked.index) &&
      (drain_tenant_o[tracked.way] == tracked.tenant);
  assign taken = drained ||
      (drop_visit_i && visit_way_i == tracked.way && visit_index_i == tracked.index) ||
      (drop_src_i && src_way_i == tracked.way && src_index_i == tracked.index) ||
      (drop_dst_i && dst_way_i == tracked.way && dst_index_i == tracked.index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_entry_q <= '0;
      free_q <= '0;
      left_by_rule_q <= 1'b0;
    end else if (!track_q) begin
      if (added && track_pick_i) begin
        track_q <= 1'b1;
        track_entry_q <= added_entry;
        free_q <= '0;
      end
    end else if (!valid_q[track_entry_q]) begin
      track_q <= 1'b0;
    end else begin
      left_by_rule_q <= taken;
      if (added && dst_way_i == tracked.way) begin
        free_q <= '0;
      end else if (drain_enable_i[tracked.way] && free_q != '1) begin
        free_q <= free_q + FreeW'(1);
      end
    end
  end

  // Buffer size and slots
  `SWL_PROVE(NeverOverflows, !(insert_i && !dst_held && full_o))
  `SWL_PROVE(OneEntryPerSlot, unique_slots)

  // A mark leaves only by a drain write with its own slot and tenant, a visit
  // or copy of its slot, or a write to its slot, and at the latest in the
  // Depth-th free cycle of its way's port after the last entry of that way
  `SWL_PROVE(LeavesByRule, !(track_q && !valid_q[track_entry_q]) || left_by_rule_q)
  `SWL_PROVE(LeavesWithinFree, !tracked_held || (free_q < FreeW'(Depth)))
  `SWL_PROVE(LowerWithinFree, !tracked_held || (FreeW'(lower) + free_q < FreeW'(Depth)))

endmodule
