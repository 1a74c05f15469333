// Unit testbench of swl_flow_age

module tb_swl_flow_age #(
    parameter int Build = 0,
    parameter int Seed  = 1
);
  import swl_flow_pkg::*;

  localparam flow_build_e FlowBuild = flow_build_e'(Build);
  localparam flow_cfg_t Cfg = flow_cfg(FlowBuild);
  localparam int T = Cfg.num_tenants;
  localparam int D = Cfg.way_depth;
  localparam int Slots = Ways * D;
  localparam int PipeDepth = 8;
  localparam int StreamStages = 3;
  localparam int BufferDepth = 16;
  localparam int EventDepth = 4;
  localparam int Ring = 64;
  localparam int Never = 1 << 30;
  localparam string Name = "age";

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done;
  flow_tenant_cfg_t [T-1:0] tenant_cfg;
  logic sweep_enable;
  interval_t sweep_interval;
  logic age_valid;
  age_req_t age_req;
  logic drain_req;
  logic removal_valid;
  logic removal_ready;
  removal_t removal;
  logic event_valid;
  flow_event_t event_data;
  logic event_space;
  logic m_event_tvalid;
  logic m_event_tready;
  flow_event_t m_event_tdata;

  swl_flow_age #(
      .Build(FlowBuild),
      .MarkPipeDepth(PipeDepth),
      .MarkBufferDepth(BufferDepth)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .init_done_o(init_done),
      .tenant_cfg_i(tenant_cfg),
      .sweep_enable_i(sweep_enable),
      .sweep_interval_i(sweep_interval),
      .age_valid_i(age_valid),
      .age_i(age_req),
      .drain_req_o(drain_req),
      .removal_valid_o(removal_valid),
      .removal_ready_i(removal_ready),
      .removal_o(removal),
      .event_valid_i(event_valid),
      .event_i(event_data),
      .event_space_o(event_space),
      .m_event_tvalid_o(m_event_tvalid),
      .m_event_tready_i(m_event_tready),
      .m_event_tdata_o(m_event_tdata)
  );

  always #5 clk = ~clk;

  int CycleLimit = 100000;

  `include "tb_common.svh"

  // Run settings
  string mode = "random";
  int interval = 4;
  int run_sweeps = 6;
  int fill_percent = 50;
  int insert_percent = 4;
  int delete_percent = 1;
  int move_percent = 2;
  int update_percent = 1;
  int mark_percent = 60;
  int hot_percent = 30;
  int near_percent = 10;
  int move_mark_percent = 30;
  int removal_ready_percent = 80;
  int event_ready_percent = 80;
  int limit_max = 3;
  int reset_at = -1;
  bit toggle = 1'b0;
  int sweep_min_interval;

  // Table model, per slot
  bit occ[Slots];
  int tenant_of[Slots];
  int key_of[Slots];
  int twin[Slots];
  bit hot[Slots];
  int act_sweep[Slots];
  bit act_hit[Slots];
  int moves[Slots];
  int last_write[Slots];
  bit removal_live[Slots];
  int key_home[int];
  int age_limit[T];
  int next_key;
  int writes;
  int occupied;

  // A move writes its destination first and its source some cycles later
  bit move_busy;
  int move_src;
  int move_due;
  int premark_src;
  int premark_dst;

  // Activity, applied to the model when it reaches the write stage
  typedef enum int {
    ActMark,
    ActFresh,
    ActCopy,
    ActUpdate,
    ActClear
  } act_e;

  typedef struct {
    int   due;
    act_e kind;
    int   slot;
    int   src;
    int   key;
    int   tenant;
  } act_t;

  act_t act_queue[$];

  // Age entries as the requests leave them, and the visit in progress
  age_entry_t model_entry[Slots];
  bit redirect_valid;
  int redirect_src;
  int redirect_dst;
  bit visit_open;
  int visit_slot;
  age_entry_t visit_snapshot;
  age_entry_t visit_seen;
  bit visit_touched;

  // Removal engine and event stream
  bit engine_busy;
  removal_t engine_removal;
  flow_event_t event_expect[$];
  int event_count;
  int event_fifo;
  int commit_seq;
  int removals_committed;
  int removals_dropped;

  // Sweeps, empty slots and buffer figures
  int sweeps_done;
  logic last_parity;
  int sweep_start;
  int hole_ring[Ring];
  int holes;
  int drain_cycles;
  int visits;
  int lookups;
  int hot_marks;
  int max_buffer;
  int full_holds;
  int cycles_ready;
  int marked_copies;
  int reset_cycle;
  bit in_reset;
  int hot_slot;

  function automatic int way_of(int s);
    return s / D;
  endfunction

  function automatic int index_of(int s);
    return s % D;
  endfunction

  function automatic key_t key_bits(int key);
    key_t k;
    for (int i = 0; i < KeyW / 32; i++) k[i*32+:32] = key * 32'h9E37_79B9 + i;
    return k;
  endfunction

  function automatic action_t action_bits(int key);
    return {16'hA5A5, 32'(key)};
  endfunction

  function automatic int interval_eff();
    return (interval < MinSweepInterval) ? MinSweepInterval : interval;
  endfunction

  function automatic int random_slot(bit want_occ, int avoid_way);
    for (int tries = 0; tries < 16; tries++) begin
      int s = urange(0, Slots - 1);
      if (occ[s] == want_occ && twin[s] < 0 && way_of(
              s
          ) != avoid_way && !(move_busy && s == move_src)) begin
        return s;
      end
    end
    return -1;
  endfunction

  // Full write sequence number of a 16-bit one, never ahead of writes
  function automatic int full_seq(write_seq_t seq);
    write_seq_t behind = write_seq_t'(writes) - seq;
    return writes - int'(behind);
  endfunction

  task automatic clear_model();
    foreach (occ[s]) begin
      model_entry[s] = '0;
      occ[s] = 1'b0;
      tenant_of[s] = 0;
      key_of[s] = -1;
      twin[s] = -1;
      hot[s] = 1'b0;
      act_sweep[s] = Never;
      act_hit[s] = 1'b0;
      moves[s] = 0;
      last_write[s] = 0;
      removal_live[s] = 1'b0;
    end
    key_home.delete();
    redirect_valid = 1'b0;
    visit_open = 1'b0;
    act_queue.delete();
    event_expect.delete();
    foreach (hole_ring[i]) hole_ring[i] = 0;
    writes = 0;
    occupied = 0;
    move_busy = 1'b0;
    premark_src = -1;
    engine_busy = 1'b0;
    event_count = 0;
    event_fifo = 0;
    commit_seq = 0;
    sweeps_done = 0;
    last_parity = 1'b0;
    hot_slot = -1;
  endtask

  // Stimulus helpers
  task automatic send(age_op_e op, int slot, int tenant, int src);
    age_valid = 1'b1;
    age_req.op = op;
    age_req.way = way_t'(way_of(slot));
    age_req.index = index_t'(index_of(slot));
    age_req.tenant = tenant_t'(tenant);
    age_req.src_way = way_t'(way_of(src));
    age_req.src_index = index_t'(index_of(src));
    if (op != AgeMark) begin
      writes++;
      last_write[slot]   = writes;
      removal_live[slot] = 1'b0;
    end
  endtask

  task automatic queue_act(act_e kind, int slot, int src, int key);
    act_queue.push_back('{due: cycle + StreamStages, kind: kind, slot: slot, src: src,
                        key: key, tenant: int'(age_req.tenant)});
  endtask

  task automatic do_insert(int s);
    int key = next_key++;
    int tenant = urange(0, T - 1);
    occ[s] = 1'b1;
    occupied++;
    tenant_of[s] = tenant;
    key_of[s] = key;
    hot[s] = chance(hot_percent);
    act_sweep[s] = Never;
    key_home[key] = s;
    send(AgeFresh, s, tenant, s);
    queue_act(ActFresh, s, s, key);
  endtask

  task automatic do_clear(int s);
    if (occ[s]) occupied--;
    if (key_of[s] >= 0 && key_home.exists(key_of[s]) && key_home[key_of[s]] == s) begin
      key_home.delete(key_of[s]);
    end
    occ[s] = 1'b0;
    key_of[s] = -1;
    hot[s] = 1'b0;
    act_sweep[s] = Never;
    send(AgeClear, s, 0, s);
    queue_act(ActClear, s, s, -1);
  endtask

  task automatic do_update(int s);
    send(AgeCopy, s, tenant_of[s], s);
    queue_act(ActUpdate, s, s, key_of[s]);
  endtask

  task automatic start_move(int src, int dst);
    occ[dst] = 1'b1;
    occupied++;
    tenant_of[dst] = tenant_of[src];
    key_of[dst] = key_of[src];
    hot[dst] = hot[src];
    act_sweep[dst] = Never;
    twin[src] = dst;
    twin[dst] = src;
    send(AgeCopy, dst, tenant_of[src], src);
    queue_act(ActCopy, dst, src, key_of[src]);
    move_busy = 1'b1;
    move_src  = src;
    move_due  = cycle + urange(1, 6);
  endtask

  // The source is cleared, or a new key takes it as the end of a chain
  task automatic finish_move();
    int src = move_src;
    int dst = twin[src];
    twin[src] = -1;
    twin[dst] = -1;
    key_home[key_of[dst]] = dst;
    key_of[src] = -1;
    occ[src] = 1'b0;
    occupied--;
    move_busy = 1'b0;
    if (chance(50)) begin
      do_insert(src);
    end else begin
      do_clear(src);
    end
  endtask

  task automatic do_mark(int s);
    int target = s;
    if (twin[s] >= 0 && way_of(twin[s]) < way_of(s)) target = twin[s];
    send(AgeMark, target, tenant_of[s], target);
    queue_act(ActMark, target, target, key_of[s]);
    lookups++;
  endtask

  // Model update at the write stage
  task automatic apply_act(act_t a);
    unique case (a.kind)
      ActFresh: begin
        if (occ[a.slot] && key_of[a.slot] == a.key) begin
          act_sweep[a.slot] = sweeps_done;
          act_hit[a.slot] = 1'b0;
          moves[a.slot] = 0;
        end
      end
      ActMark: begin
        if (key_home.exists(a.key)) begin
          int home = key_home[a.key];
          act_sweep[home] = sweeps_done;
          act_hit[home] = 1'b1;
          moves[home] = 0;
          if (twin[home] >= 0) begin
            act_sweep[twin[home]] = sweeps_done;
            act_hit[twin[home]] = 1'b1;
            moves[twin[home]] = 0;
          end
        end
      end
      ActCopy: begin
        if (occ[a.slot] && key_of[a.slot] == a.key) begin
          act_sweep[a.slot] = act_sweep[a.src];
          act_hit[a.slot] = act_hit[a.src];
          moves[a.slot] = moves[a.src] + 1;
        end
      end
      ActUpdate: begin
        if (occ[a.slot] && key_of[a.slot] == a.key) moves[a.slot]++;
      end
      default: ;
    endcase
  endtask

  // The sweeper has read the slot in this sweep
  function automatic bit slot_visited(int s);
    int pos = int'(dut.u_sweep.pos_way_q) * D + int'(dut.u_sweep.pos_index_q);
    return s < pos || (s == pos && dut.u_sweep.stage_q >= 2'd2);
  endfunction

  function automatic age_entry_t visit_result(age_entry_t e, bit parity);
    age_entry_t n = e;
    if (e.hit) begin
      n.hit = 1'b0;
      n.age = '0;
      n.parity = parity;
    end else if (e.parity != parity) begin
      n.age = (e.age == '1) ? e.age : e.age + age_t'(1);
      n.parity = parity;
    end
    return n;
  endfunction

  // The parity of a marked entry carries no meaning
  function automatic bit same_entry(age_entry_t a, age_entry_t b);
    if (a.hit && b.hit) begin
      a.parity = 1'b0;
      b.parity = 1'b0;
    end
    return a == b;
  endfunction

  // Age entries at the write stage, from the rule of each operation
  task automatic apply_entry(act_t a);
    bit parity = sweeps_done[0];
    int slot = a.slot;
    age_entry_t e;

    if (a.kind != ActMark && redirect_valid && slot == redirect_src) redirect_valid = 1'b0;
    unique case (a.kind)
      ActMark: begin
        if (redirect_valid && slot == redirect_src) slot = redirect_dst;
        model_entry[slot] = '{
            valid: 1'b1,
            tenant: tenant_t'(a.tenant),
            hit: 1'b1,
            age: '0,
            parity: 1'b0
        };
      end
      ActFresh: begin
        model_entry[slot] = '{
            valid: 1'b1,
            tenant: tenant_t'(a.tenant),
            hit: 1'b0,
            age: '0,
            parity: slot_visited(slot) ? parity : !parity
        };
      end
      ActCopy, ActUpdate: begin
        e = model_entry[a.src];
        e.parity = (e.parity == parity || slot_visited(slot)) ? parity : !parity;
        model_entry[slot] = e;
        if (a.kind == ActCopy) begin
          redirect_valid = 1'b1;
          redirect_src   = a.src;
          redirect_dst   = slot;
        end
      end
      default: model_entry[slot] = '0;
    endcase
    if (visit_open && slot == visit_slot) visit_touched = 1'b1;
  endtask

  task automatic apply_due();
    while (act_queue.size() > 0 && act_queue[0].due <= cycle) begin
      act_t a = act_queue.pop_front();
      apply_act(a);
      apply_entry(a);
    end
  endtask

  // Visit checks: the entry read, the cancel rule, the new entry and removal
  task automatic check_visit();
    bit parity = sweeps_done[0];
    age_entry_t next;
    bit remove;
    int limit;

    if (dut.u_sweep.stage_q == 2'd2) visit_seen = dut.u_sweep.current;
    if (!dut.u_sweep.done || !visit_open) return;
    visit_open = 1'b0;
    if (!dut.u_sweep.commit) begin
      check(visit_touched, "visit cancel rule", $sformatf(
            "slot %0d/%0d cancelled untouched", way_of(visit_slot), index_of(visit_slot)));
      return;
    end
    check(!visit_touched, "visit cancel rule", $sformatf(
          "slot %0d/%0d written after its read", way_of(visit_slot), index_of(visit_slot)));
    check(same_entry(visit_seen, visit_snapshot), "visit read", $sformatf(
          "slot %0d/%0d read %p, model %p",
          way_of(
              visit_slot
          ),
          index_of(
              visit_slot
          ),
          visit_seen,
          visit_snapshot
          ));
    if (!visit_snapshot.valid) return;
    next   = visit_result(visit_snapshot, parity);
    limit  = age_limit[int'(visit_snapshot.tenant)%T];
    remove = !visit_snapshot.hit && limit != 0 && int'(next.age) >= limit;
    check(dut.u_sweep.next_q == next && dut.u_sweep.remove_q == remove, "visit result", $sformatf(
          "slot %0d/%0d wrote %p remove %0d, model %p remove %0d",
          way_of(
              visit_slot
          ),
          index_of(
              visit_slot
          ),
          dut.u_sweep.next_q,
          dut.u_sweep.remove_q,
          next,
          remove
          ));
    model_entry[visit_slot] = next;
  endtask

  // Entries that must have been condemned by the end of the last sweep
  task automatic check_deadlines();
    int late = 0;
    for (int s = 0; s < Slots; s++) begin
      int limit;
      if (!occ[s] || act_sweep[s] == Never || removal_live[s]) continue;
      limit = age_limit[tenant_of[s]];
      if (limit == 0) continue;
      if (sweeps_done > act_sweep[s] + limit + 1 + moves[s]) begin
        late++;
        if (late <= 3) begin
          fail("removed in time", $sformatf(
               "slot %0d/%0d tenant %0d limit %0d: last activity in sweep %0d, %0d moves, now %0d",
               way_of(
                   s
               ),
               index_of(
                   s
               ),
               tenant_of[s],
               limit,
               act_sweep[s],
               moves[s],
               sweeps_done
               ));
        end
      end
    end
    check(late == 0, "removed in time", "");
  endtask

  // Removal engine
  task automatic engine_commit();
    int s = int'(engine_removal.way) * D + int'(engine_removal.index);
    int full = full_seq(engine_removal.write_seq);

    // Commands commit one at a time, so a removal waits for a move to end
    if (twin[s] >= 0) return;
    engine_busy = 1'b0;
    if (last_write[s] > full || !occ[s] || tenant_of[s] != int'(engine_removal.tenant)) begin
      removals_dropped++;
      removal_live[s] = 1'b0;
      return;
    end
    event_valid = 1'b1;
    event_data = '0;
    event_data.key = key_bits(key_of[s]);
    event_data.action = action_bits(key_of[s]);
    event_data.tenant = tenant_t'(tenant_of[s]);
    event_data.way = way_t'(way_of(s));
    event_data.index = index_t'(index_of(s));
    event_data.seq = seq_t'(commit_seq++);
    event_expect.push_back(event_data);
    event_count++;
    removals_committed++;
    if (s == hot_slot) fail("hot key kept", $sformatf("hot slot %0d removed", s));
    do_clear(s);
  endtask

  // Stimulus per mode
  task automatic drive_traffic();
    int s;
    int r;

    if (engine_busy && event_space) begin
      engine_commit();
      if (age_valid) return;
    end

    if (move_busy && cycle >= move_due) begin
      finish_move();
      return;
    end

    // A copy right after a mark of its source, which may still wait in the
    // mark buffer, and marks of a key while it sits in two slots
    if (premark_src >= 0) begin
      if (occ[premark_src] && !occ[premark_dst] && twin[premark_src] < 0) begin
        start_move(premark_src, premark_dst);
      end
      premark_src = -1;
      return;
    end
    if (move_busy && chance(move_mark_percent)) begin
      do_mark(move_src);
      return;
    end

    // A mark of a slot on the sweeper's way driven in the cycle the visit
    // reads, so that it meets the visit's write and waits in the buffer, and
    // a copy of that slot in the next cycle
    if (mode == "copy_marked" && !move_busy && dut.u_sweep.start) begin
      int way = int'(dut.u_sweep.pos_way_q);
      int visit = way * D + int'(dut.u_sweep.pos_index_q);
      if (occ[visit]) begin
        for (int tries = 0; tries < 16; tries++) begin
          int src = way * D + urange(0, D - 1);
          if (src != visit && occ[src] && twin[src] < 0) begin
            int dst = random_slot(1'b0, -1);
            if (dst >= 0) begin
              premark_src = src;
              premark_dst = dst;
              do_mark(src);
              return;
            end
          end
        end
      end
    end

    if (mode == "hot") begin
      if (hot_slot >= 0) begin
        do_mark(hot_slot);
        hot_marks++;
      end
      return;
    end

    // Marks on the sweeper's way, many just ahead of it, so that buffered
    // marks meet visits
    if (mode == "spread") begin
      int way = int'(dut.u_sweep.pos_way_q);
      int ahead = int'(dut.u_sweep.pos_index_q);
      bit near = chance(near_percent);
      for (int tries = 0; tries < 16; tries++) begin
        s = way * D + (near ? (ahead + urange(0, 3)) % D : urange(0, D - 1));
        if (occ[s] && (near || hot[s])) begin
          do_mark(s);
          return;
        end
      end
      return;
    end

    r = urange(0, 99);
    if (r < insert_percent) begin
      if (occupied * 100 < fill_percent * Slots) begin
        s = random_slot(1'b0, -1);
        if (s >= 0) do_insert(s);
      end
      return;
    end
    r -= insert_percent;
    if (r < delete_percent) begin
      if (occupied * 100 > (fill_percent - 10) * Slots) begin
        s = random_slot(1'b1, -1);
        if (s >= 0) do_clear(s);
      end
      return;
    end
    r -= delete_percent;
    if (r < move_percent) begin
      if (!move_busy) begin
        int src = random_slot(1'b1, -1);
        if (chance(50)) begin
          int candidate = int'(dut.u_sweep.pos_way_q) * D + urange(0, D - 1);
          if (occ[candidate] && twin[candidate] < 0) src = candidate;
        end
        if (src >= 0) begin
          int dst = random_slot(1'b0, way_of(src));
          if (dst >= 0 && chance(50)) begin
            premark_src = src;
            premark_dst = dst;
            do_mark(src);
          end else if (dst >= 0) begin
            start_move(src, dst);
          end
        end
      end
      return;
    end
    r -= move_percent;
    if (r < update_percent) begin
      s = random_slot(1'b1, -1);
      if (s >= 0) do_update(s);
      return;
    end
    r -= update_percent;
    if (r < mark_percent) begin
      for (int tries = 0; tries < 16; tries++) begin
        s = urange(0, Slots - 1);
        if (occ[s] && (hot[s] || chance(10))) begin
          do_mark(s);
          return;
        end
      end
    end
  endtask

  task automatic drive();
    bit hole;

    age_valid = 1'b0;
    age_req = '0;
    event_valid = 1'b0;
    event_data = '0;
    removal_ready = 1'b0;
    m_event_tready = 1'b0;

    // Reset under traffic
    if (reset_at >= 0 && cycle == reset_at) begin
      rst_n = 1'b0;
      in_reset = 1'b1;
      reset_cycle = cycle;
      return;
    end
    if (in_reset) begin
      if (cycle < reset_cycle + 3) return;
      if (!rst_n) begin
        rst_n = 1'b1;
        clear_model();
        reset_cycle = cycle;
        return;
      end
      check(!m_event_tvalid && !removal_valid && !drain_req, "quiet after reset",
            "a valid output is up during initialization");
      if (!init_done) begin
        check(cycle - reset_cycle <= D + 1, "initialization time", $sformatf(
              "%0d cycles and not done", cycle - reset_cycle));
        return;
      end
      check(cycle - reset_cycle >= D, "initialization time", $sformatf(
            "done after %0d cycles", cycle - reset_cycle));
      in_reset = 1'b0;
      reset_at = -1;
      sweep_start = cycle;
      sweep_min_interval = interval_eff();
    end
    if (!init_done) return;
    cycles_ready++;

    // Sweeper paused now and then, and a new interval
    if (toggle && chance(1)) begin
      if (sweep_enable && chance(20)) begin
        sweep_enable = 1'b0;
      end else if (!sweep_enable) begin
        sweep_enable = 1'b1;
      end else if (chance(30)) begin
        interval = urange(1, 9);
        sweep_interval = interval_t'(interval);
        if (interval_eff() < sweep_min_interval) sweep_min_interval = interval_eff();
      end
    end
    check(event_space == (event_fifo < EventDepth), "event space", $sformatf(
          "%0d queued", event_fifo));

    // Sweeps, counted at the parity flip
    if (dut.u_sweep.parity_q !== last_parity) begin
      int length = cycle - sweep_start;
      last_parity = dut.u_sweep.parity_q;
      sweeps_done++;
      check(length >= Slots * sweep_min_interval - sweep_min_interval, "sweep length", $sformatf(
            "sweep of %0d cycles, interval %0d", length, sweep_min_interval));
      sweep_start = cycle;
      sweep_min_interval = interval_eff();
      check_deadlines();
      if (sweeps_done >= run_sweeps) begin
        finish();
      end
    end

    while (act_queue.size() > 0 && act_queue[0].due <= cycle) begin
      act_t a = act_queue.pop_front();
      apply_act(a);
      apply_entry(a);
    end
    if (dut.u_sweep.stage_q == 2'd1) begin
      visit_open = 1'b1;
      visit_slot = int'(dut.u_sweep.pos_way_q) * D + int'(dut.u_sweep.pos_index_q);
      visit_snapshot = model_entry[visit_slot];
      visit_touched = 1'b0;
    end

    // Empty slots requested by the age unit
    hole = hole_ring[cycle%Ring] != 0;
    hole_ring[cycle%Ring] = 0;
    hole_ring[(cycle+PipeDepth)%Ring] = drain_req;
    if (drain_req) drain_cycles++;
    if (hole) holes++;

    // Removal handshake
    removal_ready = !engine_busy && chance(removal_ready_percent);
    if (removal_valid && removal_ready) begin
      engine_busy = 1'b1;
      engine_removal = removal;
    end

    if (!hole) drive_traffic();

    // Event stream
    m_event_tready = chance(event_ready_percent);
    if (m_event_tvalid && m_event_tready) begin
      flow_event_t want;
      if (event_expect.size() == 0) begin
        fail("event order", "event with none expected");
      end else begin
        want = event_expect.pop_front();
        check(m_event_tdata == want, "event data", $sformatf(
              "slot %0d/%0d seq %0d", want.way, want.index, want.seq));
      end
      event_count--;
      event_fifo--;
    end
    if (event_valid) event_fifo++;
  endtask

  task automatic sample ();
    int count;

    if (!rst_n || !init_done) return;

    // Removal requests at the sweeper's commit
    if (dut.removal_push) begin
      removal_t r = dut.removal_in;
      int s = int'(r.way) * D + int'(r.index);
      int limit;
      check(full_seq(r.write_seq) <= writes, "write_seq", $sformatf(
            "%0d after %0d writes", r.write_seq, writes));
      if (occ[s] && tenant_of[s] == int'(r.tenant) && last_write[s] <= full_seq(r.write_seq)) begin
        limit = age_limit[tenant_of[s]];
        check(limit != 0, "removal of an aging tenant", $sformatf("tenant %0d", tenant_of[s]));
        if (act_sweep[s] != Never) begin
          check(sweeps_done - act_sweep[s] >= (act_hit[s] ? limit : limit - 1), "kept while hit",
                $sformatf(
                "slot %0d/%0d limit %0d: %s in sweep %0d, removal in sweep %0d",
                way_of(
                    s
                ),
                index_of(
                    s
                ),
                limit,
                act_hit[s] ? "hit" : "written",
                act_sweep[s],
                sweeps_done
                ));
        end
        removal_live[s] = 1'b1;
      end else begin
        check(last_write[s] > full_seq(r.write_seq), "removal of the entry read", $sformatf(
              "slot %0d/%0d tenant %0d, model tenant %0d valid %0d",
              way_of(
                  s
              ),
              index_of(
                  s
              ),
              r.tenant,
              tenant_of[s],
              occ[s]
              ));
      end
    end

    check_visit();
    if (dut.u_sweep.done) visits++;

    // A copy whose source mark still waits in the buffer writes the mark. The
    // source may hold a new key by now, so the tenant is the moving key's.
    if (dut.w_copy && dut.src_marked) begin
      age_entry_t want = '{
          valid: 1'b1,
          tenant: dut.w_q.tenant,
          hit: 1'b1,
          age: '0,
          parity: 1'b0
      };
      marked_copies++;
      check(dut.op_data == want, "copy of a marked source", $sformatf(
            "slot %0d/%0d from %0d/%0d wrote %p, expected %p",
            dut.w_q.way,
            dut.w_q.index,
            dut.w_q.src_way,
            dut.w_q.src_index,
            dut.op_data,
            want
            ));
    end

    count = $countones(dut.u_marks.valid_q);
    if (count > max_buffer) max_buffer = count;
    if (dut.u_sweep.stage_q == 2'd3 && dut.u_sweep.write_q && dut.u_sweep.buffer_full_i &&
        !dut.u_sweep.cancel_q) begin
      full_holds++;
    end
  endtask

  task automatic finish();
    string name = Name;
    int bound;
    void'($value$plusargs("name=%s", name));

    $display(
        "%s: %0d cycles, %0d sweeps, %0d visits, %0d lookups, %0d drain requests, %0d empty slots",
        name, cycles_ready, sweeps_done, visits, lookups, drain_cycles, holes);
    $display("%s: %0d removals, %0d dropped, %0d writes, buffer peak %0d of %0d", name,
             removals_committed, removals_dropped, writes, max_buffer, BufferDepth);
    $display("%s: %0d copies of a source with a buffered mark", name, marked_copies);

    check(max_buffer <= BufferDepth, "buffer never overflows", $sformatf("peak %0d", max_buffer));
    check(full_holds == 0, "sweeper never held by a full buffer", $sformatf("%0d cycles", full_holds
          ));
    check(drain_cycles <= visits + 2, "one drain slot per visit", $sformatf(
          "%0d drain requests for %0d visits", drain_cycles, visits));
    if (mode == "hot") begin
      // One key hit every cycle costs no drain slot at all once its marks merge
      check(drain_cycles <= 2, "hot key merges", $sformatf("%0d drain requests", drain_cycles));
    end
    if (mode == "hot" || mode == "spread") begin
      bound = cycles_ready / interval_eff() + 2;
      check(holes <= bound, "lookup rate", $sformatf(
            "%0d empty slots in %0d cycles", holes, cycles_ready));
    end
    check(removals_committed > 0 || mode == "spread", "removals seen", "none committed");
    if (mode == "copy_marked") begin
      check(marked_copies >= 100, "copies of marked sources", $sformatf("%0d", marked_copies));
    end
    check(sweeps_done >= run_sweeps, "sweeps done", $sformatf("%0d of %0d", sweeps_done, run_sweeps
          ));
    running = 1'b0;
    close_checks(name);
  endtask

  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());

    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("interval=%d", interval));
    void'($value$plusargs("sweeps=%d", run_sweeps));
    void'($value$plusargs("fill=%d", fill_percent));
    void'($value$plusargs("moves=%d", move_percent));
    void'($value$plusargs("marks=%d", mark_percent));
    void'($value$plusargs("hot=%d", hot_percent));
    void'($value$plusargs("near=%d", near_percent));
    void'($value$plusargs("removal_ready=%d", removal_ready_percent));
    void'($value$plusargs("event_ready=%d", event_ready_percent));
    void'($value$plusargs("limit=%d", limit_max));
    void'($value$plusargs("reset_at=%d", reset_at));
    toggle = $test$plusargs("toggle");

    clear_model();
    next_key   = 1;
    CycleLimit = D + (run_sweeps + 2) * Slots * interval_eff() * 2;
    if (reset_at >= 0) CycleLimit += reset_at + D;

    // Tenants age with limits from 1 up, one tenant stays off
    tenant_cfg = '0;
    for (int t = 0; t < T; t++) begin
      age_limit[t] = (t == T - 1) ? 0 : 1 + (t % limit_max);
      if (mode == "hot") age_limit[t] = (t == T - 1) ? 0 : 2;
      tenant_cfg[t].enable = 1'b1;
      tenant_cfg[t].age_limit = age_t'(age_limit[t]);
    end
    sweep_enable = 1'b0;
    sweep_interval = interval_t'(interval);
    age_valid = 1'b0;
    age_req = '0;
    event_valid = 1'b0;
    event_data = '0;
    removal_ready = 1'b0;
    m_event_tready = 1'b0;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check(!init_done, "initialization time", "done at once");
    wait (init_done);
    @(negedge clk);

    // Fill quietly, one write a cycle, then start sweeping
    while (occupied * 100 < fill_percent * Slots) begin
      int s;
      s = random_slot(1'b0, -1);
      age_valid = 1'b0;
      if (s >= 0) do_insert(s);
      @(negedge clk);
      cycle++;
      apply_due();
    end
    age_valid = 1'b0;
    if (mode == "hot") begin
      for (int s = 0; s < D; s++) begin
        if (occ[s] && age_limit[tenant_of[s]] != 0) begin
          hot_slot = s;
          break;
        end
      end
      // The hot key belongs to an aging tenant
      check(hot_slot >= 0 && age_limit[tenant_of[hot_slot]] != 0, "hot key set up", "");
    end
    repeat (4) begin
      @(negedge clk);
      cycle++;
      apply_due();
    end

    sweep_enable = 1'b1;
    sweep_start = cycle;
    sweep_min_interval = interval_eff();
    running = 1'b1;
  end

endmodule
