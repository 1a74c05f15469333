// Unit testbench of swl_flow_completion

module tb_swl_flow_completion #(
    parameter int Build = 0,
    parameter int Seed  = 1
);
  import swl_flow_pkg::*;

  localparam flow_cfg_t Cfg = flow_cfg(flow_build_e'(Build));
  localparam int T = Cfg.num_tenants;
  localparam int B = Cfg.result_entries;
  localparam int CreditMax = (1 << CreditCountW) - 1;
  localparam int ResultLatency = 2;
  localparam int CycleLimit = 400000;
  localparam string Name = "completion";

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ready;
  logic result_valid;
  table_result_t result;
  logic credit_valid;
  logic credit_ready;
  tenant_t credit_tenant;
  logic [CreditW-1:0] credit_count;
  logic tvalid;
  logic tready;
  flow_result_t tdata;
  logic release_valid;
  tenant_t release_tenant;
  credit_count_t [T-1:0] credits;
  logic [T-1:0] credit_stall;
  logic credit_overflow;
  tenant_t credit_overflow_tenant;

  swl_flow_completion #(
      .Build(flow_build_e'(Build))
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ready_i(ready),
      .result_valid_i(result_valid),
      .result_i(result),
      .credit_valid_i(credit_valid),
      .credit_ready_o(credit_ready),
      .credit_tenant_i(credit_tenant),
      .credit_count_i(credit_count),
      .m_result_tvalid_o(tvalid),
      .m_result_tready_i(tready),
      .m_result_tdata_o(tdata),
      .release_valid_o(release_valid),
      .release_tenant_o(release_tenant),
      .credits_o(credits),
      .credit_stall_o(credit_stall),
      .credit_overflow_o(credit_overflow),
      .credit_overflow_tenant_o(credit_overflow_tenant)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"

  // Model of the results not yet sent, per tenant in arrival order, and of
  // the credit counters
  flow_result_t expected[T][$];
  int arrived_at[T][$];
  int outstanding;
  longint credit_model[T];
  bit transfer_valid;
  int transfer_tenant;
  int transfer_count;
  bit overflow_due;
  int overflow_tenant_due;
  int overflow_seen;
  int sent_total;
  int tag_next;

  // Phase settings
  int result_pct;
  int tready_pct;
  int credit_pct;
  int credit_max;
  int hot_tenant;
  int hot_pct;
  bit ready_want;
  bit feeding;
  bit credit_sweep;
  bit credit_exact;
  bit check_latency;
  int latency_checks;
  int worst_latency;
  int first_sent;
  int last_sent;
  int sent_in_phase;

  function automatic int pick_tenant();
    if (hot_tenant >= 0 && chance(hot_pct)) return hot_tenant;
    return urange(0, T - 1);
  endfunction

  task automatic drive();
    int t;
    ready = ready_want;
    result_valid = 1'b0;
    result = '0;
    if (feeding && ready && outstanding < B && chance(result_pct)) begin
      t = pick_tenant();
      result.tenant = tenant_t'(t);
      result.tag = tag_t'(tag_next);
      tag_next++;
      case (urange(
          0, 2
      ))
        0: begin
          result.status = LookupHit;
          result.action = {rand32(), rand32()};
        end
        1: result.status = LookupMiss;
        default: result.status = LookupDisabled;
      endcase
      result_valid = 1'b1;
    end

    credit_valid = chance(credit_pct);
    credit_count = CreditW'(urange(0, credit_max));
    if (credit_exact) begin
      longint most = 0;
      credit_valid = 1'b0;
      for (int u = 0; u < T; u++) begin
        longint owed = longint'(expected[u].size()) - credit_model[u];
        if (owed > most) begin
          most = owed;
          credit_valid = 1'b1;
          credit_tenant = tenant_t'(u);
          credit_count = CreditW'((owed > 255) ? 255 : owed);
        end
      end
    end else if (credit_sweep) begin
      credit_valid  = 1'b1;
      credit_count  = CreditW'(credit_max);
      credit_tenant = tenant_t'(cycle % T);
    end else if (T < MaxTenants && chance(5)) begin
      credit_tenant = tenant_t'(urange(T, MaxTenants - 1));
    end else begin
      credit_tenant = tenant_t'(pick_tenant());
    end

    tready = chance(tready_pct);
  endtask

  task automatic sample ();
    flow_result_t want;
    int t;
    int sent_tenant;
    bit sent;
    longint next_credit;

    check(credit_ready == ready, "credit ready follows ready", "credit_ready_o differs from ready");

    // Credit readback, before this cycle's changes
    for (int u = 0; u < T; u++) begin
      check(credits[u] == credit_model[u], "credit counter", $sformatf(
            "tenant %0d: counter %0d, model %0d", u, credits[u], credit_model[u]));
    end

    check(credit_overflow == overflow_due, "overflow pulse", $sformatf(
          "credit_overflow_o %0b, model %0b", credit_overflow, overflow_due));
    if (overflow_due) begin
      overflow_seen++;
      check(credit_overflow_tenant == tenant_t'(overflow_tenant_due), "overflow tenant", $sformatf(
            "tenant %0d, model %0d", credit_overflow_tenant, overflow_tenant_due));
    end

    // Stall flags
    for (int u = 0; u < T; u++) begin
      if (credit_stall[u]) begin
        check(expected[u].size() > 0, "stall only with a result waiting", $sformatf(
              "tenant %0d stalls with nothing waiting", u));
      end
      if (credits[u] == 0 && expected[u].size() > 0 && arrived_at[u][0] < cycle) begin
        check(credit_stall[u], "stall without credit", $sformatf(
              "tenant %0d has a result and no credit, stall low", u));
      end
    end

    // Result handshake
    sent = tvalid && tready;
    sent_tenant = tdata.tenant;
    if (sent) begin
      t = tdata.tenant;
      if (t >= T || expected[t].size() == 0) begin
        fail("result expected", $sformatf("tenant %0d sent a result nobody asked for", t));
      end else begin
        want = expected[t].pop_front();
        check(tdata == want, "result in tenant order", $sformatf(
              "tenant %0d: got tag %0h status %0d, want tag %0h status %0d",
              t,
              tdata.tag,
              tdata.status,
              want.tag,
              want.status
              ));
        check(credit_model[t] > 0, "result sent with a credit", $sformatf(
              "tenant %0d sent with no credit", t));
        if (check_latency) begin
          int latency = cycle - arrived_at[t][0];
          latency_checks++;
          if (latency > worst_latency) worst_latency = latency;
          check(latency == ResultLatency, "result_valid_i to TVALID", $sformatf(
                "tenant %0d: %0d cycles, target %0d", t, latency, ResultLatency));
        end
        void'(arrived_at[t].pop_front());
        outstanding--;
        sent_total++;
        sent_in_phase++;
        if (first_sent < 0) first_sent = cycle;
        last_sent = cycle;
      end
      check(release_valid && release_tenant == tdata.tenant, "release at handshake",
            "no release pulse with the handshake");
    end else begin
      check(!release_valid, "release only at handshake", "release pulse without a handshake");
    end

    // Credit model, a transfer and a send of one cycle netted
    transfer_valid = credit_valid && credit_ready && credit_tenant < T;
    transfer_tenant = credit_tenant;
    transfer_count = credit_count;
    overflow_due = 1'b0;
    for (int u = 0; u < T; u++) begin
      next_credit = credit_model[u];
      if (transfer_valid && transfer_tenant == u) next_credit += transfer_count;
      if (sent && sent_tenant == u) next_credit -= 1;
      if (next_credit > CreditMax) begin
        next_credit = CreditMax;
        overflow_due = 1'b1;
        overflow_tenant_due = u;
      end
      credit_model[u] = next_credit;
    end

    // Arrivals
    if (result_valid) begin
      flow_result_t r;
      r = '0;
      r.tag = result.tag;
      r.tenant = result.tenant;
      r.status = result.status;
      r.action = result.action;
      expected[result.tenant].push_back(r);
      arrived_at[result.tenant].push_back(cycle);
      outstanding++;
    end
  endtask

  task automatic set_phase(int result_p, int tready_p, int credit_p, int credit_m, int hot,
                           int hot_p);
    result_pct = result_p;
    tready_pct = tready_p;
    credit_pct = credit_p;
    credit_max = credit_m;
    hot_tenant = hot;
    hot_pct = hot_p;
    first_sent = -1;
    last_sent = -1;
    sent_in_phase = 0;
  endtask

  // Sends everything left, with credits and TREADY open
  task automatic drain(string label);
    int waited = 0;
    feeding = 1'b0;
    set_phase(0, 100, 0, 0, -1, 0);
    credit_exact = 1'b1;
    while (outstanding > 0 && waited < 20000) begin
      step();
      waited++;
    end
    credit_exact = 1'b0;
    check(outstanding == 0, "drained", $sformatf("%s: %0d results left", label, outstanding));
    credit_pct = 0;
    repeat (5) step();
  endtask

  // Every tenant gets two full transfers
  task automatic give_credits();
    int keep_max = credit_max;
    credit_max   = 255;
    credit_sweep = 1'b1;
    repeat (2 * T) step();
    credit_sweep = 1'b0;
    credit_max   = keep_max;
    repeat (3) step();
  endtask

  function automatic bit phase_on(string name);
    string only;
    if (!$value$plusargs("phase=%s", only)) return 1'b1;
    return only == name;
  endfunction

  task automatic finish();
    string name = Name;
    void'($value$plusargs("name=%s", name));
    $display("results sent %0d, latency checks %0d, largest latency %0d, overflow pulses %0d",
             sent_total, latency_checks, worst_latency, overflow_seen);
    close_checks(name);
  endtask

  initial begin
    int seed;
    int span;

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());

    ready = 1'b0;
    ready_want = 1'b0;
    result_valid = 1'b0;
    result = '0;
    credit_valid = 1'b0;
    credit_tenant = '0;
    credit_count = '0;
    tready = 1'b0;
    feeding = 1'b0;
    credit_sweep = 1'b0;
    credit_exact = 1'b0;
    check_latency = 1'b0;
    worst_latency = 0;
    set_phase(0, 0, 0, 0, -1, 0);
    for (int u = 0; u < T; u++) credit_model[u] = 0;

    // Reset, then a few cycles before the block is ready
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    running = 1'b1;
    credit_pct = 50;
    credit_max = 10;
    repeat (8) step();
    ready_want = 1'b1;
    set_phase(0, 100, 0, 0, -1, 0);
    repeat (3) step();

    // A full list of one tenant drains at one result a cycle
    if (phase_on("backlog")) begin
      int backlog;
      for (int u = 0; u < T; u++) begin
        if (credit_model[u] != 0) fail("backlog start", "credits left from an earlier phase");
      end
      set_phase(100, 100, 0, 0, T - 1, 100);
      feeding = 1'b1;
      repeat (B) step();
      feeding = 1'b0;
      repeat (3) step();
      backlog = outstanding;
      check(backlog == B, "buffer filled", $sformatf("%0d of %0d results held", backlog, B));
      set_phase(0, 100, 0, 0, T - 1, 100);
      credit_exact = 1'b1;
      repeat (backlog + 40) step();
      credit_exact = 1'b0;
      span = last_sent - first_sent + 1;
      check(sent_in_phase == backlog && span == backlog, "backlog sent at one a cycle", $sformatf(
            "%0d of %0d results in %0d cycles", sent_in_phase, backlog, span));
      drain("backlog");
    end

    // Random traffic, TREADY and credits
    if (phase_on("random")) begin
      for (int round = 0; round < 6; round++) begin
        set_phase(urange(20, 100), urange(30, 100), urange(10, 60), urange(1, 6), urange(0, T - 1),
                  urange(0, 80));
        feeding = 1'b1;
        repeat (8000) step();
        drain("random");
      end
    end

    // Fixed path to TVALID, sparse results with credits and TREADY open
    if (phase_on("latency")) begin
      set_phase(0, 100, 30, 255, -1, 0);
      give_credits();
      feeding = 1'b1;
      check_latency = 1'b1;
      repeat (300) begin
        result_pct = 100;
        step();
        result_pct = 0;
        repeat (urange(2, 6)) step();
      end
      check_latency = 1'b0;
      drain("latency");
    end

    // One tenant at one result a cycle, straight through
    if (phase_on("stream")) begin
      set_phase(100, 100, 30, 255, 0, 100);
      give_credits();
      feeding = 1'b1;
      check_latency = 1'b1;
      repeat (2000) step();
      check_latency = 1'b0;
      span = last_sent - first_sent + 1;
      check(sent_in_phase >= span - 1, "one result a cycle, one tenant", $sformatf(
            "%0d results in %0d cycles", sent_in_phase, span));
      drain("stream");
    end

    // Credits beyond the counter
    if (phase_on("saturate")) begin
      set_phase(0, 100, 100, 255, 1 % T, 100);
      repeat (1200) step();
      credit_pct = 0;
      repeat (3) step();
      check(credits[1%T] == CreditMax, "counter saturates", $sformatf("counter %0d", credits[1%T]));
      check(overflow_seen > 0, "overflow reported", "no overflow pulse");
      set_phase(100, 100, 100, 2, 1 % T, 100);
      feeding = 1'b1;
      repeat (500) step();
      drain("saturate");
    end

    finish();
  end

endmodule
