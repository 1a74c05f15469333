// Way RAMs of the flow table. Every slot makes its one access of the four way
// RAMs in the RAM stage, in slot order: a lookup or a pass reads all four ways
// and a write writes one. The next two stages compare key, tenant and valid bit
// and pick the lowest matching way, and the result, pass and age outputs leave
// together four cycles after the slot enters. After reset we clear every slot
// before init_done_o rises.
module swl_flow_table
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input logic in_valid_i,
    input hashed_slot_t in_i,
    output logic result_valid_o,
    output table_result_t result_o,
    output logic pass_valid_o,
    output pass_result_t pass_o,
    output logic age_valid_o,
    output age_req_t age_o
);

  `include "swl_assert.svh"

  localparam int unsigned D = Cfg.way_depth;
  localparam int unsigned IdxW = $clog2(D);
  localparam int unsigned PartW = 32;
  localparam int unsigned Parts = KeyW / PartW;

  typedef logic [IdxW-1:0] way_index_t;

  if (Parts * PartW != KeyW) begin : gen_part_check
    $error("swl_flow_table: the key compare parts must cover the key");
  end

  // Slot fields that travel beside the RAM access
  typedef struct packed {
    slot_kind_e kind;
    logic disabled;
    tenant_t tenant;
    tag_t tag;
    key_t key;
    pass_tag_t pass_tag;
    index_t [Ways-1:0] index;
    way_t way;
    age_op_e age_op;
    way_t src_way;
    index_t src_index;
  } meta_t;

  // Initialization

  logic init_done_q;
  way_index_t init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + way_index_t'(1);
      if (init_index_q == way_index_t'(D - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Request stage: RAM controls and the slot's own fields

  pipe_slot_t in_slot;
  logic read_ways;
  logic write_way;
  meta_t meta_d;
  logic [Ways-1:0] ram_req_d;
  logic [Ways-1:0] ram_we_d;
  way_index_t [Ways-1:0] ram_addr_d;
  flow_entry_t ram_wdata_d;

  assign in_slot = in_i.slot;
  assign read_ways = in_valid_i && ((in_slot.kind == SlotLookup && !in_slot.disabled) ||
                                    in_slot.kind inside {SlotPassKey, SlotPassLoc});
  assign write_way = in_valid_i && (in_slot.kind == SlotWrite);

  always_comb begin
    meta_d.kind = in_slot.kind;
    meta_d.disabled = in_slot.disabled;
    meta_d.tenant = in_slot.tenant;
    meta_d.tag = in_slot.tag;
    meta_d.key = in_slot.key;
    meta_d.pass_tag = in_slot.pass_tag;
    meta_d.way = in_slot.way;
    meta_d.age_op = in_slot.age_op;
    meta_d.src_way = in_slot.src_way;
    meta_d.src_index = in_slot.src_index;
    for (int unsigned w = 0; w < Ways; w++) begin
      meta_d.index[w] = (in_slot.kind == SlotLookup || in_slot.kind == SlotPassKey) ?
          in_i.index[w] : in_slot.index;
    end
  end

  always_comb begin
    ram_wdata_d = '0;
    if (in_slot.write_valid) begin
      ram_wdata_d.valid = 1'b1;
      ram_wdata_d.tenant = in_slot.tenant;
      ram_wdata_d.action = in_slot.action;
      ram_wdata_d.key = in_slot.key;
    end
    for (int unsigned w = 0; w < Ways; w++) begin
      ram_req_d[w]  = read_ways || (write_way && in_slot.way == way_t'(w));
      ram_we_d[w]   = write_way;
      ram_addr_d[w] = meta_d.index[w][IdxW-1:0];
    end

    // Clearing writes zero into every way at once
    if (!init_done_q) begin
      ram_wdata_d = '0;
      ram_req_d = '1;
      ram_we_d = '1;
      for (int unsigned w = 0; w < Ways; w++) begin
        ram_addr_d[w] = init_index_q;
      end
    end
  end

  logic req_valid_q;
  meta_t req_meta_q;
  logic [Ways-1:0] ram_req_q;
  logic [Ways-1:0] ram_we_q;
  way_index_t [Ways-1:0] ram_addr_q;
  flow_entry_t ram_wdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      ram_req_q <= '0;
      ram_we_q <= '0;
    end else begin
      req_valid_q <= in_valid_i;
      ram_req_q <= ram_req_d;
      ram_we_q <= ram_we_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      req_meta_q <= meta_d;
    end
    if (|ram_req_d) begin
      ram_addr_q  <= ram_addr_d;
      ram_wdata_q <= ram_wdata_d;
    end
  end

  // RAM stage

  logic [Ways-1:0][EntryW-1:0] ram_rdata;

  for (genvar w = 0; w < Ways; w++) begin : gen_way
    swl_ram_1rw #(
        .Depth(D),
        .Width(EntryW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (ram_req_q[w]),
        .we_i   (ram_we_q[w]),
        .addr_i (ram_addr_q[w]),
        .wdata_i(ram_wdata_q),
        .rdata_o(ram_rdata[w])
    );
  end

  logic  ram_valid_q;
  meta_t ram_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_valid_q <= 1'b0;
    end else begin
      ram_valid_q <= req_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_q) begin
      ram_meta_q <= req_meta_q;
    end
  end

  // Compare stage. The read data comes late out of the macro row select, so
  // we register the key compare in ten parts and finish it in the next stage.

  flow_entry_t [Ways-1:0] entry;
  logic ram_read;
  logic [Ways-1:0][Parts-1:0] part_equal;
  logic [Ways-1:0] head_match;

  assign ram_read = (ram_meta_q.kind != SlotWrite) &&
                    !(ram_meta_q.kind == SlotLookup && ram_meta_q.disabled);

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      entry[w] = flow_entry_t'(ram_rdata[w]);
      for (int unsigned p = 0; p < Parts; p++) begin
        part_equal[w][p] = (entry[w].key[p*PartW+:PartW] == ram_meta_q.key[p*PartW+:PartW]);
      end
      head_match[w] = ram_read && entry[w].valid && (entry[w].tenant == ram_meta_q.tenant);
    end
  end

  logic cmp_valid_q;
  meta_t cmp_meta_q;
  flow_entry_t [Ways-1:0] cmp_entry_q;
  logic [Ways-1:0][Parts-1:0] cmp_part_equal_q;
  logic [Ways-1:0] cmp_head_match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= ram_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_valid_q) begin
      cmp_meta_q <= ram_meta_q;
      cmp_part_equal_q <= part_equal;
      cmp_head_match_q <= head_match;
    end
    if (ram_valid_q && ram_read) begin
      cmp_entry_q <= entry;
    end
  end

  // Select stage: lowest matching way, and the three outputs

  logic [Ways-1:0] match;
  logic hit;
  way_t hit_way;

  always_comb begin
    hit = 1'b0;
    hit_way = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      match[w] = cmp_head_match_q[w] && (&cmp_part_equal_q[w]);
    end
    for (int i = Ways - 1; i >= 0; i--) begin
      if (match[i]) begin
        hit = 1'b1;
        hit_way = way_t'(i);
      end
    end
  end

  logic is_lookup;
  logic is_pass;
  logic is_write;
  table_result_t result_d;
  pass_result_t pass_d;
  age_req_t age_d;

  assign is_lookup = cmp_valid_q && (cmp_meta_q.kind == SlotLookup);
  assign is_pass   = cmp_valid_q && (cmp_meta_q.kind inside {SlotPassKey, SlotPassLoc});
  assign is_write  = cmp_valid_q && (cmp_meta_q.kind == SlotWrite);

  always_comb begin
    result_d.tenant = cmp_meta_q.tenant;
    result_d.tag = cmp_meta_q.tag;
    result_d.action = '0;
    if (cmp_meta_q.disabled) begin
      result_d.status = LookupDisabled;
    end else if (hit) begin
      result_d.status = LookupHit;
      result_d.action = cmp_entry_q[hit_way].action;
    end else begin
      result_d.status = LookupMiss;
    end
  end

  always_comb begin
    pass_d.pass_tag = cmp_meta_q.pass_tag;
    pass_d.kind = cmp_meta_q.kind;
    pass_d.tenant = cmp_meta_q.tenant;
    pass_d.key = cmp_meta_q.key;
    pass_d.index = cmp_meta_q.index;
    pass_d.entry = cmp_entry_q;
    pass_d.match = match;
  end

  // A hit marks its slot, a write carries its own age operation
  always_comb begin
    age_d.op = cmp_meta_q.age_op;
    age_d.way = cmp_meta_q.way;
    age_d.index = cmp_meta_q.index[cmp_meta_q.way];
    age_d.tenant = cmp_meta_q.tenant;
    age_d.src_way = cmp_meta_q.src_way;
    age_d.src_index = cmp_meta_q.src_index;
    if (!is_write) begin
      age_d.op = AgeMark;
      age_d.way = hit_way;
      age_d.index = cmp_meta_q.index[hit_way];
      age_d.src_way = '0;
      age_d.src_index = '0;
    end
  end

  logic result_valid_q;
  logic pass_valid_q;
  logic age_valid_q;
  table_result_t result_q;
  pass_result_t pass_q;
  age_req_t age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      pass_valid_q <= 1'b0;
      age_valid_q <= 1'b0;
    end else begin
      result_valid_q <= is_lookup;
      pass_valid_q <= is_pass;
      age_valid_q <= is_write || (is_lookup && hit);
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_lookup) begin
      result_q <= result_d;
    end
    if (is_pass) begin
      pass_q <= pass_d;
    end
    if (is_write || (is_lookup && hit)) begin
      age_q <= age_d;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;
  assign pass_valid_o = pass_valid_q;
  assign pass_o = pass_q;
  assign age_valid_o = age_valid_q;
  assign age_o = age_q;

  // Index bits above the way depth, and the fields that writes alone use
  if (IdxW < IndexW) begin : gen_unused
    logic unused_index;

    always_comb begin
      unused_index = ^in_slot.index[IndexW-1:IdxW];
      for (int unsigned w = 0; w < Ways; w++) begin
        unused_index ^= ^in_i.index[w][IndexW-1:IdxW];
      end
    end
  end

  logic unused_entry;

  always_comb begin
    unused_entry = 1'b0;
    for (int unsigned w = 0; w < Ways; w++) begin
      unused_entry ^= ^entry[w].zero;
    end
  end

  // Assertions

  `SWL_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `SWL_ASSERT(TenantInRange, in_valid_i |-> 32'(in_slot.tenant) < T)
  `SWL_ASSERT_KNOWN(InKindKnown, in_valid_i ? in_slot.kind : '0)
  `SWL_ASSERT(NoSlotDuringInit, !init_done_q |-> !in_valid_i)
  `SWL_ASSERT(WriteCarriesAgeOp,
              in_valid_i && in_slot.kind == SlotWrite |-> in_slot.age_op != AgeMark)
  `SWL_ASSERT(InitStays, init_done_q |=> init_done_q)
  `SWL_ASSERT_ONEHOT0(OneOutputKind, {result_valid_o, pass_valid_o,
                                      age_valid_o && age_o.op != AgeMark})
  `SWL_ASSERT(ResultLatency, in_valid_i && in_slot.kind == SlotLookup |-> ##4 result_valid_o)
  `SWL_ASSERT(PassLatency,
              in_valid_i && in_slot.kind inside {SlotPassKey, SlotPassLoc} |-> ##4 pass_valid_o)
  `SWL_ASSERT(WriteAgeLatency, in_valid_i && in_slot.kind == SlotWrite |-> ##4 age_valid_o)
  `SWL_ASSERT(MarkOnlyForHit,
              age_valid_o && age_o.op == AgeMark |-> result_valid_o && result_o.status == LookupHit)
  `SWL_ASSERT(HitMarks,
              result_valid_o && result_o.status == LookupHit |-> age_valid_o && age_o.op == AgeMark)

endmodule
