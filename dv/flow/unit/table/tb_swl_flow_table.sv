// Unit testbench of swl_flow_table against a model of the four ways

module tb_swl_flow_table #(
  parameter int Build = 0,
  parameter int Seed = 1
);
  import swl_flow_pkg::*;

  localparam flow_build_e BuildE = flow_build_e'(Build);
  localparam flow_cfg_t Cfg = flow_cfg(BuildE);
  localparam int T = Cfg.num_tenants;
  localparam int D = Cfg.way_depth;
  localparam int Latency = 4;
  localparam int PoolKeys = 24;
  localparam int CycleLimit = 400000;
  localparam string Name = "table";

  // Slots go to a few indices at both ends of a way, so that keys collide
  // often and the top address bits are used too
  localparam int NearIndices = 8;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done;
  logic in_valid;
  hashed_slot_t in_data;
  logic result_valid;
  table_result_t result;
  logic pass_valid;
  pass_result_t pass;
  logic age_valid;
  age_req_t age;

  swl_flow_table #(
    .Build(BuildE)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .init_done_o(init_done),
    .in_valid_i(in_valid),
    .in_i(in_data),
    .result_valid_o(result_valid),
    .result_o(result),
    .pass_valid_o(pass_valid),
    .pass_o(pass),
    .age_valid_o(age_valid),
    .age_o(age)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"

  // Model of the ways and the outputs it expects, by cycle
  flow_entry_t ways[Ways][D];
  table_result_t expect_result[int];
  pass_result_t expect_pass[int];
  age_req_t expect_age[int];

  // Key pool. Keys come in pairs that differ in a single bit of one compare
  // part, and every key has fixed candidates, like a hash would give.
  key_t pool_key[PoolKeys];
  index_t pool_index[PoolKeys][Ways];

  // Test state
  string test;
  int slots;
  int sent;
  bit traffic;
  int valid_percent;
  int double_hits;
  int hits;
  int misses;
  int disabled_lookups;
  int loc_passes;
  int key_passes;
  int writes;
  bit clearing;
  int clear_index;

  function automatic key_t random_key();
    key_t key;
    for (int i = 0; i < KeyW; i += 32) key[i+:32] = rand32();
    return key;
  endfunction

  function automatic index_t random_index();
    int near = urange(0, NearIndices - 1);
    return chance(50) ? index_t'(near) : index_t'(D - 1 - near);
  endfunction

  function automatic tenant_t random_tenant();
    return tenant_t'(urange(0, (T > 2) ? 2 : T - 1));
  endfunction

  task automatic make_pool();
    for (int k = 0; k < PoolKeys; k += 2) begin
      int flip;
      pool_key[k] = random_key();
      flip = urange(0, KeyW - 1);
      pool_key[k+1] = pool_key[k];
      pool_key[k+1][flip] = ~pool_key[k][flip];
    end
    for (int k = 0; k < PoolKeys; k++) begin
      for (int w = 0; w < Ways; w++) pool_index[k][w] = random_index();
    end
  endtask

  // Expected outputs of one slot, from the model before the slot's own write
  task automatic model_slot(hashed_slot_t hashed, int due);
    pipe_slot_t slot = hashed.slot;
    index_t index[Ways];
    logic [Ways-1:0] match;
    int first;
    pass_result_t p;

    for (int w = 0; w < Ways; w++) begin
      index[w] = (slot.kind inside {SlotLookup, SlotPassKey}) ? hashed.index[w] : slot.index;
    end

    match = '0;
    first = -1;
    for (int w = Ways - 1; w >= 0; w--) begin
      flow_entry_t e = ways[w][index[w]];
      match[w] = e.valid && e.tenant == slot.tenant && e.key == slot.key;
      if (match[w]) first = w;
    end

    unique case (slot.kind)
      SlotLookup: begin
        table_result_t r;
        r.tenant = slot.tenant;
        r.tag = slot.tag;
        r.action = '0;
        if (slot.disabled) begin
          r.status = LookupDisabled;
          disabled_lookups++;
        end else if (first >= 0) begin
          age_req_t a;
          r.status = LookupHit;
          r.action = ways[first][index[first]].action;
          a = '0;
          a.op = AgeMark;
          a.way = way_t'(first);
          a.index = index[first];
          a.tenant = slot.tenant;
          expect_age[due] = a;
          hits++;
          if ($countones(match) > 1) double_hits++;
        end else begin
          r.status = LookupMiss;
          misses++;
        end
        expect_result[due] = r;
      end
      SlotPassKey, SlotPassLoc: begin
        p.pass_tag = slot.pass_tag;
        p.kind = slot.kind;
        p.tenant = slot.tenant;
        p.key = slot.key;
        for (int w = 0; w < Ways; w++) begin
          p.index[w] = index[w];
          p.entry[w] = ways[w][index[w]];
        end
        p.match = match;
        expect_pass[due] = p;
        if (slot.kind == SlotPassKey) key_passes++;
        else loc_passes++;
      end
      default: begin
        flow_entry_t e = '0;
        age_req_t a;
        if (slot.write_valid) begin
          e.valid = 1'b1;
          e.tenant = slot.tenant;
          e.action = slot.action;
          e.key = slot.key;
        end
        ways[slot.way][slot.index] = e;
        a.op = slot.age_op;
        a.way = slot.way;
        a.index = slot.index;
        a.tenant = slot.tenant;
        a.src_way = slot.src_way;
        a.src_index = slot.src_index;
        expect_age[due] = a;
        writes++;
      end
    endcase
  endtask

  function automatic hashed_slot_t random_slot();
    hashed_slot_t hashed;
    int k = urange(0, PoolKeys - 1);
    int pick = urange(0, 99);

    hashed = '0;
    hashed.slot.tenant = random_tenant();
    hashed.slot.key = pool_key[k];
    hashed.slot.tag = tag_t'(rand32());
    hashed.slot.pass_tag = pass_tag_t'(rand32());
    for (int w = 0; w < Ways; w++) hashed.index[w] = pool_index[k][w];

    if (pick < 45) begin
      hashed.slot.kind = SlotLookup;
      hashed.slot.disabled = chance(5);
    end else if (pick < 60) begin
      hashed.slot.kind = SlotPassKey;
    end else if (pick < 70) begin
      hashed.slot.kind = SlotPassLoc;
      hashed.slot.way = way_t'(urange(0, Ways - 1));
      hashed.slot.index = chance(70) ? pool_index[k][urange(0, Ways - 1)] : random_index();
    end else begin
      // Writes mostly at the key's own candidates, so that lookups find them
      int w = urange(0, Ways - 1);
      hashed.slot.kind = SlotWrite;
      hashed.slot.way = way_t'(w);
      hashed.slot.index = chance(80) ? pool_index[k][w] : random_index();
      hashed.slot.write_valid = chance(80);
      hashed.slot.action = action_t'({rand32(), rand32()});
      hashed.slot.age_op = age_op_e'(urange(1, 3));
      hashed.slot.src_way = way_t'(urange(0, Ways - 1));
      hashed.slot.src_index = random_index();
    end

    // Unused fields carry noise, which the table must ignore
    if (hashed.slot.kind != SlotWrite) begin
      hashed.slot.action = action_t'({rand32(), rand32()});
      hashed.slot.write_valid = chance(50);
    end
    if (hashed.slot.kind == SlotLookup || hashed.slot.kind == SlotPassKey) begin
      hashed.slot.index = random_index();
    end
    return hashed;
  endfunction

  function automatic hashed_slot_t clear_slot(int index);
    hashed_slot_t hashed = '0;
    hashed.slot.kind = SlotPassLoc;
    hashed.slot.index = index_t'(index);
    hashed.slot.tenant = random_tenant();
    hashed.slot.key = random_key();
    return hashed;
  endfunction

  // Cycle loop
  task automatic drive();
    in_valid = 1'b0;
    in_data = '0;
    if (rst_n && init_done) begin
      if (clearing && clear_index < D) begin
        in_valid = 1'b1;
        in_data = clear_slot(clear_index);
        model_slot(in_data, cycle + Latency);
        clear_index++;
      end else if (traffic && sent < slots && chance(valid_percent)) begin
        in_valid = 1'b1;
        in_data = random_slot();
        model_slot(in_data, cycle + Latency);
        sent++;
      end
    end
  endtask

  task automatic sample();
    bit want;

    want = expect_result.exists(cycle);
    check(result_valid === want, "result valid", $sformatf("got %b, want %b", result_valid, want));
    if (want && result_valid) begin
      if (result === expect_result[cycle]) check(1'b1, "result", "");
      else fail("result", $sformatf("got %h, want %h", result, expect_result[cycle]));
      expect_result.delete(cycle);
    end

    want = expect_pass.exists(cycle);
    check(pass_valid === want, "pass valid", $sformatf("got %b, want %b", pass_valid, want));
    if (want && pass_valid) begin
      if (pass === expect_pass[cycle]) check(1'b1, "pass", "");
      else fail("pass", $sformatf("got %h, want %h", pass, expect_pass[cycle]));
      expect_pass.delete(cycle);
    end

    want = expect_age.exists(cycle);
    check(age_valid === want, "age valid", $sformatf("got %b, want %b", age_valid, want));
    if (want && age_valid) begin
      if (age === expect_age[cycle]) check(1'b1, "age", "");
      else fail("age", $sformatf("got %h, want %h", age, expect_age[cycle]));
      expect_age.delete(cycle);
    end
  endtask

  task automatic finish();
    string name = Name;
    void'($value$plusargs("name=%s", name));
    $display("%s: %0d slots, %0d writes, %0d hits (%0d in two ways or more), %0d misses,",
             name, sent, writes, hits, double_hits, misses);
    $display("%s: %0d disabled lookups, %0d passes by key, %0d passes by location",
             name, disabled_lookups, key_passes, loc_passes);
    close_checks(name);
  endtask

  // Reset, then count the cycles until every slot is clear
  task automatic reset_and_init();
    int count;

    rst_n = 1'b0;
    expect_result.delete();
    expect_pass.delete();
    expect_age.delete();
    repeat (3) step();
    check(!init_done && !result_valid && !pass_valid && !age_valid, "quiet in reset",
          "an output is up in reset");
    rst_n = 1'b1;
    count = 0;
    while (!init_done) begin
      step();
      count++;
      check(!result_valid && !pass_valid && !age_valid, "quiet in init",
            "an output is up before init is done");
    end
    check(count == D, "init cycles", $sformatf("init took %0d cycles, want %0d", count, D));
    for (int w = 0; w < Ways; w++) begin
      for (int i = 0; i < D; i++) ways[w][i] = '0;
    end
  endtask

  // Every slot of every way reads zero, whatever the RAM held before
  task automatic check_all_clear();
    traffic = 1'b0;
    clear_index = 0;
    clearing = 1'b1;
    while (clear_index < D) step();
    clearing = 1'b0;
    repeat (Latency + 2) step();
  endtask

  task automatic run_traffic(int count);
    slots = sent + count;
    traffic = 1'b1;
    while (sent < slots) step();
    repeat (Latency + 2) step();
    traffic = 1'b0;
  endtask

  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("slots=%d", slots)) slots = 20000;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 85;
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());

    in_valid = 1'b0;
    in_data = '0;
    traffic = 1'b0;
    clearing = 1'b0;
    sent = 0;
    make_pool();
    running = 1'b1;

    reset_and_init();

    if (test == "init") begin
      // The RAMs start with random contents in simulation
      check_all_clear();
      run_traffic(2000);
      check_all_clear();
      reset_and_init();
      check_all_clear();
    end else if (test == "reset") begin
      // Reset under traffic drops the slots in flight and clears the table again
      int total;
      total = slots;
      for (int round = 0; round < 4; round++) begin
        run_traffic(total / 4);
        traffic = 1'b1;
        slots = sent + 1000;
        repeat (urange(1, 6)) step();
        traffic = 1'b0;
        reset_and_init();
        check_all_clear();
      end
    end else begin
      run_traffic(slots);
      check(double_hits > 0, "double hits seen", "no lookup matched two ways");
      check(hits > 0 && misses > 0, "hits and misses seen", "one lookup status never seen");
    end

    repeat (Latency + 2) step();
    check(expect_result.size() == 0 && expect_pass.size() == 0 && expect_age.size() == 0,
          "all outputs seen", "an expected output never came");
    running = 1'b0;
    finish();
  end

endmodule
