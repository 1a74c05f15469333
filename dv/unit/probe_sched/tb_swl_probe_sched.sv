// Unit testbench of swl_probe_sched

module tb_swl_probe_sched #(
  parameter int Build = 0,
  parameter int Seed = 1
);
  import swl_lpm_pkg::*;

  localparam cfg_t Cfg = build_cfg(build_e'(Build));
  localparam int T = Cfg.num_tenants;
  localparam int NB = Cfg.num_banks;
  localparam int C = Cfg.num_ctx;
  localparam int R = Cfg.num_reads;
  localparam int U = Cfg.num_uctx;
  localparam int Beats = Cfg.beats_per_bucket;
  localparam int BMax = Cfg.budget_max;
  localparam int IdW = $clog2(R);
  localparam int AdmToRound = 6;
  // A round that finds its tenant idle has its first read granted on arrival
  // unless something else holds the grant, and one cycle later otherwise
  localparam int ArrivalLatency = 3;
  localparam int IdleLatency = 4;
  localparam int ArSlack = 4;
  localparam int PaceReserve = 7 + Beats;
  localparam int PaceCap = ArSlack * Beats + 1 + PaceReserve;
  localparam int DebtBound = (BMax + R) * Beats;
  localparam int OverflowGrace = 2;
  localparam int CycleLimit = 600000;
  localparam int DrainLimit = 20000;
  // Contexts of a busy tenant, few enough that its list runs empty while
  // every read it has waits at the memory, and enough to reach its share
  // when its reads are granted as they come
  localparam int NarrowCtx = 5 * C / (8 * T);
  localparam int WideCtx = 5 * C / (4 * T);
  localparam string Name = "probe_sched";

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic adm_valid;
  lookup_t adm;
  logic round_valid;
  logic round_ready;
  round_req_t round;
  logic ovf_valid;
  overflow_req_t ovf;
  logic upd_rd_valid;
  logic upd_rd_ready;
  update_read_t upd_rd;
  matrix_t matrix;
  bank_cfg_t [T-1:0][1:0] bank_cfg;
  tenant_cfg_t [T-1:0] tenant_cfg;
  weight_t update_weight;
  logic [T-1:0] tenant_waiting;
  logic [T-1:0] tenant_active;
  logic update_active;
  logic slot_avail;
  rslot_t slot_id;
  logic slot_take;
  logic slot_wr_valid;
  rslot_t slot_wr_id;
  rslot_entry_t slot_wr;
  logic arvalid;
  logic arready;
  logic beat_held = 1'b0;
  int held_pct = 0;
  addr_t araddr;
  logic [IdW-1:0] arid;
  logic issue_valid;
  issue_t issue;

  swl_probe_sched #(.Cfg(Cfg)) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .adm_valid_i(adm_valid),
    .adm_i(adm),
    .round_valid_i(round_valid),
    .round_ready_o(round_ready),
    .round_i(round),
    .ovf_valid_i(ovf_valid),
    .ovf_i(ovf),
    .upd_rd_valid_i(upd_rd_valid),
    .upd_rd_ready_o(upd_rd_ready),
    .upd_rd_i(upd_rd),
    .matrix_i(matrix),
    .bank_cfg_i(bank_cfg),
    .tenant_cfg_i(tenant_cfg),
    .update_weight_i(update_weight),
    .tenant_waiting_i(tenant_waiting),
    .tenant_active_i(tenant_active),
    .update_active_i(update_active),
    .beat_held_i(beat_held),
    .slot_avail_i(slot_avail),
    .slot_id_i(slot_id),
    .slot_take_o(slot_take),
    .slot_wr_valid_o(slot_wr_valid),
    .slot_wr_id_o(slot_wr_id),
    .slot_wr_o(slot_wr),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arready_i(arready),
    .m_axi_araddr_o(araddr),
    .m_axi_arid_o(arid),
    .issue_valid_o(issue_valid),
    .issue_o(issue)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"

  function automatic logic [63:0] rand64();
    return {rand32(), rand32()};
  endfunction


  // Model records
  class Context;
    int ctx;
    int tenant;
    bit bank;
    bit family;
    key_t key;
    int valid_slots;
    int outstanding;
    int rounds;
    int top_slot;
  endclass

  class Read;
    Context owner;
    int slot;
    int accept_cycle;
    bit first_in_round;
    int place_in_round;
    bit idle_at_accept;
    bit [MaxTenants-1:0] rivals;
  endclass

  typedef struct {
    Context owner;
    logic [MaxBanks-1:0] slots;
    int ready_cycle;
  } round_t;

  typedef struct {
    int due;
    int rslot;
  } return_t;

  typedef struct {
    int rslot;
    int tenant;
    bucket_idx_t bucket;
    int cycle;
  } hop_t;

  typedef enum int {
    SlotFree,
    SlotTaken,
    SlotPrimary,
    SlotOverflow,
    SlotUpdate
  } slot_state_e;

  // Phase settings
  typedef struct {
    int arready_pct;
    int stall_pct;
    int stall_max;
    int hop_pct;
    int hop_only;
    int lat_min;
    int lat_max;
    int pool_limit;
    int upd_pct;
    int new_pct;
    int max_round;
    int second_round_pct;
    int backlog_target;
    logic [MaxTenants-1:0] backlogged;
  } phase_t;

  phase_t ph;
  bit feeding;
  int round_min = 1;

  // Per tenant, 0 for none: contexts held at most, and reads in a round
  int ctx_limit[T];
  int round_cap[T];

  Context ctxs[C];
  int free_ctx[$];
  Read tenant_q[T][$];
  round_t round_q[$];
  lookup_t adm_q[$];
  bit round_held;
  bit trace;
  bit upd_held;

  // Tracker
  int free_slots[$];
  int slot_head = -1;
  int slots_in_use;
  slot_state_e slot_state[R];
  Read slot_read[R];
  int slot_uctx[R];
  bit slot_written[R];
  int slot_take_cycle[R];
  rslot_entry_t slot_entry[R];
  bit slot_hops[R];
  return_t returns[$];
  hop_t hop_out[$];
  hop_t hop_pending[R];
  bit hop_is_pending[R];
  int hops_of_tenant[T];
  int hop_since[T];

  // Update participant
  update_read_t upd_expected[$];
  int upd_next_uctx;
  int update_slots;

  // Contexts held per tenant, and whether its lookups waited ahead of the
  // scheduler in the last cycle. A backlogged tenant always has lookups
  // waiting, so it is never back from idle.
  int held_ctx[T];
  bit waiting_seen[T];

  // AXI subordinate
  int stall_left;
  logic prev_arvalid;
  logic prev_arready;
  addr_t prev_araddr;
  logic [IdW-1:0] prev_arid;
  int ar_first_cycle;

  // Measurements
  longint beats_of[T];
  longint update_beats;
  int pace_tokens = PaceCap;
  int lowest_deficit;
  longint measured_cycles;
  longint measured_ars;
  bit measuring;
  int max_idle_latency;
  int idle_checks;
  int hop_without_slot;
  int round_ready_low;
  int ar_count;
  int sparse_latency[$];
  int round_reads_checked;
  int worst_round_wait;
  bit check_round_pace;
  int latency_bound;
  int worst_early_wait;
  int worst_early_rivals;
  bit check_idle_latency;

  function automatic int quantum(int t);
    return (tenant_cfg[t].weight == 0) ? 1 : int'(tenant_cfg[t].weight);
  endfunction

  // Address of a primary from the package hash
  function automatic addr_t primary_addr(Context c, int slot);
    family_cfg_t f = bank_cfg[c.tenant][c.bank].family[c.family];
    len_t length = f.lengths[slot];
    key_t masked = c.key & prefix_mask(length);
    hash_t h = h3(matrix, hash_input(masked, length, family_e'(c.family))) ^ f.salt;
    bucket_idx_t index = h[63:30] & f.table_mask;
    return f.table_base | {index, 6'b0};
  endfunction

  function automatic string entry_text(rslot_entry_t e);
    return $sformatf("{upd %0b uctx %0d ctx %0d tenant %0d family %0d slot %0d length %0d key %h}",
                     e.is_update, e.uctx, e.ctx, e.tenant, e.family, e.slot, e.length, e.masked_key);
  endfunction

  function automatic rslot_entry_t primary_entry(Context c, int slot);
    rslot_entry_t e = '0;
    len_t length = bank_cfg[c.tenant][c.bank].family[c.family].lengths[slot];
    e.ctx = ctx_t'(c.ctx);
    e.tenant = tenant_t'(c.tenant);
    e.family = family_e'(c.family);
    e.slot = slot_t'(slot);
    e.length = length;
    e.masked_key = c.key & prefix_mask(length);
    return e;
  endfunction

  // Configuration
  task automatic configure();
    for (int i = 0; i < int'(MatrixRows); i++) matrix[i] = rand64();
    for (int t = 0; t < T; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].enable = 1'b1;
      tenant_cfg[t].active_bank = 1'(rand32());
      tenant_cfg[t].weight = 8'd1;
      tenant_cfg[t].window_base = '0;
      tenant_cfg[t].window_mask = '1;
      for (int b = 0; b < 2; b++) begin
        bank_cfg[t][b] = '0;
        bank_cfg[t][b].budget = budget_t'(urange(1, BMax));
        for (int f = 0; f < 2; f++) begin
          int max_length = (f == 0) ? 32 : 128;
          int count = urange(1, NB);
          int pool[$];
          int lengths[$];
          int table_log2 = chance(10) ? urange(0, 34) : urange(8, 34);
          for (int l = 0; l <= max_length; l++) pool.push_back(l);
          repeat (count) begin
            int pick = urange(0, pool.size() - 1);
            lengths.push_back(pool[pick]);
            pool.delete(pick);
          end
          lengths.rsort();
          for (int s = 0; s < MaxBanks; s++) begin
            bank_cfg[t][b].family[f].lengths[s] = (s < count) ? len_t'(lengths[s]) : LenUnused;
            bank_cfg[t][b].family[f].slot_valid[s] = s < count;
          end
          bank_cfg[t][b].family[f].table_mask = bucket_idx_t'((64'd1 << table_log2) - 1);
          bank_cfg[t][b].family[f].table_base =
            addr_t'(rand64()) & ~addr_t'((64'd1 << (table_log2 + 6)) - 1);
          bank_cfg[t][b].family[f].salt = rand64();
          bank_cfg[t][b].family[f].region_base = word_t'(rand32());
          bank_cfg[t][b].family[f].region_mask = '1;
        end
      end
    end
    update_weight = 8'd4;
  endtask

  function automatic int valid_slots(int t, int b, int f);
    int n = 0;
    for (int s = 0; s < NB; s++) begin
      if (bank_cfg[t][b].family[f].lengths[s] != LenUnused) n++;
    end
    return n;
  endfunction

  // Reads of a tenant that wait for issue, here or in the DUT
  function automatic int queued_reads(int t);
    int n = tenant_q[t].size();
    foreach (round_q[i]) if (round_q[i].owner.tenant == t) n += $countones(round_q[i].slots);
    return n;
  endfunction

  function automatic void new_round(Context c, int ready_cycle);
    round_t r;
    int count = urange(round_min, (round_cap[c.tenant] > 0) ? round_cap[c.tenant] : ph.max_round);
    r.owner = c;
    r.slots = '0;
    r.ready_cycle = ready_cycle;
    for (int s = c.top_slot + 1; s < c.valid_slots && count > 0; s++) begin
      if (chance(60) || c.valid_slots - s <= count) begin
        r.slots[s] = 1'b1;
        c.top_slot = s;
        count--;
      end
    end
    c.rounds++;
    round_q.push_back(r);
  endfunction

  function automatic bit new_context(int t);
    Context c;
    lookup_t a = '0;
    int pick;
    if (free_ctx.size() == 0) return 1'b0;
    pick = urange(0, free_ctx.size() - 1);
    c = new();
    c.ctx = free_ctx[pick];
    free_ctx.delete(pick);
    c.tenant = t;
    held_ctx[t]++;
    c.bank = 1'(rand32());
    c.family = 1'(rand32());
    c.key = {rand64(), rand64()};
    if (!c.family) c.key[95:0] = '0;
    c.valid_slots = valid_slots(t, c.bank, c.family);
    c.top_slot = -1;
    ctxs[c.ctx] = c;
    a.ctx = ctx_t'(c.ctx);
    a.tenant = tenant_t'(t);
    a.family = family_e'(c.family);
    a.bank = c.bank;
    a.enabled = 1'b1;
    a.tag = tag_t'(rand32());
    a.key = c.key;
    adm_q.push_back(a);
    new_round(c, cycle + adm_q.size() + AdmToRound);
    return 1'b1;
  endfunction

  function automatic void read_done(Context c);
    c.outstanding--;
    if (c.outstanding == 0 && !round_pending(c)) begin
      if (feeding && c.top_slot + 1 < c.valid_slots && chance(ph.second_round_pct)) begin
        new_round(c, cycle + 1);
      end else begin
        ctxs[c.ctx] = null;
        held_ctx[c.tenant]--;
        free_ctx.push_back(c.ctx);
      end
    end
  endfunction

  // Other tenants with reads accepted while idle and not yet issued
  function automatic bit [MaxTenants-1:0] early_tenants(int t);
    bit [MaxTenants-1:0] mask = '0;
    for (int u = 0; u < T; u++) begin
      foreach (tenant_q[u][i]) begin
        if (u != t && tenant_q[u][i].idle_at_accept) mask[u] = 1'b1;
      end
    end
    return mask;
  endfunction

  // A tenant back from idle competes with every first read still waiting
  function automatic void add_rival(int t);
    for (int u = 0; u < T; u++) begin
      foreach (tenant_q[u][i]) begin
        if (u != t && tenant_q[u][i].idle_at_accept) begin
          tenant_q[u][i].rivals[t] = 1'b1;
        end
      end
    end
  endfunction

  function automatic bit round_pending(Context c);
    foreach (round_q[i]) if (round_q[i].owner == c) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void free_slot(int s);
    slot_state[s] = SlotFree;
    slot_written[s] = 1'b0;
    slot_read[s] = null;
    slots_in_use--;
    free_slots.push_back(s);
  endfunction

  // Drive: inputs of this cycle
  task automatic drive();
    int pick;
    int best;

    adm_valid = 1'b0;
    adm = '0;
    ovf_valid = 1'b0;
    ovf = '0;

    // New lookups: backlogged tenants first, then random ones
    if (feeding) begin
      best = -1;
      for (int t = 0; t < T; t++) begin
        if (ph.backlogged[t] && queued_reads(t) < ph.backlog_target &&
            (ctx_limit[t] == 0 || held_ctx[t] < ctx_limit[t]) && (best < 0 || queued_reads(t) < queued_reads(best))) best = t;
      end
      if (best >= 0) void'(new_context(best));
      else if (chance(ph.new_pct)) void'(new_context(urange(0, T - 1)));
    end
    if (adm_q.size() > 0) begin
      adm_valid = 1'b1;
      adm = adm_q.pop_front();
    end

    // Rounds, held until ready
    if (!round_held) begin
      round_valid = 1'b0;
      round = '0;
      if (round_q.size() > 0 && round_q[0].ready_cycle <= cycle) begin
        round_valid = 1'b1;
        round.ctx = ctx_t'(round_q[0].owner.ctx);
        round.tenant = tenant_t'(round_q[0].owner.tenant);
        round.family = family_e'(round_q[0].owner.family);
        round.bank = round_q[0].owner.bank;
        round.slots = round_q[0].slots;
      end
    end

    // Tracker returns: a primary may hop once, then its slot is freed
    for (int i = 0; i < returns.size(); i++) begin
      if (returns[i].due <= cycle) begin
        int s = returns[i].rslot;
        returns.delete(i);
        i--;
        if (slot_state[s] == SlotPrimary && slot_hops[s]) begin
          hop_out.push_back('{rslot: s, tenant: slot_read[s].owner.tenant,
                              bucket: bucket_idx_t'(rand64()), cycle: 0});
        end else begin
          Read r = slot_read[s];
          if (slot_state[s] == SlotUpdate) update_slots--;
          free_slot(s);
          if (r != null) read_done(r.owner);
        end
      end
    end
    if (hop_out.size() > 0) begin
      hop_t h = hop_out.pop_front();
      ovf_valid = 1'b1;
      ovf.rslot = rslot_t'(h.rslot);
      ovf.tenant = tenant_t'(h.tenant);
      ovf.bucket = h.bucket;
    end

    // Free slot held at the tracker output until taken
    if (slot_head < 0 && free_slots.size() > 0 && slots_in_use < ph.pool_limit) begin
      pick = urange(0, free_slots.size() - 1);
      slot_head = free_slots[pick];
      free_slots.delete(pick);
    end
    slot_avail = slot_head >= 0;
    slot_id = slot_avail ? rslot_t'(slot_head) : rslot_t'(rand32());

    // Update reads, held until ready
    if (!upd_held) begin
      upd_rd_valid = 1'b0;
      if (feeding && chance(ph.upd_pct)) begin
        upd_rd_valid = 1'b1;
        upd_rd.uctx = uctx_t'(upd_next_uctx);
        upd_rd.tenant = tenant_t'(urange(0, T - 1));
        upd_rd.bucket = bucket_idx_t'(rand64());
        upd_next_uctx = (upd_next_uctx + 1) % U;
      end
    end

    for (int t = 0; t < T; t++) begin
      tenant_waiting[t] = feeding && ph.backlogged[t];
      tenant_active[t]  = tenant_waiting[t] || held_ctx[t] > 0;
    end
    update_active = upd_rd_valid || upd_expected.size() > 0 || update_slots > 0;

    // AR ready with random gaps and long stalls
    if (stall_left > 0) stall_left--;
    else if (chance(ph.stall_pct)) stall_left = urange(1, ph.stall_max);
    arready = stall_left == 0 && chance(ph.arready_pct);

    // R beats held back by the decision path
    beat_held = chance(held_pct);
  endtask

  // Sample: inputs and outputs of this cycle
  task automatic sample();
    bit handshake = arvalid && arready;

    if (!round_ready) round_ready_low++;
    // +trace prints every cycle
    if (trace) begin
      $display("[%0d] round %0b/%0b ctx %0d | slot %0b %0d take %0b | write %0b %0d ctx %0d slot %0d",
               cycle, round_valid, round_ready, round.ctx, slot_avail, slot_id, slot_take,
               slot_wr_valid, slot_wr_id, slot_wr.ctx, slot_wr.slot);
      $display("[%0d] ar %0b/%0b id %0d %h | issue %0b ctx %0d slot %0d overflow %0b", cycle,
               arvalid, arready, arid, araddr, issue_valid, issue.ctx, issue.slot, issue.overflow);
      if (ovf_valid) begin
        $display("[%0d] hop rslot %0d tenant %0d bucket %h", cycle, ovf.rslot, ovf.tenant, ovf.bucket);
      end
    end

    // Round handshake
    if (round_valid && round_ready) begin
      round_t r = round_q.pop_front();
      Context c = r.owner;
      bit idle = !waiting_seen[c.tenant] && tenant_q[c.tenant].size() == 0 &&
          hops_of_tenant[c.tenant] == 0 && slot_avail;
      bit first = 1'b1;
      int place = 0;
      for (int s = 0; s < MaxBanks; s++) begin
        if (r.slots[s]) begin
          Read rd = new();
          rd.owner = c;
          rd.slot = s;
          rd.accept_cycle = cycle;
          rd.first_in_round = first;
          rd.place_in_round = place;
          rd.idle_at_accept = idle;
          if (idle) rd.rivals = early_tenants(c.tenant);
          first = 1'b0;
          place++;
          tenant_q[c.tenant].push_back(rd);
          c.outstanding++;
        end
      end
      if (idle) add_rival(c.tenant);
      round_held = 1'b0;
    end else begin
      round_held = round_valid;
    end

    // Overflow hop requests
    if (ovf_valid) begin
      int s = int'(ovf.rslot);
      hop_pending[s] = '{rslot: s, tenant: int'(ovf.tenant), bucket: ovf.bucket, cycle: cycle};
      hop_is_pending[s] = 1'b1;
      if (hops_of_tenant[ovf.tenant] == 0) hop_since[ovf.tenant] = cycle;
      hops_of_tenant[ovf.tenant]++;
    end

    if (upd_rd_valid && upd_rd_ready) upd_expected.push_back(upd_rd);
    upd_held = upd_rd_valid && !upd_rd_ready;

    // Slot table writes
    if (slot_wr_valid) begin
      int s = int'(slot_wr_id);
      check(s < R && (slot_state[s] == SlotTaken || s == slot_head), "slot write to a slot taken",
            $sformatf("write to slot %0d, which is %s", s,
                      s < R ? slot_state[s].name() : "out of range"));
      if (s < R) begin
        slot_written[s] = 1'b1;
        slot_entry[s] = slot_wr;
      end
    end

    // Slot taken from the tracker, a pop of its free list
    if (slot_take) begin
      check(slot_avail, "slot taken only when offered", "slot_take while no slot is offered");
      if (slot_avail) begin
        slot_state[slot_head] = SlotTaken;
        slot_take_cycle[slot_head] = cycle;
        slot_head = -1;
        slots_in_use++;
      end
    end

    // AR channel
    if (prev_arvalid && !prev_arready) begin
      check(arvalid && araddr == prev_araddr && arid == prev_arid, "AR stable until ready",
            $sformatf("AR id %0d addr %h dropped or changed", prev_arid, prev_araddr));
    end
    if (arvalid && !(prev_arvalid && !prev_arready)) ar_first_cycle = cycle;
    if (handshake) begin
      ar_count++;
      if (!issue_valid) handshake_update();
      else if (issue.overflow) handshake_overflow();
      else handshake_primary();
    end else begin
      check(!issue_valid, "issue only at an AR handshake", "issue_valid without a handshake");
    end

    // R channel budget: one beat a cycle, plus the reads that the AR queue
    // and both stages may release at once after a stall, the beat banked in
    // the normal budget and the reserve of early grants
    if (!beat_held) pace_tokens = (pace_tokens + 1 > PaceCap) ? PaceCap : pace_tokens + 1;
    if (handshake) pace_tokens -= Beats;
    check(pace_tokens >= 0, "reads paced to the R channel",
          $sformatf("AR handshakes ahead of the R channel by %0d beats", -pace_tokens));
    if (pace_tokens < 0) pace_tokens = 0;

    for (int p = 0; p <= T; p++) begin
      int deficit = int'(dut.u_drr.deficit_q[p]);
      if (deficit < lowest_deficit) lowest_deficit = deficit;
    end

    if (measuring) begin
      measured_cycles++;
      if (handshake) measured_ars++;
    end

    for (int t = 0; t < T; t++) waiting_seen[t] = tenant_waiting[t];

    prev_arvalid = arvalid;
    prev_arready = arready;
    prev_araddr = araddr;
    prev_arid = arid;
  endtask

  // The ARID of a primary or update read must be a slot the scheduler took and has not used
  function automatic bit use_slot(int s, slot_state_e state);
    bit ok = slot_state[s] == SlotTaken;
    check(ok, "no read without a free slot taken",
          $sformatf("ARID %0d is %s, not a slot taken for this read", s, slot_state[s].name()));
    if (ok) slot_state[s] = state;
    return ok;
  endfunction

  task automatic handshake_primary();
    int t = int'(issue.tenant);
    int index = -1;
    Read rd;
    int s = int'(arid);
    rslot_entry_t expected;
    int latency;

    foreach (tenant_q[t][i]) begin
      if (tenant_q[t][i].owner.ctx == int'(issue.ctx) && tenant_q[t][i].slot == int'(issue.slot)) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      fail("primary issued was requested",
           $sformatf("primary ctx %0d tenant %0d slot %0d was not requested", issue.ctx, t, issue.slot));
      return;
    end
    rd = tenant_q[t][index];
    check(index == 0, "primaries in request order, lowest slot first",
          $sformatf("tenant %0d issued ctx %0d slot %0d ahead of ctx %0d slot %0d", t, issue.ctx,
                    issue.slot, tenant_q[t][0].owner.ctx, tenant_q[t][0].slot));
    tenant_q[t].delete(index);

    check(araddr == primary_addr(rd.owner, rd.slot), "primary ARADDR",
          $sformatf("ctx %0d slot %0d: ARADDR %h, expected %h", rd.owner.ctx, rd.slot, araddr,
                    primary_addr(rd.owner, rd.slot)));
    check(!issue.overflow, "issue report of a primary", "overflow bit set");
    // A primary whose slot was taken before the hop arrived was already on its way
    if (hops_of_tenant[t] > 0 && s < R) begin
      check(slot_take_cycle[s] <= hop_since[t] + OverflowGrace, "overflow hops ahead of primaries",
            $sformatf("tenant %0d primary took its slot in cycle %0d, hop waiting since cycle %0d", t,
                      slot_take_cycle[s], hop_since[t]));
    end
    if (use_slot(s, SlotPrimary)) begin
      expected = primary_entry(rd.owner, rd.slot);
      check(slot_written[s] && slot_entry[s].is_update == 1'b0 &&
            slot_entry[s].ctx == expected.ctx && slot_entry[s].tenant == expected.tenant &&
            slot_entry[s].family == expected.family && slot_entry[s].slot == expected.slot &&
            slot_entry[s].length == expected.length && slot_entry[s].masked_key == expected.masked_key,
            "slot entry written by the handshake",
            $sformatf("slot %0d: written %0b, entry %s, expected %s", s, slot_written[s],
                      entry_text(slot_entry[s]), entry_text(expected)));
      slot_read[s] = rd;
      slot_hops[s] = (ph.hop_only < 0 || ph.hop_only == t) && chance(ph.hop_pct);
      returns.push_back('{due: cycle + urange(ph.lat_min, ph.lat_max), rslot: s});
    end
    if (measuring) beats_of[t] += Beats;

    if (rd.first_in_round && rd.idle_at_accept) begin
      latency = ar_first_cycle - rd.accept_cycle;
      if (latency > max_idle_latency) max_idle_latency = latency;
      if (t == 0 && ph.backlogged != 0) sparse_latency.push_back(latency);
      if (check_idle_latency && (ph.backlogged == 0 || t == 0)) begin
        // Every other participant served early may go once before this one
        int bound = latency_bound + Beats * $countones(rd.rivals);
        idle_checks++;
        if (latency - IdleLatency > worst_early_wait) begin
          worst_early_wait = latency - IdleLatency;
          worst_early_rivals = $countones(rd.rivals);
        end
        check(latency <= bound, "idle tenant round to ARVALID",
              $sformatf("tenant %0d ctx %0d: round accepted in cycle %0d, ARVALID in cycle %0d, %0d rivals",
                        t, rd.owner.ctx, rd.accept_cycle, ar_first_cycle, $countones(rd.rivals)));
      end
    end

    // Later reads of a round back from idle follow one a cycle while the
    // reserve lasts, and every other participant served early may go once
    // per read. The normal budget misses at most one beat in those cycles.
    if (check_round_pace && t == 0 && rd.idle_at_accept && !rd.first_in_round &&
        (rd.place_in_round + 1) * (Beats - 1) <= PaceReserve - 1) begin
      int place = rd.place_in_round;
      latency = ar_first_cycle - rd.accept_cycle;
      round_reads_checked++;
      if (latency - IdleLatency - place > worst_round_wait) worst_round_wait = latency - IdleLatency - place;
      check(latency <= IdleLatency + place + Beats * $countones(rd.rivals) * (place + 1),
            "idle round one read a cycle",
            $sformatf("tenant %0d ctx %0d: read %0d of its round accepted in cycle %0d, ARVALID in cycle %0d, %0d rivals",
                      t, rd.owner.ctx, place, rd.accept_cycle, ar_first_cycle, $countones(rd.rivals)));
    end
  endtask

  task automatic handshake_overflow();
    int s = int'(arid);
    hop_t h;
    Read rd;
    if (s >= R || !hop_is_pending[s]) begin
      fail("overflow issued was requested", $sformatf("overflow with ARID %0d was not requested", s));
      return;
    end
    h = hop_pending[s];
    rd = slot_read[s];
    hop_is_pending[s] = 1'b0;
    hops_of_tenant[h.tenant]--;
    // The next waiting hop of the tenant starts its grace period now
    if (hops_of_tenant[h.tenant] > 0) hop_since[h.tenant] = cycle;
    check(araddr == {h.bucket, 6'b0}, "overflow ARADDR",
          $sformatf("rslot %0d: ARADDR %h, expected %h", s, araddr, {h.bucket, 6'b0}));
    check(int'(issue.tenant) == h.tenant && int'(issue.ctx) == rd.owner.ctx &&
          int'(issue.slot) == rd.slot, "issue report of an overflow",
          $sformatf("rslot %0d: issue %p, expected ctx %0d tenant %0d slot %0d", s, issue,
                    rd.owner.ctx, h.tenant, rd.slot));
    if (!slot_avail) hop_without_slot++;
    slot_state[s] = SlotOverflow;
    returns.push_back('{due: cycle + urange(ph.lat_min, ph.lat_max), rslot: s});
    if (measuring) beats_of[h.tenant] += Beats;
  endtask

  task automatic handshake_update();
    update_read_t u;
    int s = int'(arid);
    if (upd_expected.size() == 0) begin
      fail("AR without an issue report is an update read",
           $sformatf("AR id %0d addr %h with no issue report and no update read waiting", arid, araddr));
      return;
    end
    u = upd_expected.pop_front();
    if (measuring) update_beats += Beats;
    check(araddr == {u.bucket, 6'b0}, "update ARADDR",
          $sformatf("uctx %0d: ARADDR %h, expected %h", u.uctx, araddr, {u.bucket, 6'b0}));
    if (use_slot(s, SlotUpdate)) begin
      check(slot_written[s] && slot_entry[s].is_update && slot_entry[s].uctx == u.uctx,
            "update slot entry", $sformatf("slot %0d: written %0b, entry %s, uctx %0d", s,
                                           slot_written[s], entry_text(slot_entry[s]), u.uctx));
      slot_read[s] = null;
      update_slots++;
      returns.push_back('{due: cycle + urange(ph.lat_min, ph.lat_max), rslot: s});
    end
  endtask

  function automatic bit quiet();
    if (round_q.size() > 0 || adm_q.size() > 0 || hop_out.size() > 0 || returns.size() > 0) return 1'b0;
    if (upd_expected.size() > 0 || upd_rd_valid || slots_in_use > 0) return 1'b0;
    for (int t = 0; t < T; t++) if (tenant_q[t].size() > 0) return 1'b0;
    return free_ctx.size() == C;
  endfunction

  function automatic void dump();
    int states[slot_state_e];
    foreach (slot_state[s]) begin
      if (!states.exists(slot_state[s])) states[slot_state[s]] = 0;
      states[slot_state[s]]++;
    end
    foreach (states[k]) $display("  slots %s: %0d", k.name(), states[k]);
    for (int t = 0; t < T; t++) begin
      if (tenant_q[t].size() > 0 || hops_of_tenant[t] > 0) begin
        $display("  tenant %0d: %0d primaries, %0d hops waiting", t, tenant_q[t].size(), hops_of_tenant[t]);
      end
    end
    $display("  rounds %0d, hop requests %0d, returns %0d, update reads %0d, slot offered %0d",
             round_q.size(), hop_out.size(), returns.size(), upd_expected.size(), slot_head);
    foreach (returns[i]) begin
      $display("  return of slot %0d due in cycle %0d (%s)", returns[i].rslot, returns[i].due,
               slot_state[returns[i].rslot].name());
    end
  endfunction

  task automatic drain(string label);
    int start = cycle;
    feeding = 1'b0;
    ph.pool_limit = R;
    ph.arready_pct = 100;
    ph.stall_pct = 0;
    stall_left = 0;
    while (!quiet() && cycle - start < DrainLimit) step();
    check(quiet(), "every read issued and returned",
          $sformatf("%s: reads still waiting after %0d cycles of drain", label, DrainLimit));
    if (!quiet()) dump();
    foreach (slot_state[s]) begin
      if (slot_state[s] == SlotTaken) begin
        fail("no slot held after the drain", $sformatf("%s: slot %0d taken, never used", label, s));
      end
    end
    repeat (20) step();
  endtask

  // +phase=NAME runs one phase only
  function automatic bit phase_on(string name);
    string only;
    if (!$value$plusargs("phase=%s", only)) return 1'b1;
    return only == name;
  endfunction

  task automatic finish();
    string name = Name;
    void'($value$plusargs("name=%s", name));
    $display("ARs %0d, hops issued with no free slot %0d, cycles with round_ready low %0d",
             ar_count, hop_without_slot, round_ready_low);
    $display("largest round to ARVALID latency of an idle tenant %0d (%0d checked)",
             max_idle_latency, idle_checks);
    $display("largest early wait beyond the fixed path %0d cycles, with %0d rivals",
             worst_early_wait, worst_early_rivals);
    check(-lowest_deficit <= DebtBound, "debt within its bound",
          $sformatf("deficit reached %0d, bound -%0d", lowest_deficit, DebtBound));
    $display("largest debt %0d beats, bound %0d", -lowest_deficit, DebtBound);
    close_checks(name);
  endtask

  task automatic measure(int cycles);
    for (int t = 0; t < T; t++) beats_of[t] = 0;
    update_beats = 0;
    measured_cycles = 0;
    measured_ars = 0;
    measuring = 1'b1;
    repeat (cycles) step();
    measuring = 1'b0;
  endtask

  // Beat share of every tenant, and of the update engine when it takes part
  task automatic check_shares(string label, bit with_update, bit full_rate);
    longint all_beats = with_update ? update_beats : 0;
    int quanta = with_update ? ((update_weight == 0) ? 1 : int'(update_weight)) : 0;
    real share;
    real expected;
    for (int t = 0; t < T; t++) begin
      all_beats += beats_of[t];
      quanta += quantum(t);
    end
    for (int t = 0; t < T; t++) begin
      share = real'(beats_of[t]) / real'(all_beats);
      expected = real'(quantum(t)) / real'(quanta);
      check(share >= expected * 0.95 && share <= expected * 1.05, "DRR share within 5%",
            $sformatf("%s: tenant %0d weight %0d: share %.4f, expected %.4f", label, t,
                      tenant_cfg[t].weight, share, expected));
      $display("%s: tenant %0d weight %0d share %.4f expected %.4f", label, t,
               tenant_cfg[t].weight, share, expected);
    end
    if (with_update) begin
      share = real'(update_beats) / real'(all_beats);
      expected = real'((update_weight == 0) ? 1 : int'(update_weight)) / real'(quanta);
      check(share >= expected * 0.95 && share <= expected * 1.05, "update share within 5%",
            $sformatf("%s: update share %.4f, expected %.4f", label, share, expected));
      $display("%s: update weight %0d share %.4f expected %.4f", label, update_weight, share,
               expected);
    end
    if (full_rate) begin
      // Normal grants run at 15/16 of the R channel's beats
      check(measured_ars * Beats * 1600 >= measured_cycles * 98 * 15, "reads at the grant rate",
            $sformatf("%s: %0d ARs of %0d beats in %0d cycles", label, measured_ars, Beats,
                      measured_cycles));
    end
    $display("%s: %0d ARs in %0d cycles", label, measured_ars, measured_cycles);
  endtask

  task automatic set_weights(int mode);
    for (int t = 0; t < T; t++) begin
      case (mode)
        0: tenant_cfg[t].weight = weight_t'(urange(0, 20));
        1: tenant_cfg[t].weight = (t % 3 == 0) ? 8'd1 : (t % 3 == 1) ? 8'd4 : 8'd16;
        default: tenant_cfg[t].weight = 8'd16;
      endcase
    end
  endtask

  initial begin
    int seed;
    phase_t p;
    int start;
    real total;
    real share;
    real expected;
    longint all_beats;
    int quanta;
    int lowest_before;

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    trace = $test$plusargs("trace");
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());
    for (int c = 0; c < C; c++) free_ctx.push_back(c);
    for (int s = 0; s < R; s++) free_slots.push_back(s);

    adm_valid = 1'b0;
    adm = '0;
    round_valid = 1'b0;
    round = '0;
    ovf_valid = 1'b0;
    ovf = '0;
    upd_rd_valid = 1'b0;
    upd_rd = '0;
    tenant_waiting = '0;
    tenant_active = '0;
    update_active = 1'b0;
    slot_avail = 1'b0;
    slot_id = '0;
    arready = 1'b0;
    configure();
    set_weights(0);

    // Reset
    repeat (5) @(negedge clk);
    check(!arvalid && !issue_valid && !slot_take && !slot_wr_valid, "outputs low in reset",
          "a valid output is high during reset");
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    #1;
    check(round_ready === 1'b1, "round_ready high after reset", "round_ready low after reset");
    running = 1'b1;

    // Lone rounds of idle tenants: the fixed path to ARVALID
    p = '{arready_pct: 100, stall_pct: 0, stall_max: 1, hop_pct: 0, hop_only: -1,
          lat_min: 20, lat_max: 80,
          pool_limit: R, upd_pct: 0, new_pct: 0, max_round: 4, second_round_pct: 0,
          backlog_target: 0, backlogged: '0};
    if (phase_on("latency")) begin
      ph = p;
      feeding = 1'b1;
      check_idle_latency = 1'b1;
      latency_bound = ArrivalLatency;
      repeat (200) begin
        void'(new_context(urange(0, T - 1)));
        repeat (30) step();
      end
      check_idle_latency = 1'b0;
      drain("latency");
    end

    // Random traffic: backpressure, long AR stalls, hops, update reads
    p = '{arready_pct: 75, stall_pct: 1, stall_max: 600, hop_pct: 30, hop_only: -1,
          lat_min: 10, lat_max: 300,
          pool_limit: R, upd_pct: 3, new_pct: 40, max_round: BMax, second_round_pct: 30,
          backlog_target: 0, backlogged: '0};
    if (phase_on("random")) begin
      set_weights(0);
      ph = p;
      feeding = 1'b1;
      held_pct = 10;
      repeat (40000) begin
        step();
        if (cycle % 5000 == 0) ph.pool_limit = chance(50) ? urange(2, 16) : R;
      end
      held_pct = 0;
      drain("random");
    end

    // A tiny slot pool with every primary hopping: hops must not wait for slots
    p = '{arready_pct: 90, stall_pct: 0, stall_max: 1, hop_pct: 100, hop_only: -1,
          lat_min: 5, lat_max: 60,
          pool_limit: 4, upd_pct: 1, new_pct: 3, max_round: 3, second_round_pct: 20,
          backlog_target: 0, backlogged: '0};
    if (phase_on("exhaust")) begin
      ph = p;
      feeding = 1'b1;
      repeat (8000) step();
      drain("exhaust");
      check(hop_without_slot > 0, "hops issued with no free slot",
            "no hop was issued while the slot pool was empty");
    end

    // Every tenant backlogged with weights of 1, 4 and 16: shares and rate
    p = '{arready_pct: 100, stall_pct: 0, stall_max: 1, hop_pct: 0, hop_only: -1,
          lat_min: 40, lat_max: 120,
          pool_limit: R, upd_pct: 0, new_pct: 0, max_round: 4, second_round_pct: 0,
          backlog_target: 40, backlogged: '1};
    if (phase_on("fairness")) begin
      set_weights(1);
      ph = p;
      feeding = 1'b1;
      repeat (3000) step();
      measure(30000);
      check_shares("fairness", 1'b0, 1'b1);
      drain("fairness");
    end

    // A lightly loaded tenant among backlogged ones must not collect debt
    p = '{arready_pct: 100, stall_pct: 0, stall_max: 1, hop_pct: 0, hop_only: -1,
          lat_min: 40, lat_max: 120,
          pool_limit: R, upd_pct: 0, new_pct: 0, max_round: 4, second_round_pct: 0,
          backlog_target: 40, backlogged: ~MaxTenants'(1)};
    for (int t = T; t < MaxTenants; t++) p.backlogged[t] = 1'b0;
    if (phase_on("sparse")) begin
      set_weights(2);
      ph = p;
      feeding = 1'b1;
      check_idle_latency = 1'b1;
      latency_bound = IdleLatency;
      sparse_latency.delete();
      repeat (2000) step();
      repeat (44) begin
        ph.max_round = 1;
        void'(new_context(0));
        ph.max_round = 4;
        repeat (2000) step();
      end
      check_idle_latency = 1'b0;
      check(sparse_latency.size() >= 40, "sparse lookups issued",
            $sformatf("only %0d of 44 sparse lookups were issued", sparse_latency.size()));
      $display("sparse: latencies %p", sparse_latency);

      // Rounds of several reads
      check_round_pace = 1'b1;
      repeat (44) begin
        round_min = 2;
        ph.max_round = 8;
        void'(new_context(0));
        round_min = 1;
        ph.max_round = 4;
        repeat (2000) step();
      end
      check_round_pace = 1'b0;
      check(round_reads_checked >= 40, "sparse rounds of several reads",
            $sformatf("only %0d later reads of sparse rounds were checked", round_reads_checked));
      $display("sparse: %0d later reads of rounds, worst wait beyond one a cycle %0d cycles",
               round_reads_checked, worst_round_wait);
      drain("sparse");
    end

    // A light tenant in short bursts against backlogged ones. It borrows when
    // it comes back from idle, and its debt is repaid only as the pointer
    // wraps, so over many rounds it takes at most about two quanta a round.
    if (phase_on("bursty")) begin
      set_weights(2);
      tenant_cfg[0].weight = 8'd1;
      ph = p;
      feeding = 1'b1;
      repeat (2000) step();
      for (int t = 0; t < T; t++) beats_of[t] = 0;
      measuring = 1'b1;
      repeat (400) begin
        void'(new_context(0));
        repeat (25) step();
      end
      measuring = 1'b0;
      all_beats = 0;
      quanta = 0;
      for (int t = 0; t < T; t++) begin
        all_beats += beats_of[t];
        quanta += quantum(t);
      end
      share = real'(beats_of[0]) / real'(all_beats);
      expected = real'(quantum(0)) / real'(quanta);
      check(share <= 2.5 * expected + real'(BMax * Beats) / real'(all_beats),
            "bursty tenant bounded by its weight",
            $sformatf("bursty tenant share %.4f, weight share %.4f", share, expected));
      $display("bursty: tenant 0 share %.4f, weight share %.4f", share, expected);
      drain("bursty");
    end

    // Tenants back from idle a few cycles apart take turns, one early read each
    p = '{arready_pct: 100, stall_pct: 0, stall_max: 1, hop_pct: 0, hop_only: -1,
          lat_min: 40, lat_max: 120, pool_limit: R, upd_pct: 0, new_pct: 0, max_round: 4,
          second_round_pct: 0, backlog_target: 0, backlogged: '0};
    if (phase_on("contention")) begin
      set_weights(0);
      ph = p;
      feeding = 1'b1;
      check_idle_latency = 1'b1;
      latency_bound = IdleLatency;
      repeat (400) begin
        for (int t = 0; t < T; t++) begin
          if (queued_reads(t) == 0 && chance(50)) void'(new_context(t));
        end
        repeat (urange(4, 40)) step();
      end
      check_idle_latency = 1'b0;
      drain("contention");
    end

    // Every primary of tenant 0 hops and slots are scarce, so the pointer
    // often waits for a slot while hops go as spare grants
    p = '{arready_pct: 100, stall_pct: 0, stall_max: 1, hop_pct: 100, hop_only: 0,
          lat_min: 40, lat_max: 120, pool_limit: 12, upd_pct: 0, new_pct: 0, max_round: 4,
          second_round_pct: 0, backlog_target: 40, backlogged: '1};
    if (phase_on("hops")) begin
      set_weights(2);
      tenant_cfg[0].weight = 8'd4;
      ph = p;
      feeding = 1'b1;
      repeat (3000) step();
      measure(30000);
      check_shares("hops", 1'b0, 1'b0);
      drain("hops");
    end

    // Tenant 0 comes back from idle with a full round, borrows down to the
    // floor, and the hops of that round then take it below the floor
    p.backlogged[0] = 1'b0;
    p.pool_limit = 2 * BMax;
    if (phase_on("debt")) begin
      set_weights(2);
      for (int b = 0; b < 2; b++) begin
        for (int f = 0; f < 2; f++) begin
          for (int s = 0; s < MaxBanks; s++) begin
            bank_cfg[0][b].family[f].lengths[s] = (s < NB) ? len_t'(NB - s) : LenUnused;
            bank_cfg[0][b].family[f].slot_valid[s] = s < NB;
          end
        end
      end
      ph = p;
      ph.max_round = BMax;
      feeding = 1'b1;
      lowest_before = lowest_deficit;
      lowest_deficit = 0;
      repeat (2000) step();
      repeat (40) begin
        round_min = BMax;
        void'(new_context(0));
        round_min = 1;
        repeat (600) step();
      end
      check(lowest_deficit < -BMax * Beats, "hops charged below the borrowing floor",
            $sformatf("deficit reached %0d only, floor -%0d", lowest_deficit, BMax * Beats));
      $display("debt: largest debt %0d beats, floor %0d", -lowest_deficit, BMax * Beats);
      if (lowest_before < lowest_deficit) lowest_deficit = lowest_before;
      drain("debt");
      configure();
    end

    // Weights of 250 and every tenant backlogged, half of them with few
    // contexts and short rounds. Their lists run empty while they wait for
    // memory, and they must still get the share of their weight.
    p = '{arready_pct: 100, stall_pct: 0, stall_max: 1, hop_pct: 10, hop_only: -1,
          lat_min: 200, lat_max: 400, pool_limit: R, upd_pct: 0, new_pct: 0, max_round: 4,
          second_round_pct: 30, backlog_target: 4 * C, backlogged: '1};
    if (phase_on("busy")) begin
      for (int t = 0; t < T; t++) begin
        tenant_cfg[t].weight = 8'd250;
        ctx_limit[t] = (t % 2 == 1) ? NarrowCtx : WideCtx;
        round_cap[t] = (t % 2 == 1) ? 2 : 0;
      end
      ph = p;
      feeding = 1'b1;
      repeat (4000) step();
      measure(40000);
      check_shares("busy", 1'b0, 1'b0);
      drain("busy");
    end

    // Tenant 0 has the largest weight and one read a round, and every tenant
    // has contexts in proportion to its weight. Its reads must wait less than
    // the others' to reach its share.
    if (phase_on("heavy")) begin
      int weights_sum;

      weights_sum = 0;
      for (int t = 0; t < T; t++) begin
        tenant_cfg[t].weight = (t == 0) ? 8'd226 : weight_t'(urange(40, 198));
        weights_sum += int'(tenant_cfg[t].weight);
      end
      for (int t = 0; t < T; t++) begin
        ctx_limit[t] = C * int'(tenant_cfg[t].weight) / weights_sum;
        round_cap[t] = (t == 0) ? 1 : 0;
      end
      ph = p;
      feeding = 1'b1;
      repeat (4000) step();
      measure(40000);
      check_shares("heavy", 1'b0, 1'b0);
      drain("heavy");
    end

    // Busy tenants with few contexts against tenant 0, which comes back from
    // idle with rounds of several reads. A busy tenant whose list has run
    // empty still has lookups waiting, so it never goes ahead of tenant 0's
    // reads.
    p.backlogged[0] = 1'b0;
    if (phase_on("overtake")) begin
      for (int t = 0; t < T; t++) begin
        tenant_cfg[t].weight = 8'd250;
        ctx_limit[t] = NarrowCtx;
        round_cap[t] = 2;
      end
      ctx_limit[0] = 0;
      round_cap[0] = 0;
      ph = p;
      ph.hop_only = 1;
      feeding = 1'b1;
      check_idle_latency = 1'b1;
      check_round_pace = 1'b1;
      latency_bound = IdleLatency;
      idle_checks = 0;
      round_reads_checked = 0;
      worst_round_wait = 0;
      repeat (4000) step();
      repeat (50) begin
        round_min = 2;
        ph.max_round = 8;
        void'(new_context(0));
        round_min = 1;
        ph.max_round = 4;
        repeat (urange(900, 1300)) step();
      end
      check_idle_latency = 1'b0;
      check_round_pace = 1'b0;
      check(idle_checks >= 30 && round_reads_checked >= 40, "overtake rounds checked",
            $sformatf("%0d first and %0d later reads of tenant 0 checked", idle_checks,
                      round_reads_checked));
      $display("overtake: %0d first and %0d later reads, worst wait beyond one a cycle %0d cycles",
               idle_checks, round_reads_checked, worst_round_wait);
      drain("overtake");
    end
    for (int t = 0; t < T; t++) begin
      ctx_limit[t] = 0;
      round_cap[t] = 0;
    end

    // Update reads always waiting beside backlogged tenants: the update engine
    // gets the share of its weight and no more
    p = '{arready_pct: 100, stall_pct: 0, stall_max: 1, hop_pct: 0, hop_only: -1,
          lat_min: 40, lat_max: 120, pool_limit: R, upd_pct: 100, new_pct: 0, max_round: 4,
          second_round_pct: 0, backlog_target: 40, backlogged: '1};
    if (phase_on("update")) begin
      set_weights(1);
      update_weight = 8'd8;
      ph = p;
      feeding = 1'b1;
      repeat (3000) step();
      measure(30000);
      check_shares("update", 1'b1, 1'b1);
      drain("update");
      update_weight = 8'd4;
    end

    finish();
  end

endmodule
