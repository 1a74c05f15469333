// Probe scheduler. Every tenant has a list of contexts with requested
// primaries and a list of overflow hops, and the update engine has a small
// queue. Deficit round robin grants reads among them at the R channel's beat
// rate, a tenant's hops before its primaries and a context's longest slot
// first. A round that finds its tenant idle can have its first read granted
// in the cycle it arrives, and only the rest of it is queued. After the
// grant, two stages read the key and configuration, mask the key and hash it
// into the bucket address, and a four-entry queue holds the reads for AR.
module swl_probe_sched
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned IdW = $clog2(Cfg.num_reads)
) (
    input logic clk_i,
    input logic rst_ni,

    // Key store write at admission
    input logic adm_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the key is stored, as each round carries tenant, family and bank
    input lookup_t adm_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic round_valid_i,
    output logic round_ready_o,
    input round_req_t round_i,

    // Overflow hops, always taken
    input logic ovf_valid_i,
    input overflow_req_t ovf_i,

    // Update engine reads
    input logic upd_rd_valid_i,
    output logic upd_rd_ready_o,
    input update_read_t upd_rd_i,

    input matrix_t matrix_i,
    input bank_cfg_t [T-1:0][1:0] bank_cfg_i,
    input tenant_cfg_t [T-1:0] tenant_cfg_i,
    input weight_t update_weight_i,

    // Work ahead of the scheduler: a tenant's queued lookups, and work held:
    // its queued lookups and contexts, or the update engine's commands
    input logic [T-1:0] tenant_waiting_i,
    input logic [T-1:0] tenant_active_i,
    input logic update_active_i,

    // R beat held back in the cycle before
    input logic beat_held_i,

    // Read tracker slots
    input logic slot_avail_i,
    input rslot_t slot_id_i,
    output logic slot_take_o,
    output logic slot_wr_valid_o,
    output rslot_t slot_wr_id_o,
    output rslot_entry_t slot_wr_o,

    // AXI4 read address
    output logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    output addr_t m_axi_araddr_o,
    output logic [IdW-1:0] m_axi_arid_o,

    output logic   issue_valid_o,
    output issue_t issue_o
);

  `include "swl_assert.svh"

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned N = T + 1;
  localparam int unsigned UpdIdx = T;
  localparam int unsigned ListW = $clog2(T);
  localparam int unsigned CtxIdW = $clog2(Cfg.num_ctx);
  localparam int unsigned SlotIdxW = $clog2(NB);
  localparam int unsigned ArriveW = $clog2(MaxBanks + 2);
  localparam int unsigned Beats = Cfg.beats_per_bucket;
  localparam int unsigned PacePeriod = 32;
  // Eight reads back to back in the small build need nine beats held at the
  // start, since the normal budget banks one beat and a run of eight cycles
  // brings seven. A window still grants at most 256 + Beats beats.
  localparam int unsigned PaceReserve = 7 + Beats;
  localparam int unsigned ArDepth = 4;
  localparam int unsigned ArCountW = $clog2(ArDepth + 1);
  localparam int unsigned UpdDepth = 2;
  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam slot_vec_t SlotsUsed = slot_vec_t'((64'd1 << NB) - 64'd1);

  typedef enum logic [1:0] {
    KindPrimary  = 2'd0,
    KindOverflow = 2'd1,
    KindUpdate   = 2'd2
  } kind_e;

  // Request vector of a queued context, bit 0 the longest slot
  typedef struct packed {
    family_e family;
    logic bank;
    logic [NB-1:0] slots;
  } primary_t;

  // Granted read, configuration stage
  typedef struct packed {
    kind_e kind;
    tenant_t tenant;
    ctx_t ctx;
    family_e family;
    logic bank;
    logic [NB-1:0] slots;
    rslot_t rslot;
    bucket_idx_t bucket;
    uctx_t uctx;
  } cfg_stage_t;

  // Read with its configuration, hash stage
  typedef struct packed {
    kind_e kind;
    tenant_t tenant;
    ctx_t ctx;
    slot_t slot;
    family_e family;
    len_t length;
    rslot_t rslot;
    bucket_idx_t bucket;
    uctx_t uctx;
    bucket_idx_t salt;
    bucket_idx_t table_mask;
    addr_t table_base;
  } hash_stage_t;

  typedef struct packed {
    ctx_t  ctx;
    slot_t slot;
  } owner_t;

  typedef struct packed {
    addr_t addr;
    logic [IdW-1:0] id;
    logic lookup;
    issue_t issue;
  } ar_entry_t;

  localparam int unsigned PrimaryW = $bits(primary_t);
  localparam int unsigned OwnerW = $bits(owner_t);
  localparam int unsigned ArEntryW = $bits(ar_entry_t);
  localparam int unsigned UpdW = $bits(update_read_t);

  // Queues
  logic [T-1:0] primary_valid;
  logic [T-1:0][CtxIdW-1:0] primary_ctx;
  primary_t [T-1:0] primary_head;
  logic [T-1:0][PrimaryW-1:0] primary_payload;
  logic [T-1:0] primary_single;
  logic [T-1:0][PrimaryW-1:0] primary_rest;
  logic [T-1:0] primary_pop;
  logic [T-1:0] primary_edit;
  logic [T-1:0] ovf_valid;
  logic [T-1:0][IdW-1:0] ovf_rslot;
  logic [T-1:0][BucketIdxW-1:0] ovf_bucket;
  logic [T-1:0] ovf_pop;
  logic upd_valid;
  logic upd_pop;
  logic upd_push_ready;
  update_read_t upd_head;
  logic [ListW-1:0] round_tenant;
  logic [ListW-1:0] ovf_tenant;
  primary_t round_primary;
  primary_t round_rest;
  logic round_single;
  logic round_append;
  primary_t append_primary;

  // Arbitration
  logic live_q;
  logic round_take;
  logic upd_push;
  logic pace_ok;
  logic pace_early_ok;
  logic [N-1:0] waiting_q;
  logic [N-1:0] active_q;
  logic [N-1:0] backlogged;
  logic [N-1:0] hop_ready;
  logic [N-1:0] eligible;
  logic [N-1:0] fresh;
  logic fresh_go;
  weight_t [N-1:0] weight;
  logic [N-1:0][ArriveW-1:0] arrive;
  logic [ArriveW-1:0] round_reads;
  logic grant_valid;
  logic [N-1:0] grant;
  logic ar_room;

  // Pipeline
  cfg_stage_t granted;
  logic cfg_valid_q;
  cfg_stage_t cfg_q;
  logic hash_valid_q;
  hash_stage_t hash_q;
  hash_stage_t hash_d;
  logic [SlotIdxW-1:0] cfg_slot;
  logic [ListW-1:0] cfg_tenant;
  logic [MaxBanks-1:0][LenW-1:0] cfg_lengths;
  bucket_idx_t cfg_salt;
  bucket_idx_t cfg_table_mask;
  addr_t cfg_table_base;
  logic key_re;
  key_t key_rdata;
  logic owner_we;
  logic owner_re;
  logic [OwnerW-1:0] owner_rdata;
  owner_t owner;
  key_t masked_key;
  /* verilator lint_off UNUSEDSIGNAL */
  // The bucket index uses the upper hash bits only
  hash_t hash;
  /* verilator lint_on UNUSEDSIGNAL */
  bucket_idx_t bucket_index;
  addr_t primary_addr;

  // AR queue
  logic ar_push;
  logic ar_push_ready;
  ar_entry_t ar_in;
  logic ar_valid;
  ar_entry_t ar_head;
  logic [ArCountW-1:0] ar_count;

  // Intake, opened by a flop once reset has ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign round_ready_o = live_q;
  assign round_take = round_valid_i && round_ready_o;
  assign round_tenant = round_i.tenant[ListW-1:0];
  assign ovf_tenant = ovf_i.tenant[ListW-1:0];
  assign round_primary = '{
          family: round_i.family,
          bank: round_i.bank,
          slots: round_i.slots[NB-1:0]
      };
  assign upd_rd_ready_o = live_q && upd_push_ready;
  assign upd_push = upd_rd_valid_i && live_q;

  swl_probe_sched_list #(
      .NumLists(T),
      .Depth(Cfg.num_ctx),
      .PayloadW(PrimaryW)
  ) u_primary_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .append_valid_i(round_append),
      .append_list_i(round_tenant),
      .append_id_i(round_i.ctx[CtxIdW-1:0]),
      .append_payload_i(append_primary),
      .pop_i(primary_pop),
      .edit_i(primary_edit),
      .edit_payload_i(primary_rest),
      .head_valid_o(primary_valid),
      .head_id_o(primary_ctx),
      .head_payload_o(primary_payload)
  );

  swl_probe_sched_list #(
      .NumLists(T),
      .Depth(Cfg.num_reads),
      .PayloadW(BucketIdxW)
  ) u_ovf_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .append_valid_i(ovf_valid_i),
      .append_list_i(ovf_tenant),
      .append_id_i(ovf_i.rslot[IdW-1:0]),
      .append_payload_i(ovf_i.bucket),
      .pop_i(ovf_pop),
      .edit_i('0),
      .edit_payload_i('0),
      .head_valid_o(ovf_valid),
      .head_id_o(ovf_rslot),
      .head_payload_o(ovf_bucket)
  );

  swl_fifo #(
      .Depth(UpdDepth),
      .Width(UpdW)
  ) u_upd_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(upd_push),
      .in_ready_o(upd_push_ready),
      .in_data_i(upd_rd_i),
      .out_valid_o(upd_valid),
      .out_ready_i(upd_pop),
      .out_data_o(upd_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Slots with a set slot below them, by a prefix OR in log2(NB) levels
  // rather than the ripple of a subtraction
  function automatic logic [NB-1:0] above_lowest(logic [NB-1:0] slots);
    logic [NB-1:0] below;
    below = slots << 1;
    for (int unsigned span = 1; span < NB; span = span * 2) begin
      below = below | (below << span);
    end
    return slots & below;
  endfunction

  // Head context: the lowest set slot goes first
  for (genvar t = 0; t < T; t++) begin : gen_head
    primary_t rest;

    assign primary_head[t] = primary_t'(primary_payload[t]);
    always_comb begin
      rest = primary_head[t];
      rest.slots = above_lowest(primary_head[t].slots);
    end
    assign primary_single[t] = (rest.slots == '0);
    assign primary_rest[t]   = rest;
  end

  // A round whose first read was granted on arrival queues only the rest
  always_comb begin
    round_rest = round_primary;
    round_rest.slots = above_lowest(round_primary.slots);
  end

  assign round_single   = (round_rest.slots == '0);
  assign round_append   = round_take && !(fresh_go && round_single);
  assign append_primary = fresh_go ? round_rest : round_primary;

  // Grant budget
  swl_probe_sched_pace #(
      .Cost(Beats),
      .ReserveBeats(PaceReserve),
      .Period(PacePeriod)
  ) u_pace (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .grant_i(grant_valid),
      .held_i(beat_held_i),
      .normal_ok_o(pace_ok),
      .early_ok_o(pace_early_ok)
  );

  // Participants: tenants, then the update engine, which is back from idle
  // whenever its queue runs empty
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      active_q  <= '0;
    end else begin
      waiting_q <= {1'b0, tenant_waiting_i};
      active_q  <= {update_active_i, tenant_active_i};
    end
  end

  assign ar_room = (32'(ar_count) + 32'(cfg_valid_q) + 32'(hash_valid_q)) < ArDepth;

  // Slots of the round, summed as a tree
  always_comb begin
    logic [NB-1:0][ArriveW-1:0] sum;
    for (int unsigned b = 0; b < NB; b++) begin
      sum[b] = ArriveW'(round_i.slots[b]);
    end
    for (int unsigned span = 1; span < NB; span = span * 2) begin
      for (int unsigned b = 0; b + span < NB; b = b + 2 * span) begin
        sum[b] = sum[b] + sum[b+span];
      end
    end
    round_reads = sum[0];
  end

  for (genvar t = 0; t < T; t++) begin : gen_participant
    logic round_here;
    logic ovf_here;

    assign round_here = round_take && (round_tenant == ListW'(t));
    assign ovf_here = ovf_valid_i && (ovf_tenant == ListW'(t));
    assign backlogged[t] = ovf_valid[t] || primary_valid[t];
    assign hop_ready[t] = ovf_valid[t];
    assign eligible[t] = ar_room && (ovf_valid[t] || (primary_valid[t] && slot_avail_i));
    assign fresh[t] = round_here && !backlogged[t] && ar_room && slot_avail_i;
    assign weight[t] = tenant_cfg_i[t].weight;
    assign arrive[t] = (round_here ? round_reads : '0) + ArriveW'(ovf_here);
  end

  assign backlogged[UpdIdx] = upd_valid;
  assign hop_ready[UpdIdx] = 1'b0;
  assign fresh[UpdIdx] = 1'b0;
  assign eligible[UpdIdx] = ar_room && upd_valid && slot_avail_i;
  assign weight[UpdIdx] = update_weight_i;
  assign arrive[UpdIdx] = ArriveW'(upd_rd_valid_i && upd_rd_ready_o);

  swl_probe_sched_drr #(
      .N(N),
      .Cost(Cfg.beats_per_bucket),
      .DebtReads(Cfg.budget_max),
      .HopReads(Cfg.num_reads),
      .ArriveW(ArriveW)
  ) u_drr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(ar_room && pace_ok),
      .early_enable_i(ar_room && pace_early_ok),
      .waiting_i(waiting_q),
      .active_i(active_q),
      .backlogged_i(backlogged),
      .hop_ready_i(hop_ready),
      .eligible_i(eligible),
      .weight_i(weight),
      .arrive_i(arrive),
      .fresh_i(fresh),
      .grant_valid_o(grant_valid),
      .grant_o(grant),
      .fresh_go_o(fresh_go)
  );

  // Grant decode: a tenant's hops go ahead of its primaries
  for (genvar t = 0; t < T; t++) begin : gen_grant
    assign ovf_pop[t] = grant[t] && ovf_valid[t];
    assign primary_pop[t] = grant[t] && !ovf_valid[t] && primary_valid[t] && primary_single[t];
    assign primary_edit[t] = grant[t] && !ovf_valid[t] && primary_valid[t] && !primary_single[t];
  end

  assign upd_pop = grant[UpdIdx];
  assign slot_take_o = grant_valid && ((|(grant[T-1:0] & ~ovf_valid)) || grant[UpdIdx]);

  // Granted read, one-hot select
  always_comb begin
    logic any_ovf;

    granted = '0;
    any_ovf = |(grant[T-1:0] & ovf_valid);
    for (int t = 0; t < T; t++) begin
      granted.tenant = granted.tenant | ({TenantW{grant[t]}} & tenant_t'(t));
      if (grant[t] && ovf_valid[t]) begin
        granted.rslot  = granted.rslot | rslot_t'(ovf_rslot[t]);
        granted.bucket = granted.bucket | ovf_bucket[t];
      end
      if (grant[t] && primary_valid[t] && !ovf_valid[t]) begin
        granted.ctx = granted.ctx | ctx_t'(primary_ctx[t]);
        granted.family = family_e'(granted.family | primary_head[t].family);
        granted.bank = granted.bank | primary_head[t].bank;
        granted.slots = granted.slots | primary_head[t].slots;
      end
    end
    if (fresh_go) begin
      granted.ctx = round_i.ctx;
      granted.family = round_primary.family;
      granted.bank = round_primary.bank;
      granted.slots = round_primary.slots;
    end
    if (grant[UpdIdx]) begin
      granted.tenant = upd_head.tenant;
      granted.uctx   = upd_head.uctx;
      granted.bucket = upd_head.bucket;
    end
    if (!any_ovf) begin
      granted.rslot = slot_id_i;
    end
    granted.kind = grant[UpdIdx] ? KindUpdate : (any_ovf ? KindOverflow : KindPrimary);
  end

  // Configuration stage: key, owner and configuration reads
  always_comb begin
    cfg_slot = '0;
    for (int b = NB - 1; b >= 0; b--) begin
      if (cfg_q.slots[b]) begin
        cfg_slot = SlotIdxW'(b);
      end
    end
  end

  assign cfg_tenant = cfg_q.tenant[ListW-1:0];
  assign cfg_lengths = bank_cfg_i[cfg_tenant][cfg_q.bank].family[cfg_q.family].lengths;
  assign cfg_salt =
      bank_cfg_i[cfg_tenant][cfg_q.bank].family[cfg_q.family].salt[HashW-1-:BucketIdxW];
  assign cfg_table_mask = bank_cfg_i[cfg_tenant][cfg_q.bank].family[cfg_q.family].table_mask;
  assign cfg_table_base = bank_cfg_i[cfg_tenant][cfg_q.bank].family[cfg_q.family].table_base;
  assign key_re = cfg_valid_q && (cfg_q.kind == KindPrimary);
  assign owner_we = cfg_valid_q && (cfg_q.kind == KindPrimary);
  assign owner_re = cfg_valid_q && (cfg_q.kind == KindOverflow);

  always_comb begin
    hash_d = '0;
    hash_d.kind = cfg_q.kind;
    hash_d.tenant = cfg_q.tenant;
    hash_d.ctx = cfg_q.ctx;
    hash_d.slot = slot_t'(cfg_slot);
    hash_d.family = cfg_q.family;
    hash_d.length = cfg_lengths[cfg_slot];
    hash_d.rslot = cfg_q.rslot;
    hash_d.bucket = cfg_q.bucket;
    hash_d.uctx = cfg_q.uctx;
    hash_d.salt = cfg_salt;
    hash_d.table_mask = cfg_table_mask;
    hash_d.table_base = cfg_table_base;
  end

  swl_ram_1r1w #(
      .Depth(Cfg.num_ctx),
      .Width(KeyW)
  ) u_key_store (
      .clk_i(clk_i),
      .we_i(adm_valid_i),
      .waddr_i(adm_i.ctx[CtxIdW-1:0]),
      .wdata_i(adm_i.key),
      .re_i(key_re),
      .raddr_i(cfg_q.ctx[CtxIdW-1:0]),
      .rdata_o(key_rdata)
  );

  // Context and slot of each primary, for the report of its overflow hop
  swl_ram_1r1w #(
      .Depth(Cfg.num_reads),
      .Width(OwnerW)
  ) u_owner (
      .clk_i(clk_i),
      .we_i(owner_we),
      .waddr_i(cfg_q.rslot[IdW-1:0]),
      .wdata_i({cfg_q.ctx, slot_t'(cfg_slot)}),
      .re_i(owner_re),
      .raddr_i(cfg_q.rslot[IdW-1:0]),
      .rdata_o(owner_rdata)
  );

  // Hash stage: mask, hash and address
  assign owner = owner_t'(owner_rdata);
  assign masked_key = key_rdata & prefix_mask(hash_q.length);
  assign hash = h3(matrix_i, hash_input(masked_key, hash_q.length, hash_q.family));
  assign bucket_index = (hash[HashW-1-:BucketIdxW] ^ hash_q.salt) & hash_q.table_mask;
  assign primary_addr = hash_q.table_base | (addr_t'(bucket_index) << BucketShift);

  always_comb begin
    ar_in = '0;
    ar_in.id = hash_q.rslot[IdW-1:0];
    ar_in.lookup = (hash_q.kind != KindUpdate);
    ar_in.issue.tenant = hash_q.tenant;
    if (hash_q.kind == KindPrimary) begin
      ar_in.addr = primary_addr;
      ar_in.issue.ctx = hash_q.ctx;
      ar_in.issue.slot = hash_q.slot;
    end else begin
      ar_in.addr = {hash_q.bucket, BucketShift'(0)};
    end
    if (hash_q.kind == KindOverflow) begin
      ar_in.issue.ctx = owner.ctx;
      ar_in.issue.slot = owner.slot;
      ar_in.issue.overflow = 1'b1;
    end
  end

  // Slot entry, written before the AR can complete
  always_comb begin
    slot_wr_o = '0;
    slot_wr_o.tenant = hash_q.tenant;
    if (hash_q.kind == KindUpdate) begin
      slot_wr_o.is_update = 1'b1;
      slot_wr_o.uctx = hash_q.uctx;
    end else begin
      slot_wr_o.ctx = hash_q.ctx;
      slot_wr_o.family = hash_q.family;
      slot_wr_o.slot = hash_q.slot;
      slot_wr_o.length = hash_q.length;
      slot_wr_o.masked_key = masked_key;
    end
  end

  assign slot_wr_valid_o = hash_valid_q && (hash_q.kind != KindOverflow);
  assign slot_wr_id_o = hash_q.rslot;
  assign ar_push = hash_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_valid_q  <= 1'b0;
      hash_valid_q <= 1'b0;
    end else begin
      cfg_valid_q  <= grant_valid;
      hash_valid_q <= cfg_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid) begin
      cfg_q <= granted;
    end
    if (cfg_valid_q) begin
      hash_q <= hash_d;
    end
  end

  // AR queue, sized so that the grant never waits on ARREADY of the same cycle
  swl_fifo #(
      .Depth(ArDepth),
      .Width(ArEntryW)
  ) u_ar_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(ar_push),
      .in_ready_o(ar_push_ready),
      .in_data_i(ar_in),
      .out_valid_o(ar_valid),
      .out_ready_i(m_axi_arready_i),
      .out_data_o(ar_head),
      .count_o(ar_count)
  );

  assign m_axi_arvalid_o = ar_valid;
  assign m_axi_araddr_o = ar_head.addr;
  assign m_axi_arid_o = ar_head.id;
  assign issue_valid_o = ar_valid && m_axi_arready_i && ar_head.lookup;
  assign issue_o = ar_head.issue;

  // Interface checks
  `SWL_ASSERT(RoundReadyHeld, round_ready_o |=> round_ready_o)
  `SWL_ASSERT(RoundTaken, round_valid_i |-> round_ready_o)
  `SWL_ASSERT(RoundTenantInRange, round_valid_i |-> 32'(round_i.tenant) < T)
  `SWL_ASSERT(RoundHasSlots, round_valid_i |-> round_i.slots[NB-1:0] != '0)
  `SWL_ASSERT(RoundSlotsInRange, round_valid_i |-> (round_i.slots & ~SlotsUsed) == '0)
  `SWL_ASSERT(RoundCtxInRange, round_valid_i |-> 32'(round_i.ctx) < Cfg.num_ctx)
  `SWL_ASSERT(OvfTenantInRange, ovf_valid_i |-> 32'(ovf_i.tenant) < T)
  `SWL_ASSERT(OvfRslotInRange, ovf_valid_i |-> 32'(ovf_i.rslot) < Cfg.num_reads)
  `SWL_ASSERT(UpdTenantInRange, upd_rd_valid_i |-> 32'(upd_rd_i.tenant) < T)
  `SWL_ASSERT_HANDSHAKE(UpdReadStable, upd_rd_valid_i, upd_rd_ready_o, upd_rd_i)
  `SWL_ASSERT_KNOWN(RoundValidKnown, round_valid_i)
  `SWL_ASSERT_KNOWN(OvfValidKnown, ovf_valid_i)
  `SWL_ASSERT_KNOWN(SlotAvailKnown, slot_avail_i)

  // Grant and pipeline
  `SWL_ASSERT_ONEHOT0(GrantOneHot, grant)
  `SWL_ASSERT(FreshGoGranted, fresh_go |-> (grant & fresh) != '0)
  `SWL_ASSERT(TakeHasSlot, slot_take_o |-> slot_avail_i)
  `SWL_ASSERT(GrantPaced, grant_valid |-> pace_early_ok)
  `SWL_ASSERT(ArPushHasRoom, ar_push |-> ar_push_ready)
  `SWL_ASSERT(KeyNotOverwritten, !(adm_valid_i && key_re && adm_i.ctx == cfg_q.ctx))
  `SWL_ASSERT_KNOWN(GrantKnown, grant)
  `SWL_ASSERT_KNOWN(SlotWrKnown, slot_wr_valid_o ? slot_wr_o : '0)
  `SWL_ASSERT_KNOWN(ArInKnown, ar_push ? ar_in : '0)

  // AR channel and reports
  `SWL_ASSERT_KNOWN(ArValidKnown, m_axi_arvalid_o)
  `SWL_ASSERT_KNOWN(ArPayloadKnown, m_axi_arvalid_o ? {m_axi_araddr_o, m_axi_arid_o} : '0)
  `SWL_ASSERT_HANDSHAKE(ArStable, m_axi_arvalid_o, m_axi_arready_i, {m_axi_araddr_o, m_axi_arid_o})
  `SWL_ASSERT(IssueOnHandshake, issue_valid_o |-> m_axi_arvalid_o && m_axi_arready_i)

`ifndef SYNTHESIS
  // A context has one round queued at a time, and a slot one hop
  logic [  Cfg.num_ctx-1:0] ctx_queued_q;
  logic [Cfg.num_reads-1:0] hop_queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_queued_q <= '0;
      hop_queued_q <= '0;
    end else begin
      for (int t = 0; t < T; t++) begin
        if (primary_pop[t]) begin
          ctx_queued_q[primary_ctx[t]] <= 1'b0;
        end
        if (ovf_pop[t]) begin
          hop_queued_q[ovf_rslot[t]] <= 1'b0;
        end
      end
      if (round_append) begin
        ctx_queued_q[round_i.ctx[CtxIdW-1:0]] <= 1'b1;
      end
      if (ovf_valid_i) begin
        hop_queued_q[ovf_i.rslot[IdW-1:0]] <= 1'b1;
      end
    end
  end

  `SWL_ASSERT(RoundCtxNotQueued, round_valid_i |-> !ctx_queued_q[round_i.ctx[CtxIdW-1:0]])
  `SWL_ASSERT(OvfSlotNotQueued, ovf_valid_i |-> !hop_queued_q[ovf_i.rslot[IdW-1:0]])
`endif

endmodule
