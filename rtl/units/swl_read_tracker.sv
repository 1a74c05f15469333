// Read tracker. Every bucket read holds a slot from issue until its final
// outcome, and the ARID is the slot. An R beat reads the slot table in the
// cycle it arrives, its entries are compared with the stored masked key in
// the next cycle, and the result is resolved into an outcome, an overflow hop
// or update data in the cycle after that, leaving from flops. In the small
// build the first beat's partial result is parked per slot until the second.
module swl_read_tracker
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned IdW = $clog2(Cfg.num_reads),
    localparam int unsigned DataW = Cfg.axi_data_w
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot free list
    output logic   slot_avail_o,
    output rslot_t slot_id_o,
    input  logic   slot_take_i,

    // Slot table write at primary issue
    input logic slot_wr_valid_i,
    input rslot_t slot_wr_id_i,
    input rslot_entry_t slot_wr_i,

    // One cycle of RREADY low, asked by priority select
    input logic skip_beat_i,

    // AXI4 read data
    input logic m_axi_rvalid_i,
    output logic m_axi_rready_o,

    // A beat presented while RREADY was low, one cycle late
    output logic beat_held_o,
    input logic [IdW-1:0] m_axi_rid_i,
    input logic [DataW-1:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,

    input tenant_cfg_t [T-1:0] tenant_cfg_i,

    output logic ovf_valid_o,
    output overflow_req_t ovf_o,

    output logic outcome_valid_o,
    output outcome_t outcome_o,

    output logic upd_data_valid_o,
    output update_data_t upd_data_o,

    output err_event_t read_resp_err_o,
    output err_event_t window_err_o,

    // Reads of a candidate that resolved as a miss, one or two with its hop
    output stat_event_t fp_read_o
);

  `include "swl_assert.svh"

  localparam int unsigned R = Cfg.num_reads;
  localparam int unsigned U = Cfg.num_uctx;
  localparam bit TwoBeats = (Cfg.beats_per_bucket > 1);
  localparam int unsigned HalfW = BucketW / 2;
  localparam int unsigned Windows = DataW / HalfW;
  localparam int unsigned WindowW = V6EntryBytes * 8;
  localparam int unsigned HeaderW = HeaderBytes * 8;
  localparam int unsigned Positions = V4Entries;
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned UctxIdxW = (U > 1) ? $clog2(U) : 1;
  localparam int unsigned SlotEntryW = $bits(rslot_entry_t);
  localparam int unsigned CountW = $clog2(R + 1);
  localparam int unsigned OffsetW = AddrW - BucketIdxW;
  localparam logic [1:0] RespOkay = 2'b00;

  // Beat state after the compare stage
  typedef struct packed {
    logic [IdW-1:0] rid;
    logic last;
    logic error;
    logic hop;
    logic [V4Entries-1:0] entry_valid;
    logic overflow_valid;
    bucket_idx_t overflow_ptr;
    logic is_update;
    uctx_t uctx;
    ctx_t ctx;
    tenant_t tenant;
    family_e family;
    slot_t slot;
    len_t length;
  } stage_t;

  // First-beat result parked per slot in the small build
  typedef struct packed {
    logic error;
    logic hit;
    nexthop_t nexthop;
    logic [1:0] late_valid;
    logic overflow_valid;
    bucket_idx_t overflow_ptr;
  } first_beat_t;

  localparam int unsigned FirstBeatW = $bits(first_beat_t);

  logic rready_q;
  logic beat_held_q;
  logic beat;

  logic s1_valid_q;
  logic [IdW-1:0] s1_rid_q;
  logic s1_last_q;
  logic s1_error_q;
  logic [DataW-1:0] s1_data_q;
  rslot_entry_t s1_entry;
  // Reserved header bits are carried to the update engine only
  /* verilator lint_off UNUSEDSIGNAL */
  bucket_header_t s1_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [V4Entries-1:0] s1_entry_valid;
  logic s1_overflow_valid;
  bucket_idx_t s1_overflow_ptr;
  logic [Windows-1:0][WindowW-1:0] window;

  logic s2_valid_q;
  stage_t s2_q;
  stage_t s2_d;
  logic [DataW-1:0] s2_data_q;
  logic [Windows-1:0][1:0] window_match;
  nexthop_t [Windows-1:0][1:0] window_nexthop;

  logic [R-1:0] hop_q;
  logic [R-1:0] hop_d;

  first_beat_t held;
  logic [Positions-1:0] beat_match;
  nexthop_t [Positions-1:0] beat_nexthop;
  logic [Positions-1:0] header_valid;
  logic [Positions-1:0] position_valid;
  logic [Positions-1:0] qualified;
  logic beat_hit;
  nexthop_t beat_hit_nexthop;
  logic [BucketW-1:0] bucket;

  logic final_error;
  logic final_hit;
  nexthop_t final_nexthop;
  logic final_overflow_valid;
  bucket_idx_t final_overflow_ptr;
  addr_t window_base;
  addr_t window_mask;
  addr_t overflow_addr;
  logic in_window;
  logic deliver;
  logic lookup_done;
  logic wants_hop;
  logic take_hop;
  logic window_fault;

  logic outcome_valid_q;
  outcome_t outcome_q;
  logic outcome_hopped_q;
  logic ovf_valid_q;
  overflow_req_t ovf_q;
  logic upd_valid_q;
  update_data_t upd_q;
  logic resp_err_valid_q;
  logic window_err_valid_q;
  tenant_t err_tenant_q;
  logic [IdW-1:0] release_id_q;
  logic release_valid;
  logic [IdW-1:0] free_id;
  logic [CountW-1:0] free_count;
  logic [SlotEntryW-1:0] slot_rdata;

  // Slot allocation
  swl_free_list #(
      .Depth(R)
  ) u_free_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_o(slot_avail_o),
      .alloc_ready_i(slot_take_i),
      .alloc_id_o(free_id),
      .release_valid_i({1'b0, release_valid}),
      .release_id_i({IdW'(0), release_id_q}),
      .free_count_o(free_count)
  );

  assign slot_id_o = rslot_t'(free_id);
  assign release_valid = outcome_valid_q || upd_valid_q;

  // R channel, ready after reset but for the skipped cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= !skip_beat_i;
    end
  end

  assign m_axi_rready_o = rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_held_q <= 1'b0;
    end else begin
      beat_held_q <= m_axi_rvalid_i && !rready_q;
    end
  end

  assign beat_held_o = beat_held_q;
  assign beat = m_axi_rvalid_i && rready_q;

  // Slot table, written at issue and read by the returning beat
  swl_ram_1r1w #(
      .Depth(R),
      .Width(SlotEntryW)
  ) u_slot_table (
      .clk_i(clk_i),
      .we_i(slot_wr_valid_i),
      .waddr_i(slot_wr_id_i[IdW-1:0]),
      .wdata_i(slot_wr_i),
      .re_i(beat),
      .raddr_i(m_axi_rid_i),
      .rdata_o(slot_rdata)
  );

  // Beat register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat) begin
      s1_rid_q   <= m_axi_rid_i;
      s1_last_q  <= !TwoBeats || m_axi_rlast_i;
      s1_error_q <= (m_axi_rresp_i != RespOkay);
      s1_data_q  <= m_axi_rdata_i;
    end
  end

  // Compare stage
  assign s1_entry = rslot_entry_t'(slot_rdata);
  assign s1_header = bucket_header_t'(s1_data_q[HeaderW-1:0]);
  assign s1_entry_valid = s1_header.entry_valid;
  assign s1_overflow_valid = s1_header.overflow_valid;
  assign s1_overflow_ptr = s1_header.overflow_ptr;

  // The second beat of the small build carries its entries from byte 0
  for (genvar w = 0; w < Windows; w++) begin : gen_window
    if (TwoBeats) begin : gen_shared
      assign window[w] = s1_last_q ? s1_data_q[WindowW-1:0] : s1_data_q[HeaderW+:WindowW];
    end else begin : gen_fixed
      assign window[w] = s1_data_q[w*HalfW+((w==0)?HeaderW : 0)+:WindowW];
    end

    swl_read_tracker_compare u_compare (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(s1_valid_q),
        .window_i(window[w]),
        .family_i(s1_entry.family),
        .tenant_i(s1_entry.tenant),
        .length_i(s1_entry.length),
        .masked_key_i(s1_entry.masked_key),
        .match_o(window_match[w]),
        .nexthop_o(window_nexthop[w])
    );
  end

  always_comb begin
    s2_d = '{
        rid: s1_rid_q,
        last: s1_last_q,
        error: s1_error_q,
        hop: hop_q[s1_rid_q],
        entry_valid: s1_entry_valid,
        overflow_valid: s1_overflow_valid,
        overflow_ptr: s1_overflow_ptr,
        is_update: s1_entry.is_update,
        uctx: s1_entry.uctx,
        ctx: s1_entry.ctx,
        tenant: s1_entry.tenant,
        family: s1_entry.family,
        slot: s1_entry.slot,
        length: s1_entry.length
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q <= s2_d;
    end
    if (s1_valid_q && s1_entry.is_update) begin
      s2_data_q <= s1_data_q;
    end
  end

  // Entry positions 0 to 3 in bucket order; IPv6 uses positions 0 and 2
  if (TwoBeats) begin : gen_positions_split
    assign beat_match   = s2_q.last ? {window_match[0], 2'b00} : {2'b00, window_match[0]};
    assign beat_nexthop = {window_nexthop[0], window_nexthop[0]};
  end else begin : gen_positions_whole
    assign beat_match   = window_match;
    assign beat_nexthop = window_nexthop;
  end

  assign header_valid = (s2_q.family == FamilyV4) ? s2_q.entry_valid :
      {1'b0, s2_q.entry_valid[1], 1'b0, s2_q.entry_valid[0]};
  assign position_valid = (TwoBeats && s2_q.last) ? {held.late_valid, 2'b00} : header_valid;
  assign qualified = beat_match & position_valid;

  // Lowest matching position
  always_comb begin
    beat_hit = 1'b0;
    beat_hit_nexthop = '0;
    for (int p = Positions - 1; p >= 0; p--) begin
      if (qualified[p]) begin
        beat_hit = 1'b1;
        beat_hit_nexthop = beat_nexthop[p];
      end
    end
  end

  // First-beat state of the small build
  if (TwoBeats) begin : gen_two_beats
    first_beat_t held_wdata;
    logic held_we;
    logic held_re;
    logic bypass_d;
    logic bypass_q;
    first_beat_t bypass_data_q;
    logic [FirstBeatW-1:0] held_rdata;
    logic upd_we;
    logic upd_re;
    logic [DataW-1:0] upd_rdata;

    assign held_we = s2_valid_q && !s2_q.last;
    assign held_wdata = '{
            error: s2_q.error,
            hit: beat_hit,
            nexthop: beat_hit_nexthop,
            late_valid: header_valid[3:2],
            overflow_valid: s2_q.overflow_valid,
            overflow_ptr: s2_q.overflow_ptr
        };

    // A second beat that follows its first beat directly reads the slot in
    // the cycle it is written, so the write data is forwarded instead.
    assign held_re = s1_valid_q && s1_last_q;
    assign bypass_d = held_re && held_we && (s2_q.rid == s1_rid_q);

    swl_ram_1r1w #(
        .Depth(R),
        .Width(FirstBeatW)
    ) u_first_beat (
        .clk_i(clk_i),
        .we_i(held_we),
        .waddr_i(s2_q.rid),
        .wdata_i(held_wdata),
        .re_i(held_re && !bypass_d),
        .raddr_i(s1_rid_q),
        .rdata_o(held_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bypass_q <= 1'b0;
      end else begin
        bypass_q <= bypass_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (bypass_d) begin
        bypass_data_q <= held_wdata;
      end
    end

    assign held   = bypass_q ? bypass_data_q : first_beat_t'(held_rdata);

    // First half of update buckets, by update context
    assign upd_we = s1_valid_q && !s1_last_q && s1_entry.is_update;
    assign upd_re = s1_valid_q && s1_last_q && s1_entry.is_update;

    swl_ram_1r1w #(
        .Depth(U),
        .Width(DataW)
    ) u_update_half (
        .clk_i(clk_i),
        .we_i(upd_we),
        .waddr_i(s1_entry.uctx[UctxIdxW-1:0]),
        .wdata_i(s1_data_q),
        .re_i(upd_re),
        .raddr_i(s1_entry.uctx[UctxIdxW-1:0]),
        .rdata_o(upd_rdata)
    );

    assign bucket = {s2_data_q, upd_rdata};

    `SWL_ASSERT(UpdateHalfNoClash, !(upd_we && upd_re))
    `SWL_ASSERT_KNOWN(HeldKnown, s2_valid_q && s2_q.last ? held : '0)
    `SWL_COVER(HeldBypass, bypass_d)
  end else begin : gen_one_beat
    assign held   = '0;
    assign bucket = s2_data_q;
  end

  // Resolve stage
  always_comb begin
    final_error = s2_q.error || held.error;
    final_hit = beat_hit || held.hit;
    final_nexthop = held.hit ? held.nexthop : beat_hit_nexthop;
    final_overflow_valid = TwoBeats ? held.overflow_valid : s2_q.overflow_valid;
    final_overflow_ptr = TwoBeats ? held.overflow_ptr : s2_q.overflow_ptr;
  end

  assign window_base = tenant_cfg_i[s2_q.tenant[TenantIdxW-1:0]].window_base;
  assign window_mask = tenant_cfg_i[s2_q.tenant[TenantIdxW-1:0]].window_mask;
  assign overflow_addr = {final_overflow_ptr, OffsetW'(0)};
  assign in_window = ((overflow_addr & ~window_mask) == window_base);

  assign deliver = s2_valid_q && s2_q.last;
  assign lookup_done = deliver && !s2_q.is_update;
  assign wants_hop = lookup_done && !final_error && !final_hit && final_overflow_valid && !s2_q.hop;
  assign take_hop = wants_hop && in_window;
  assign window_fault = wants_hop && !in_window;

  // Hop flags, written at resolve and read at compare. The next beat of a slot
  // after its last one needs a new AR, so the two never meet on one slot.
  always_comb begin
    hop_d = hop_q;
    if (deliver) begin
      hop_d[s2_q.rid] = take_hop;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hop_q <= '0;
    end else begin
      hop_q <= hop_d;
    end
  end

  // Output registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_valid_q <= 1'b0;
      ovf_valid_q <= 1'b0;
      upd_valid_q <= 1'b0;
      resp_err_valid_q <= 1'b0;
      window_err_valid_q <= 1'b0;
    end else begin
      outcome_valid_q <= lookup_done && !take_hop;
      ovf_valid_q <= take_hop;
      upd_valid_q <= deliver && s2_q.is_update;
      resp_err_valid_q <= lookup_done && final_error;
      window_err_valid_q <= window_fault;
    end
  end

  always_ff @(posedge clk_i) begin
    if (deliver) begin
      release_id_q <= s2_q.rid;
      err_tenant_q <= s2_q.tenant;
      outcome_hopped_q <= s2_q.hop;
      outcome_q.ctx <= s2_q.ctx;
      outcome_q.tenant <= s2_q.tenant;
      outcome_q.slot <= s2_q.slot;
      outcome_q.length <= '0;
      outcome_q.nexthop <= '0;
      if (final_error || window_fault) begin
        outcome_q.kind <= OutcomeError;
      end else if (final_hit) begin
        outcome_q.kind <= OutcomeHit;
        outcome_q.length <= s2_q.length;
        outcome_q.nexthop <= final_nexthop;
      end else begin
        outcome_q.kind <= OutcomeMiss;
      end
      ovf_q.rslot  <= rslot_t'(s2_q.rid);
      ovf_q.tenant <= s2_q.tenant;
      ovf_q.bucket <= final_overflow_ptr;
    end
    if (deliver && s2_q.is_update) begin
      upd_q.uctx  <= s2_q.uctx;
      upd_q.error <= final_error;
      upd_q.data  <= bucket;
    end
  end

  assign outcome_valid_o = outcome_valid_q;
  assign outcome_o = outcome_q;
  assign ovf_valid_o = ovf_valid_q;
  assign ovf_o = ovf_q;
  assign upd_data_valid_o = upd_valid_q;
  assign upd_data_o = upd_q;
  assign read_resp_err_o = '{valid: resp_err_valid_q, tenant: err_tenant_q};
  assign window_err_o = '{valid: window_err_valid_q, tenant: err_tenant_q};
  assign fp_read_o = '{
          valid: outcome_valid_q && (outcome_q.kind == OutcomeMiss),
          tenant: outcome_q.tenant,
          count: outcome_hopped_q ? 2'd2 : 2'd1
      };

  // Interface checks
  `SWL_ASSERT(RreadyUnlessSkipped, $past(rst_ni) |-> m_axi_rready_o == !$past(skip_beat_i))
  `SWL_ASSERT(HeldAsSeen, $past(rst_ni) |-> beat_held_o == $past(m_axi_rvalid_i && !m_axi_rready_o))
  `SWL_ASSERT_KNOWN(SkipKnown, skip_beat_i)
  `SWL_ASSERT_HANDSHAKE(SlotOfferStable, slot_avail_o, slot_take_i, slot_id_o)
  `SWL_ASSERT(TakeOnlyOffered, slot_take_i |-> slot_avail_o)
  `SWL_ASSERT(FreeCountCoversOffer, slot_avail_o |-> free_count != '0)
  `SWL_ASSERT(SlotIdInRange, slot_wr_valid_i |-> int'(slot_wr_id_i) < int'(R))
  `SWL_ASSERT(TableWriteBeforeBeat,
              beat && slot_wr_valid_i |-> slot_wr_id_i[IdW-1:0] != m_axi_rid_i)
  `SWL_ASSERT_KNOWN(RvalidKnown, m_axi_rvalid_i)
  `SWL_ASSERT_KNOWN(RControlKnown,
                    m_axi_rvalid_i ? {m_axi_rid_i, m_axi_rresp_i, m_axi_rlast_i} : '0)
  `SWL_ASSERT_KNOWN(SlotWriteKnown, slot_wr_valid_i ? {slot_wr_id_i, slot_wr_i} : '0)

  // Output checks
  `SWL_ASSERT_ONEHOT0(OneDelivery, {outcome_valid_o, ovf_valid_o, upd_data_valid_o})
  `SWL_ASSERT_KNOWN(ValidsKnown, {outcome_valid_o, ovf_valid_o, upd_data_valid_o,
                                  read_resp_err_o.valid, window_err_o.valid})
  `SWL_ASSERT_KNOWN(OutcomeKnown, outcome_valid_o ? outcome_o : '0)
  `SWL_ASSERT_KNOWN(OverflowKnown, ovf_valid_o ? ovf_o : '0)
  `SWL_ASSERT_KNOWN(UpdateKnown, upd_data_valid_o ? {upd_data_o.uctx, upd_data_o.error} : '0)
  `SWL_ASSERT(RespErrWithOutcome,
              read_resp_err_o.valid |-> outcome_valid_o && (outcome_o.kind == OutcomeError))
  `SWL_ASSERT(WindowErrWithOutcome,
              window_err_o.valid |-> outcome_valid_o && (outcome_o.kind == OutcomeError))
  `SWL_ASSERT(HopOnlyForLookups, s1_valid_q && hop_q[s1_rid_q] |-> !s1_entry.is_update)
  `SWL_COVER(OverflowHop, ovf_valid_o)
  `SWL_COVER(OverflowWindowFault, window_err_o.valid)
  `SWL_COVER(ReadError, read_resp_err_o.valid)

`ifndef SYNTHESIS
  // Reference state for the checks below, not built
  logic [R-1:0] busy_q;
  logic [R-1:0] written_q;
  logic [R-1:0] first_seen_q;
  logic [IdW-1:0] wr_slot;
  logic [LenW+NextHopW-1:0] hit_fields;

  assign wr_slot = slot_wr_id_i[IdW-1:0];
  assign hit_fields = {outcome_o.length, outcome_o.nexthop};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      written_q <= '0;
      first_seen_q <= '0;
    end else begin
      if (slot_take_i) begin
        busy_q[free_id] <= 1'b1;
      end
      if (slot_wr_valid_i) begin
        written_q[wr_slot] <= 1'b1;
      end
      if (beat) begin
        first_seen_q[m_axi_rid_i] <= TwoBeats && !m_axi_rlast_i;
      end
      if (release_valid) begin
        busy_q[release_id_q] <= 1'b0;
        written_q[release_id_q] <= 1'b0;
      end
    end
  end

  `SWL_ASSERT(WriteOwnSlot,
              slot_wr_valid_i |-> busy_q[wr_slot] || (slot_take_i && free_id == wr_slot))
  `SWL_ASSERT(BeatOwnSlot, beat |-> written_q[m_axi_rid_i])
  `SWL_ASSERT(ReleaseOwnSlot, release_valid |-> busy_q[release_id_q])
  `SWL_ASSERT(BeatOrder,
              beat |-> (TwoBeats ? (first_seen_q[m_axi_rid_i] == m_axi_rlast_i) : m_axi_rlast_i))
  `SWL_ASSERT(HitFieldsOnly, outcome_valid_o && (outcome_o.kind != OutcomeHit) |-> hit_fields == '0)
  `SWL_ASSERT(HopHoldsSlot, s2_valid_q && s2_q.hop |-> busy_q[s2_q.rid])
`endif

endmodule
