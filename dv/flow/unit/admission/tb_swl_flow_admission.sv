// Unit testbench of swl_flow_admission

module tb_swl_flow_admission #(
    parameter int Build = 0,
    parameter int Seed  = 1
);
  import swl_flow_pkg::*;

  localparam flow_cfg_t Cfg = flow_cfg(flow_build_e'(Build));
  localparam int T = Cfg.num_tenants;
  localparam int B = Cfg.result_entries;
  localparam int AdmitLatency = 2;
  localparam int ReleaseLag = 2;
  localparam int CycleLimit = 400000;
  localparam string Name = "admission";

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ready;
  logic lookup_valid;
  logic lookup_ready;
  flow_lookup_req_t lookup;
  logic [T-1:0] ingress_space;
  flow_tenant_cfg_t [T-1:0] tenant_cfg;
  weight_t lookup_weight;
  weight_t cmd_weight;
  logic release_valid;
  tenant_t release_tenant;
  logic cmd_valid;
  logic cmd_ready;
  pipe_slot_t cmd_slot;
  logic cmd_idle;
  logic drain_req;
  logic pipe_valid;
  pipe_slot_t pipe;
  quota_t [T-1:0] in_use;
  logic [QuotaW:0] shared_in_use;
  logic lookup_stat;
  tenant_t lookup_stat_tenant;
  logic bad_tenant;

  swl_flow_admission #(
      .Build(flow_build_e'(Build))
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ready_i(ready),
      .s_lookup_tvalid_i(lookup_valid),
      .s_lookup_tready_o(lookup_ready),
      .s_lookup_tdata_i(lookup),
      .ingress_space_o(ingress_space),
      .tenant_cfg_i(tenant_cfg),
      .lookup_weight_i(lookup_weight),
      .cmd_weight_i(cmd_weight),
      .release_valid_i(release_valid),
      .release_tenant_i(release_tenant),
      .cmd_slot_valid_i(cmd_valid),
      .cmd_slot_ready_o(cmd_ready),
      .cmd_slot_i(cmd_slot),
      .cmd_idle_i(cmd_idle),
      .drain_req_i(drain_req),
      .pipe_valid_o(pipe_valid),
      .pipe_o(pipe),
      .in_use_o(in_use),
      .shared_in_use_o(shared_in_use),
      .lookup_o(lookup_stat),
      .lookup_tenant_o(lookup_stat_tenant),
      .bad_tenant_o(bad_tenant)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"

  typedef struct {
    tag_t tag;
    key_t key;
    int   accepted;
  } queued_t;

  typedef struct {
    int due;
    int tenant;
  } release_t;

  // Model state
  queued_t queue[T][$];
  pipe_slot_t cmd_expected[$];
  release_t releases[$];
  release_t landing[$];
  int in_use_model[T];
  int tag_next;

  // Inputs driven from these at the start of a cycle
  bit ready_want;
  flow_tenant_cfg_t [T-1:0] cfg_want;
  weight_t lookup_weight_want;
  weight_t cmd_weight_want;
  bit offer_pending;
  flow_lookup_req_t offer;
  bit cmd_pending;
  pipe_slot_t cmd_offer;

  // State of the previous cycle, for checks of the slot it chose
  int prev_in_use[T];
  bit prev_queued[T];
  bit prev_ready;
  bit prev_drain;
  bit prev_cmd_valid;
  bit prev_cmd_write;
  bit prev_cfg_steady;
  flow_tenant_cfg_t [T-1:0] prev_cfg;
  int cfg_changed_at;

  // Phase settings
  int lookup_pct;
  int cmd_pct;
  int cmd_idle_pct;
  int drain_pct;
  int hot_tenant;
  int hot_pct;
  int bad_pct;
  bit offer_any;
  bit cmd_sparse;
  bit hold_releases;
  int release_min;
  int release_max;
  bit check_latency;
  int latency_checks;
  int lookups_in_phase;
  int cmds_in_phase;
  int empty_in_phase;
  int lookups_total;
  int bad_total;

  // Command slot wait, with the cycles of quota blocks counted apart
  bit check_cmd_wait;
  int cmd_wait_bound;
  int cmd_waited;
  int cmd_wait_blocked;
  int cmd_wait_max;

  function automatic int guaranteed(int t);
    return int'(cfg_want[t].quota_guaranteed);
  endfunction

  // The quota rule on the given counters
  function automatic bit chargeable(int counts[T], flow_tenant_cfg_t [T-1:0] cfg, int t);
    int shared = 0;
    int pool = B;
    for (int u = 0; u < T; u++) begin
      if (counts[u] > int'(cfg[u].quota_guaranteed)) begin
        shared += counts[u] - int'(cfg[u].quota_guaranteed);
      end
      pool -= int'(cfg[u].quota_guaranteed);
    end
    if (counts[t] < int'(cfg[t].quota_guaranteed)) return 1'b1;
    return (counts[t] < int'(cfg[t].quota_guaranteed) + int'(cfg[t].quota_shared)) &&
        (shared < pool);
  endfunction

  function automatic int pick_tenant();
    if (hot_tenant >= 0 && chance(hot_pct)) return hot_tenant;
    return urange(0, T - 1);
  endfunction

  task automatic drive();
    ready = ready_want;
    tenant_cfg = cfg_want;
    lookup_weight = lookup_weight_want;
    cmd_weight = cmd_weight_want;

    // Lookup offer, held until taken
    if (!offer_pending && chance(lookup_pct)) begin
      int t = pick_tenant();
      bit found = 1'b1;
      if (!offer_any) begin
        found = 1'b0;
        for (int tries = 0; tries < 2 * T && !found; tries++) begin
          if (queue[t].size() <= IngressDepth - 2) found = 1'b1;
          else t = urange(0, T - 1);
        end
      end
      if (found) begin
        offer = '0;
        offer.tenant = tenant_t'(t);
        if (T < MaxTenants && chance(bad_pct)) offer.tenant = tenant_t'(urange(T, MaxTenants - 1));
        offer.tag = tag_t'(tag_next);
        tag_next++;
        for (int w = 0; w < KeyW / 32; w++) offer.key[w*32+:32] = rand32();
        offer_pending = 1'b1;
      end
    end
    lookup_valid = offer_pending;
    lookup = offer;

    // Command engine slot, held until taken
    if (!cmd_pending && chance(cmd_pct) && !(cmd_sparse && cycle % 3 == 2)) begin
      cmd_offer = '0;
      cmd_offer.kind = slot_kind_e'(urange(1, 3));
      cmd_offer.tenant = tenant_t'(urange(0, T - 1));
      cmd_offer.pass_tag = pass_tag_t'(rand32());
      cmd_offer.way = way_t'(rand32());
      cmd_offer.index = index_t'(rand32());
      cmd_offer.action = {rand32(), rand32()};
      cmd_offer.write_valid = cmd_offer.kind == SlotWrite;
      cmd_offer.age_op = (cmd_offer.kind == SlotWrite) ? AgeFresh : AgeMark;
      cmd_pending = 1'b1;
    end
    cmd_valid = cmd_pending;
    cmd_slot = cmd_offer;
    cmd_idle = !cmd_pending && chance(cmd_idle_pct);

    drain_req = chance(drain_pct);

    release_valid = 1'b0;
    release_tenant = '0;
    if (!hold_releases && releases.size() > 0 && releases[0].due <= cycle) begin
      release_valid  = 1'b1;
      release_tenant = tenant_t'(releases[0].tenant);
    end
  endtask

  task automatic sample ();
    int t;
    int shared_model;
    bit any_eligible;
    int prev_total;

    // Releases reach the counters two cycles after their pulse
    while (landing.size() > 0 && landing[0].due <= cycle) begin
      in_use_model[landing[0].tenant]--;
      void'(landing.pop_front());
    end

    // The slot chosen last cycle
    check(!(pipe_valid && !prev_ready), "no slot before ready", "a slot left before ready");
    check(lookup_stat == (pipe_valid && pipe.kind == SlotLookup), "lookup statistic pulse",
          "lookup_o differs from the lookup slots");
    if (pipe_valid && pipe.kind == SlotLookup) begin
      t = pipe.tenant;
      lookups_in_phase++;
      lookups_total++;
      check(!prev_drain, "no lookup in a drain cycle", "lookup sent while drain_req_i was high");
      check(lookup_stat_tenant == pipe.tenant, "lookup statistic tenant", "lookup_tenant_o wrong");
      if (t >= T || queue[t].size() == 0) begin
        fail("lookup expected", $sformatf("tenant %0d sent a lookup never queued", t));
      end else begin
        queued_t q = queue[t].pop_front();
        check(pipe.tag == q.tag && pipe.key == q.key, "lookups in tenant order", $sformatf(
              "tenant %0d: tag %0h, want %0h", t, pipe.tag, q.tag));
        check(pipe.disabled == !prev_cfg[t].enable, "disabled flag", $sformatf(
              "tenant %0d: disabled %0b, enable %0b", t, pipe.disabled, prev_cfg[t].enable));
        check(cycle - 1 - cfg_changed_at > 1 || cycle - 1 < cfg_changed_at,
              "no lookup right after a quota change", $sformatf(
              "tenant %0d picked %0d cycles after the change", t, cycle - 1 - cfg_changed_at));
        if (prev_cfg_steady) begin
          check(chargeable(prev_in_use, prev_cfg, t), "charged within quota", $sformatf(
                "tenant %0d charged at %0d in use, quota %0d + %0d",
                t,
                prev_in_use[t],
                prev_cfg[t].quota_guaranteed,
                prev_cfg[t].quota_shared
                ));
        end
        if (check_latency) begin
          latency_checks++;
          check(cycle - q.accepted == AdmitLatency, "handshake to pipe_valid_o", $sformatf(
                "tenant %0d: %0d cycles, target %0d", t, cycle - q.accepted, AdmitLatency));
        end
        in_use_model[t]++;
        releases.push_back('{due: cycle + urange(release_min, release_max), tenant: t});
      end
    end else if (pipe_valid) begin
      cmds_in_phase++;
      if (cmd_expected.size() == 0) begin
        fail("command slot expected", "a command slot nobody offered");
      end else begin
        pipe_slot_t want = cmd_expected.pop_front();
        check(pipe == want, "command slot passed through", "command slot changed on its way");
        check(!(prev_drain && want.kind == SlotWrite), "no write in a drain cycle",
              "command write sent while drain_req_i was high");
      end
    end else begin
      empty_in_phase++;
      any_eligible = 1'b0;
      prev_total   = 0;
      for (int u = 0; u < T; u++) prev_total += prev_in_use[u];
      for (int u = 0; u < T; u++) begin
        if (prev_queued[u] && chargeable(prev_in_use, prev_cfg, u)) any_eligible = 1'b1;
      end
      if (prev_ready && prev_cfg_steady) begin
        check(!(prev_cmd_valid && !(prev_drain && prev_cmd_write)), "command slot taken when free",
              "an empty slot while a command slot could go");
        check(!(any_eligible && !prev_drain && prev_total < B), "lookup taken when free",
              "an empty slot while a lookup could be charged");
      end
    end

    // Quota counters
    for (int u = 0; u < T; u++) begin
      check(int'(in_use[u]) == in_use_model[u], "in_use_o", $sformatf(
            "tenant %0d: %0d, model %0d", u, in_use[u], in_use_model[u]));
    end
    if (cycle - cfg_changed_at > 2) begin
      shared_model = 0;
      for (int u = 0; u < T; u++) begin
        if (in_use_model[u] > guaranteed(u)) shared_model += in_use_model[u] - guaranteed(u);
      end
      check(int'(shared_in_use) == shared_model, "shared_in_use_o", $sformatf(
            "%0d, model %0d", shared_in_use, shared_model));
    end

    // Intake
    for (int u = 0; u < T; u++) begin
      check(ingress_space[u] == (queue[u].size() <= IngressDepth - 2), "ingress space", $sformatf(
            "tenant %0d: bit %0b with %0d queued", u, ingress_space[u], queue[u].size()));
      prev_queued[u] = queue[u].size() > 0;
    end
    if (lookup_valid) begin
      bit bad = lookup.tenant >= T;
      bit want_ready = ready && (bad || queue[lookup.tenant].size() < IngressDepth);
      check(lookup_ready == want_ready, "lookup TREADY", $sformatf(
            "TREADY %0b for tenant %0d, model %0b", lookup_ready, lookup.tenant, want_ready));
      check(bad_tenant == (lookup_ready && bad), "bad tenant pulse", "bad_tenant_o wrong");
      if (lookup_ready) begin
        offer_pending = 1'b0;
        if (bad) bad_total++;
        else
          queue[lookup.tenant].push_back('{tag: lookup.tag, key: lookup.key, accepted: cycle});
      end
    end else begin
      check(!bad_tenant, "bad tenant pulse only at a handshake", "bad_tenant_o without a request");
    end
    if (!ready) check(!lookup_ready, "no TREADY before ready", "TREADY high before ready");

    // Command slot handshake
    if (cmd_valid && cmd_ready) begin
      cmd_expected.push_back(cmd_slot);
      cmd_pending = 1'b0;
    end
    check(!(cmd_ready && !cmd_valid), "command ready only with a slot", "ready without a slot");

    // A quota change blocks lookups in its own cycle and the next, and only
    // those cycles may add to the command slot's wait
    if (check_cmd_wait && cmd_valid && !cmd_ready) begin
      cmd_waited++;
      if (cycle - cfg_changed_at < 2) cmd_wait_blocked++;
      if (cmd_waited - cmd_wait_blocked > cmd_wait_max)
        cmd_wait_max = cmd_waited - cmd_wait_blocked;
      check(cmd_waited - cmd_wait_blocked <= cmd_wait_bound,
            "command slot wait outside quota blocks", $sformatf(
            "%0d cycles waited, %0d of them blocked, bound %0d",
            cmd_waited,
            cmd_wait_blocked,
            cmd_wait_bound
            ));
    end else begin
      cmd_waited = 0;
      cmd_wait_blocked = 0;
    end

    if (release_valid) begin
      landing.push_back('{due: cycle + ReleaseLag, tenant: release_tenant});
      void'(releases.pop_front());
    end

    for (int u = 0; u < T; u++) prev_in_use[u] = in_use[u];
    prev_ready = ready;
    prev_drain = drain_req;
    prev_cmd_valid = cmd_valid;
    prev_cmd_write = cmd_slot.kind == SlotWrite;
    prev_cfg = tenant_cfg;
    prev_cfg_steady = cycle - cfg_changed_at > 1;
  endtask

  task automatic set_phase(int lookup_p, int cmd_p, int drain_p, int hot, int hot_p);
    lookup_pct = lookup_p;
    cmd_pct = cmd_p;
    // An engine with commands coming is busy between its slots
    cmd_idle_pct = (cmd_p == 0) ? 100 : (cmd_p >= 100) ? 0 : 50;
    drain_pct = drain_p;
    hot_tenant = hot;
    hot_pct = hot_p;
    lookups_in_phase = 0;
    cmds_in_phase = 0;
    empty_in_phase = 0;
  endtask

  task automatic configure(int guarantee, int shared, int enable_pct);
    bit moved = 1'b0;
    for (int u = 0; u < T; u++) begin
      moved |= cfg_want[u].quota_guaranteed != quota_t'(guarantee) ||
          cfg_want[u].quota_shared != quota_t'(shared);
      cfg_want[u] = '0;
      cfg_want[u].enable = chance(enable_pct);
      cfg_want[u].quota_guaranteed = quota_t'(guarantee);
      cfg_want[u].quota_shared = quota_t'(shared);
    end
    if (moved) cfg_changed_at = cycle;
  endtask

  // Lets every queued lookup and command out and every release back
  task automatic drain(string label);
    int waited = 0;
    bit left;
    set_phase(0, 0, 0, -1, 0);
    hold_releases = 1'b0;
    bad_pct = 0;
    offer_any = 1'b0;
    do begin
      step();
      waited++;
      left = offer_pending || cmd_pending || releases.size() > 0 || landing.size() > 0;
      for (int u = 0; u < T; u++) if (queue[u].size() > 0) left = 1'b1;
    end while (left && waited < 20000);
    repeat (4) step();
    check(!left, "drained", $sformatf("%s: work left after %0d cycles", label, waited));
    for (int u = 0; u < T; u++) begin
      check(in_use[u] == 0, "nothing in use after a drain", $sformatf(
            "%s: tenant %0d holds %0d", label, u, in_use[u]));
    end
  endtask

  function automatic bit phase_on(string name);
    string only;
    if (!$value$plusargs("phase=%s", only)) return 1'b1;
    return only == name;
  endfunction

  task automatic finish();
    string name = Name;
    void'($value$plusargs("name=%s", name));
    $display("lookups %0d, bad tenants dropped %0d, latency checks %0d", lookups_total, bad_total,
             latency_checks);
    close_checks(name);
  endtask

  task automatic share_run(int wl, int wc);
    int el;
    int ec;
    int expected_lookups;
    int window = 4000;
    lookup_weight_want = weight_t'(wl);
    cmd_weight_want = weight_t'(wc);
    el = (wl == 0) ? 1 : wl;
    ec = (wc == 0) ? 1 : wc;
    set_phase(100, 100, 0, -1, 0);
    repeat (50) step();
    set_phase(100, 100, 0, -1, 0);
    repeat (window) step();
    expected_lookups = window * el / (el + ec);
    $display("weights %0d/%0d: %0d lookups, %0d command slots, %0d empty in %0d cycles", wl, wc,
             lookups_in_phase, cmds_in_phase, empty_in_phase, window);
    check(empty_in_phase == 0, "no empty slot with both sides backlogged", $sformatf(
          "%0d empty slots", empty_in_phase));
    check(
        lookups_in_phase >= expected_lookups - (el + ec) &&
              lookups_in_phase <= expected_lookups + (el + ec),
        "slot share by weight", $sformatf(
        "weights %0d/%0d: %0d lookups of %0d, expected %0d",
        wl,
        wc,
        lookups_in_phase,
        window,
        expected_lookups
        ));
    drain("share");
  endtask

  // A command side that can offer a new slot in two cycles of every three, as
  // the command engine does with a queue of UPDATEs that miss. It should get
  // its weight's share of the slots, or the two thirds it can use if that is
  // less.
  task automatic gap_share_run(int wl, int wc);
    int  el;
    int  ec;
    int  window = 20000;
    real expected;
    real share;
    lookup_weight_want = weight_t'(wl);
    cmd_weight_want = weight_t'(wc);
    el = (wl == 0) ? 1 : wl;
    ec = (wc == 0) ? 1 : wc;
    expected = real'(ec) / real'(el + ec);
    if (expected > 2.0 / 3.0) expected = 2.0 / 3.0;
    cmd_sparse = 1'b1;
    set_phase(100, 100, 0, -1, 0);
    repeat (1000) step();
    set_phase(100, 100, 0, -1, 0);
    repeat (window) step();
    share = real'(cmds_in_phase) / real'(window);
    $display(
        "weights %0d/%0d, commands in two cycles of three: %0d lookups, %0d command slots, %0d empty in %0d cycles, command share %.3f, expected %.3f",
        wl, wc, lookups_in_phase, cmds_in_phase, empty_in_phase, window, share, expected);
    check(empty_in_phase == 0, "no empty slot with both sides backlogged", $sformatf(
          "%0d empty slots", empty_in_phase));
    check(share >= 0.95 * expected && share <= 1.05 * expected, "command share with gaps",
          $sformatf("weights %0d/%0d: command share %.3f, expected %.3f", wl, wc, share, expected));
    cmd_sparse = 1'b0;
    drain("gap share");
  endtask

  // Both sides backlogged while QUOTA changes every few cycles. Every change
  // moves the shared limit of tenant 0 only, so lookups stay chargeable.
  task automatic quota_wait_run(int wl, int wc);
    lookup_weight_want = weight_t'(wl);
    cmd_weight_want = weight_t'(wc);
    release_min = 4;
    release_max = 12;
    set_phase(100, 100, 0, -1, 0);
    repeat (50) step();
    cmd_wait_bound = (wl == 0) ? 1 : wl;
    cmd_wait_max = 0;
    cmd_waited = 0;
    cmd_wait_blocked = 0;
    check_cmd_wait = 1'b1;
    for (int change = 0; change < 400; change++) begin
      cfg_want[0].quota_shared = quota_t'(B - (change + 1) % 2);
      cfg_changed_at = cycle;
      repeat (urange(2, 2 * cmd_wait_bound + 4)) step();
    end
    check_cmd_wait = 1'b0;
    $display(
        "weights %0d/%0d with quota changes: longest command wait outside blocks %0d, bound %0d",
        wl, wc, cmd_wait_max, cmd_wait_bound);
    drain("quota wait");
    configure(B / T, B, 100);
    release_min = 8;
    release_max = 20;
  endtask

  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());

    ready = 1'b0;
    ready_want = 1'b0;
    lookup_valid = 1'b0;
    lookup = '0;
    cmd_valid = 1'b0;
    cmd_slot = '0;
    cmd_idle = 1'b1;
    drain_req = 1'b0;
    release_valid = 1'b0;
    release_tenant = '0;
    offer_pending = 1'b0;
    cmd_pending = 1'b0;
    hold_releases = 1'b0;
    release_min = 8;
    release_max = 20;
    offer_any = 1'b0;
    cmd_sparse = 1'b0;
    bad_pct = 0;
    check_latency = 1'b0;
    check_cmd_wait = 1'b0;
    lookup_weight_want = 15;
    cmd_weight_want = 1;
    configure(B / T, B, 100);
    cfg_changed_at = -10;
    tenant_cfg = cfg_want;
    lookup_weight = lookup_weight_want;
    cmd_weight = cmd_weight_want;
    for (int u = 0; u < T; u++) in_use_model[u] = 0;

    // Reset, then requests offered before the block is ready
    repeat (5) @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
    set_phase(100, 100, 0, -1, 0);
    offer_any = 1'b1;
    repeat (10) step();
    check(lookups_in_phase == 0 && cmds_in_phase == 0, "nothing before ready",
          "a slot left before ready");
    ready_want = 1'b1;
    drain("ready");

    // Lone requests into empty queues
    if (phase_on("latency")) begin
      check_latency = 1'b1;
      repeat (300) begin
        set_phase(100, 0, 0, -1, 0);
        step();
        set_phase(0, 0, 0, -1, 0);
        repeat (urange(2, 5)) step();
      end
      check_latency = 1'b0;
      drain("latency");
    end

    // Lookups alone take every slot
    if (phase_on("rate")) begin
      set_phase(100, 0, 0, -1, 0);
      repeat (100) step();
      set_phase(100, 0, 0, -1, 0);
      repeat (3000) step();
      check(lookups_in_phase >= 3000 - 2, "one lookup a cycle", $sformatf(
            "%0d lookups in 3000 cycles", lookups_in_phase));
      set_phase(0, 0, 0, -1, 0);
      repeat (40) step();
      set_phase(0, 100, 0, -1, 0);
      repeat (1000) step();
      check(cmds_in_phase >= 1000 - 1, "commands alone take every slot", $sformatf(
            "%0d command slots in 1000 cycles", cmds_in_phase));
      drain("rate");
    end

    // Slot shares with both sides backlogged
    if (phase_on("share")) begin
      share_run(15, 1);
      share_run(3, 2);
      share_run(1, 1);
      share_run(0, 4);
      share_run(2, 0);
      lookup_weight_want = 15;
      cmd_weight_want = 1;
    end

    // Slot shares with gaps in the command side's stream
    if (phase_on("gap_share")) begin
      gap_share_run(8, 8);
      gap_share_run(128, 128);
      gap_share_run(255, 255);
      gap_share_run(16, 17);
      gap_share_run(200, 100);
      gap_share_run(1, 255);
      lookup_weight_want = 15;
      cmd_weight_want = 1;
    end

    // Drain requests leave the slot empty or give it to a pass
    if (phase_on("drain")) begin
      set_phase(100, 60, 30, -1, 0);
      repeat (5000) step();
      drain("drain");
    end

    // Counters stop at the quotas while releases are held
    if (phase_on("quota")) begin
      int total;
      hold_releases = 1'b1;
      configure(4, 3, 100);
      set_phase(80, 0, 0, -1, 0);
      repeat (3000) step();
      for (int u = 0; u < T; u++) begin
        check(in_use[u] == 7, "guarantee plus shared", $sformatf(
              "tenant %0d holds %0d, quota 4 + 3", u, in_use[u]));
      end
      drain("quota 4 + 3");
      hold_releases = 1'b1;
      configure(2, B, 100);
      set_phase(80, 0, 0, -1, 0);
      repeat (3000) step();
      total = 0;
      for (int u = 0; u < T; u++) total += in_use[u];
      check(total == B, "shared pool filled", $sformatf("%0d of %0d entries in use", total, B));
      drain("quota 2 + B");
      hold_releases = 1'b1;
      offer_any = 1'b1;
      configure(B / T / 2, B, 100);
      set_phase(100, 0, 0, 0, 100);
      repeat (1000) step();
      check(in_use[0] == B - (T - 1) * (B / T / 2), "shared pool keeps the guarantees", $sformatf(
            "tenant 0 holds %0d, %0d expected", in_use[0], B - (T - 1) * (B / T / 2)));
      drain("quota lone tenant");
      hold_releases = 1'b1;
      configure(B / T, 0, 100);
      set_phase(80, 0, 0, 0, 90);
      repeat (3000) step();
      check(in_use[0] == B / T, "guarantee alone", $sformatf(
            "tenant 0 holds %0d, guarantee %0d", in_use[0], B / T));
      drain("quota guarantee only");
      configure(B / T, B, 100);
    end

    // Quotas changed under traffic
    if (phase_on("reconfigure")) begin
      release_min = 10;
      release_max = 80;
      set_phase(90, 20, 5, -1, 0);
      repeat (60) begin
        configure(urange(0, B / T), urange(0, B), 100);
        repeat (urange(3, 100)) step();
      end
      drain("reconfigure");
      configure(B / T, B, 100);
      release_min = 8;
      release_max = 20;
    end

    // Command slot wait while QUOTA changes
    if (phase_on("quota_wait")) begin
      quota_wait_run(15, 1);
      quota_wait_run(7, 2);
      quota_wait_run(3, 1);
      lookup_weight_want = 15;
      cmd_weight_want = 1;
    end

    // Random traffic, commands, drains, quotas, disabled and unknown tenants
    if (phase_on("random")) begin
      for (int round = 0; round < 6; round++) begin
        configure(urange(0, B / T), urange(0, B / 2), 70);
        lookup_weight_want = weight_t'(urange(0, 15));
        cmd_weight_want = weight_t'(urange(0, 4));
        release_min = urange(2, 10);
        release_max = release_min + urange(0, 60);
        offer_any = chance(50);
        bad_pct = 5;
        set_phase(urange(30, 100), urange(0, 70), urange(0, 20), urange(0, T - 1), urange(0, 70));
        repeat (6000) step();
        drain("random");
      end
      configure(B / T, B, 100);
      release_min = 8;
      release_max = 20;
    end

    finish();
  end

endmodule
