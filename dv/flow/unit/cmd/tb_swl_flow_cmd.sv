// Unit testbench of swl_flow_cmd

module tb_swl_flow_cmd #(
  parameter int Build = 0,
  parameter int Seed = 1
);
  import swl_flow_pkg::*;

  localparam flow_cfg_t Cfg = flow_cfg(flow_build_e'(Build));
  localparam int T = Cfg.num_tenants;
  localparam int D = Cfg.way_depth;
  localparam int IdxW = $clog2(D);
  localparam int CycleLimit = 3000000;
  localparam int DrainLimit = 400000;
  localparam int LogWindow = 16;
  localparam int InsertTarget = 16;
  localparam string Name = "cmd";

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ready;
  logic cmd_valid;
  logic cmd_ready;
  flow_cmd_t cmd_data;
  logic rsp_valid;
  logic rsp_ready;
  flow_rsp_t rsp_data;
  flow_tenant_cfg_t [T-1:0] tenant_cfg;
  logic matrix_write;
  logic slot_valid;
  logic slot_ready;
  pipe_slot_t slot;
  logic pass_valid;
  pass_result_t pass;
  logic removal_valid;
  logic removal_ready;
  removal_t removal;
  logic event_valid;
  flow_event_t event_data;
  logic event_space;
  entry_count_t [T-1:0] entries;
  logic table_empty;
  logic idle;
  logic insert_pulse;
  logic insert_fail_pulse;
  logic delete_pulse;
  logic aged_pulse;
  tenant_t stat_tenant;
  logic move_pulse;
  logic pass_pulse;
  logic depth_valid;
  logic [DepthBinW-1:0] depth;

  swl_flow_cmd #(
    .Build(flow_build_e'(Build))
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .ready_i(ready),
    .s_cmd_tvalid_i(cmd_valid),
    .s_cmd_tready_o(cmd_ready),
    .s_cmd_tdata_i(cmd_data),
    .m_rsp_tvalid_o(rsp_valid),
    .m_rsp_tready_i(rsp_ready),
    .m_rsp_tdata_o(rsp_data),
    .tenant_cfg_i(tenant_cfg),
    .matrix_write_i(matrix_write),
    .slot_valid_o(slot_valid),
    .slot_ready_i(slot_ready),
    .slot_o(slot),
    .pass_valid_i(pass_valid),
    .pass_i(pass),
    .removal_valid_i(removal_valid),
    .removal_ready_o(removal_ready),
    .removal_i(removal),
    .event_valid_o(event_valid),
    .event_o(event_data),
    .event_space_i(event_space),
    .entries_o(entries),
    .table_empty_o(table_empty),
    .idle_o(idle),
    .insert_o(insert_pulse),
    .insert_fail_o(insert_fail_pulse),
    .delete_o(delete_pulse),
    .aged_o(aged_pulse),
    .stat_tenant_o(stat_tenant),
    .move_o(move_pulse),
    .pass_o(pass_pulse),
    .depth_valid_o(depth_valid),
    .depth_o(depth)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"

  // Run settings
  int latency;
  int ram_delay;
  int index_bits;
  int ready_pct;
  int rsp_pct;
  int space_pct;
  int removal_pct;
  int cmd_pct;
  int matrix_pct;
  bit trace;

  // Hash matrices, the table behind the pipeline and its age view
  matrix_t matrices[Ways];
  flow_entry_t table_q[Ways][D];

  typedef struct packed {
    logic valid;
    tenant_t tenant;
    key_t key;
  } age_view_t;

  age_view_t age_view[Ways][D];
  int applied;
  int handed;

  // Reference table, changed in commit order
  flow_entry_t ref_table[Ways][D];
  int ref_entries[T];

  // Pipeline
  typedef struct {
    int due;
    pipe_slot_t s;
  } pipe_t;

  typedef struct {
    int due;
    pass_result_t r;
  } back_t;

  typedef struct {
    int due;
    age_req_t a;
    key_t key;
  } age_t;

  pipe_t pipe_q[$];
  back_t back_q[$];
  age_t age_q[$];

  // Commands, responses and events
  flow_cmd_t to_send[$];
  flow_cmd_t sent[$];
  flow_cmd_t sent_by_tag[int];
  bit cmd_held;
  int next_tag;
  int next_seq;
  flow_rsp_t rsp_by_seq[int];
  flow_event_t event_by_seq[int];
  int responses;
  int events;
  int handed_at_seq[int];
  int ref_writes;
  int writes_before;
  int event_fifo;

  // Removals
  typedef struct {
    removal_t r;
    age_view_t ghost;
    bit window;
    bit window_sure;
    bit open;
    int limit;
  } removal_rec_t;

  bit removal_held;
  removal_rec_t held;
  removal_rec_t open_removal;
  removal_rec_t open_q[$];
  int removals_dropped;
  bit sweep_on;

  typedef struct {
    int way;
    int index;
    int after;
    int limit;
  } drop_t;

  drop_t dropped_q[$];
  int written_slot[$];
  bit written_valid[$];

  // Counts of the statistics pulses and of the reference
  int seen_insert, seen_fail, seen_delete, seen_aged, seen_moves, seen_passes;
  int exp_insert, exp_fail, exp_delete, exp_aged, exp_moves, passes_handed;
  int seen_depth[DepthBins];
  int exp_depth[DepthBins];

  // Throughput
  int fill_first;
  int fill_last;
  int fill_inserts;

  function automatic key_t random_key();
    key_t k;
    for (int i = 0; i < KeyW / 32; i++) k[i*32+:32] = rand32();
    return k;
  endfunction

  function automatic action_t random_action();
    return {rand32(), rand32()};
  endfunction

  function automatic int cand(int w, tenant_t t, key_t k);
    index_t h = h3(matrices[w], t, k);
    return int'(h) % D;
  endfunction

  function automatic bit holds(flow_entry_t e, tenant_t t, key_t k);
    return e.valid && e.tenant == t && e.key == k;
  endfunction

  function automatic bit enabled(int t);
    return t < T && tenant_cfg[t].enable;
  endfunction

  // Matrices restricted to the low index bits, so that keys collide
  task automatic new_matrices(int bits);
    for (int w = 0; w < Ways; w++) begin
      for (int i = 0; i < HashInW; i++) begin
        matrices[w][i] = index_t'(rand32() & ((1 << bits) - 1));
      end
    end
  endtask

  task automatic clear_tables();
    for (int w = 0; w < Ways; w++) begin
      for (int i = 0; i < D; i++) begin
        table_q[w][i] = '0;
        ref_table[w][i] = '0;
        age_view[w][i] = '0;
      end
    end
    for (int t = 0; t < T; t++) ref_entries[t] = 0;
  endtask

  // Reference search, breadth first in the stated node order
  typedef struct {
    int way;
    int index;
    int level;
    int parent;
    flow_entry_t e;
  } node_t;

  function automatic bit on_chain(node_t nodes[$], int n, int w, int i);
    int p = n;
    while (p >= 0) begin
      if (nodes[p].way == w && nodes[p].index == i) return 1'b1;
      p = nodes[p].parent;
    end
    return 1'b0;
  endfunction

  function automatic void reference_insert(flow_cmd_t c, inout flow_rsp_t e);
    node_t nodes[$];
    int idx[Ways];
    flow_entry_t fresh;
    fresh = '0;
    fresh.valid = 1'b1;
    fresh.tenant = c.tenant;
    fresh.key = c.key;
    fresh.action = c.action;
    for (int w = 0; w < Ways; w++) idx[w] = cand(w, c.tenant, c.key);
    for (int w = 0; w < Ways; w++) begin
      if (!ref_table[w][idx[w]].valid) begin
        ref_table[w][idx[w]] = fresh;
        e.status = CmdOk;
        e.way = way_t'(w);
        e.index = index_t'(idx[w]);
        return;
      end
    end
    for (int w = 0; w < Ways; w++) begin
      nodes.push_back('{way: w, index: idx[w], level: 1, parent: -1, e: ref_table[w][idx[w]]});
    end
    for (int n = 0; n < nodes.size(); n++) begin
      for (int w = 0; w < Ways; w++) begin
        int i;
        if (w == nodes[n].way) continue;
        i = cand(w, nodes[n].e.tenant, nodes[n].e.key);
        if (on_chain(nodes, n, w, i)) continue;
        if (!ref_table[w][i].valid) begin
          int dw = w;
          int di = i;
          int p = n;
          while (p >= 0) begin
            ref_table[dw][di] = ref_table[nodes[p].way][nodes[p].index];
            dw = nodes[p].way;
            di = nodes[p].index;
            p = nodes[p].parent;
          end
          ref_table[dw][di] = fresh;
          e.status = CmdOk;
          e.way = way_t'(dw);
          e.index = index_t'(di);
          e.moves = moves_t'(nodes[n].level);
          return;
        end
        if (nodes[n].level < MaxMoves) begin
          nodes.push_back('{way: w, index: i, level: nodes[n].level + 1, parent: n,
                            e: ref_table[w][i]});
        end
      end
    end
    e.status = CmdFull;
  endfunction

  // Expected response of a command at its commit, applied to the reference
  function automatic flow_rsp_t reference_command(flow_cmd_t c, int seq);
    flow_rsp_t e;
    int hit_way = -1;
    int hit_index = 0;
    e = '0;
    e.tag = c.tag;
    e.tenant = c.tenant;
    e.seq = seq_t'(seq);
    ref_writes = 0;
    if (c.opcode == OpBad) begin
      e.status = CmdBadOpcode;
      return e;
    end
    if (!enabled(int'(c.tenant))) begin
      e.status = CmdDisabled;
      return e;
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      int i = cand(w, c.tenant, c.key);
      if (holds(ref_table[w][i], c.tenant, c.key)) begin
        hit_way = w;
        hit_index = i;
      end
    end
    if (hit_way >= 0) begin
      e.way = way_t'(hit_way);
      e.index = index_t'(hit_index);
    end
    case (c.opcode)
      OpInsert: begin
        if (hit_way >= 0) begin
          e.status = CmdExists;
        end else if (ref_entries[c.tenant] >= int'(tenant_cfg[c.tenant].entry_limit)) begin
          e.status = CmdQuota;
          exp_fail++;
        end else begin
          reference_insert(c, e);
          if (e.status == CmdOk) begin
            ref_writes = 1 + int'(e.moves);
            ref_entries[c.tenant]++;
            exp_insert++;
            exp_moves += int'(e.moves);
            exp_depth[e.moves]++;
          end else begin
            exp_fail++;
            exp_depth[MaxMoves+1]++;
          end
        end
      end
      OpUpdate: begin
        if (hit_way >= 0) begin
          e.status = CmdOk;
          ref_writes = 1;
          ref_table[hit_way][hit_index].action = c.action;
        end else begin
          e.status = CmdNotFound;
        end
      end
      default: begin
        if (hit_way >= 0) begin
          e.status = CmdOk;
          ref_writes = 1;
          ref_table[hit_way][hit_index] = '0;
          ref_entries[c.tenant]--;
          exp_delete++;
        end else begin
          e.status = CmdNotFound;
        end
      end
    endcase
    return e;
  endfunction

  // Responses and events in commit order
  function automatic void settle();
    forever begin
      if (rsp_by_seq.exists(next_seq)) begin
        flow_rsp_t got = rsp_by_seq[next_seq];
        flow_rsp_t want;
        rsp_by_seq.delete(next_seq);
        if (!sent_by_tag.exists(int'(got.tag))) begin
          fail("response names a sent command", $sformatf("tag %0d", got.tag));
        end else begin
          want = reference_command(sent_by_tag[int'(got.tag)], next_seq);
          sent_by_tag.delete(int'(got.tag));
          check(got.status == want.status, "status as the reference",
                $sformatf("seq %0d tag %0d: %s, expected %s", next_seq, got.tag,
                          got.status.name(), want.status.name()));
          check(got == want, "response fields as the reference",
                $sformatf("seq %0d: got %p expected %p", next_seq, got, want));
          writes_before += ref_writes;
          check(handed_at_seq[next_seq] >= writes_before, "response after its writes",
                $sformatf("seq %0d: %0d writes taken, %0d expected", next_seq,
                          handed_at_seq[next_seq], writes_before));
        end
      end else if (event_by_seq.exists(next_seq)) begin
        flow_event_t ev = event_by_seq[next_seq];
        flow_entry_t e = ref_table[ev.way][ev.index];
        event_by_seq.delete(next_seq);
        check(e.valid && e.tenant == ev.tenant && e.key == ev.key && e.action == ev.action,
              "event names the entry held at its commit",
              $sformatf("seq %0d slot %0d/%0d", next_seq, ev.way, ev.index));
        ref_table[ev.way][ev.index] = '0;
        if (ev.tenant < T) ref_entries[ev.tenant]--;
        writes_before++;
        check(handed_at_seq[next_seq] >= writes_before, "event after its write",
              $sformatf("seq %0d: %0d writes taken, %0d expected", next_seq,
                        handed_at_seq[next_seq], writes_before));
        exp_aged++;
      end else begin
        return;
      end
      next_seq++;
    end
  endfunction

  // A removal that ended without an event must have had its slot written
  // after its write_seq. It ended before the next removal was taken, and the
  // engine may have seen up to two writes still in its skid then.
  function automatic void close_removal(removal_rec_t r);
    if (!r.window) begin
      dropped_q.push_back('{way: int'(r.r.way), index: int'(r.r.index),
                            after: int'(r.r.write_seq), limit: (r.limit < 0) ? handed : r.limit});
    end
    removals_dropped++;
  endfunction

  function automatic void close_all_removals();
    while (open_q.size() > 0) close_removal(open_q.pop_front());
  endfunction

  // The first write to a slot after write number after, or 0
  function automatic int first_write(int way, int index, int after);
    for (int n = after + 1; n <= handed; n++) begin
      if (written_slot[n-1] == way * D + index) return n;
    end
    return 0;
  endfunction

  function automatic void check_drops(bit all);
    while (dropped_q.size() > 0 && (all || dropped_q[0].limit <= handed)) begin
      drop_t d = dropped_q.pop_front();
      bit written = 1'b0;
      for (int n = d.after + 1; n <= d.limit && n <= handed; n++) begin
        if (written_slot[n-1] == d.way * D + d.index) written = 1'b1;
      end
      check(written, "dropped removal had its slot written",
            $sformatf("slot %0d/%0d write_seq %0d", d.way, d.index, d.after));
    end
  endfunction

  task automatic drive();
    // Commands, held until taken
    if (!cmd_held) begin
      cmd_valid = 1'b0;
      if (to_send.size() > 0 && chance(cmd_pct)) begin
        cmd_valid = 1'b1;
        cmd_data = to_send[0];
      end
    end
    rsp_ready = chance(rsp_pct);
    slot_ready = chance(ready_pct);
    matrix_write = chance(matrix_pct);
    // Event FIFO of two, drained at random
    if (event_fifo > 0 && chance(space_pct)) event_fifo--;
    event_space = event_fifo < 2;

    // Pass results after the fixed latency
    pass_valid = 1'b0;
    pass = '0;
    if (back_q.size() > 0 && back_q[0].due <= cycle) begin
      pass_valid = 1'b1;
      pass = back_q.pop_front().r;
      if (trace) $display("[%0d] result tag %h valid %b match %b", cycle, pass.pass_tag,
                          {pass.entry[3].valid, pass.entry[2].valid, pass.entry[1].valid,
                           pass.entry[0].valid}, pass.match);
    end

    // Sweeper: an occupied slot by its age entry
    if (sweep_on && !removal_held && removal_pct > 0 && chance(removal_pct)) begin
      int w = urange(0, Ways - 1);
      int i = urange(0, D - 1);
      if (index_bits < IdxW) i = i % (1 << index_bits);
      if (age_view[w][i].valid) begin
        removal_held = 1'b1;
        held.r = '{way: way_t'(w), index: index_t'(i), tenant: age_view[w][i].tenant,
                   write_seq: write_seq_t'(applied)};
        held.ghost = age_view[w][i];
        held.open = 1'b1;
      end
    end
    removal_valid = removal_held;
    removal = held.r;
  endtask

  // RAM stage of one slot
  function automatic void ram_stage(pipe_slot_t s);
    pass_result_t r;
    r = '0;
    r.pass_tag = s.pass_tag;
    r.kind = s.kind;
    r.tenant = s.tenant;
    r.key = s.key;
    case (s.kind)
      SlotPassKey, SlotPassLoc: begin
        for (int w = 0; w < Ways; w++) begin
          int i = (s.kind == SlotPassKey) ? cand(w, s.tenant, s.key) : int'(s.index);
          r.index[w] = index_t'(i);
          r.entry[w] = table_q[w][i];
          r.match[w] = holds(table_q[w][i], s.tenant, s.key);
        end
        back_q.push_back('{due: cycle + latency - ram_delay, r: r});
      end
      SlotWrite: begin
        flow_entry_t old = table_q[s.way][s.index];
        flow_entry_t e = '0;
        if (s.write_valid) begin
          e.valid = 1'b1;
          e.tenant = s.tenant;
          e.key = s.key;
          e.action = s.action;
        end
        table_q[s.way][s.index] = e;

        // A key written over by another must still be in the table
        if (old.valid && e.valid && !(old.tenant == e.tenant && old.key == e.key)) begin
          bit found = 1'b0;
          for (int w = 0; w < Ways; w++) begin
            if (holds(table_q[w][cand(w, old.tenant, old.key)], old.tenant, old.key)) begin
              found = 1'b1;
            end
          end
          check(found, "a move keeps every key in the table",
                $sformatf("key of slot %0d/%0d lost", s.way, s.index));
        end
        age_q.push_back('{due: cycle + 2, a: '{op: s.age_op, way: s.way, index: s.index,
                                                tenant: s.tenant, src_way: s.src_way,
                                                src_index: s.src_index}, key: s.key});
      end
      default: fail("slot kind", "the engine sent a lookup");
    endcase
  endfunction

  task automatic sample();
    // RAM stage, then the age stage
    while (pipe_q.size() > 0 && pipe_q[0].due <= cycle) ram_stage(pipe_q.pop_front().s);
    while (age_q.size() > 0 && age_q[0].due <= cycle) begin
      age_t entry = age_q.pop_front();
      age_req_t a = entry.a;
      case (a.op)
        AgeFresh: age_view[a.way][a.index] = '{valid: 1'b1, tenant: a.tenant, key: entry.key};
        AgeCopy: age_view[a.way][a.index] = age_view[a.src_way][a.src_index];
        default: age_view[a.way][a.index] = '0;
      endcase
      applied++;
    end

    // Slots handed over
    if (slot_valid && slot_ready) begin
      if (trace) $display("[%0d] slot %s tag %h way %0d index %0d", cycle, slot.kind.name(),
                          slot.pass_tag, slot.way, slot.index);
      pipe_q.push_back('{due: cycle + ram_delay, s: slot});
      if (slot.kind == SlotWrite) begin
        if (trace) $display("[%0d] write %0d/%0d valid %0d age %s", cycle, slot.way, slot.index,
                            slot.write_valid, slot.age_op.name());
        handed++;
        written_slot.push_back(int'(slot.way) * D + int'(slot.index));
        written_valid.push_back(slot.write_valid);
      end else begin
        passes_handed++;
      end
    end

    // Commands
    check(!(matrix_write && cmd_ready), "no command taken in a matrix write cycle",
          "s_cmd_tready_o high with matrix_write_i");
    if (cmd_valid && cmd_ready) begin
      flow_cmd_t c = to_send.pop_front();
      sent.push_back(c);
      sent_by_tag[int'(c.tag)] = c;
      cmd_held = 1'b0;
      if (fill_first < 0) fill_first = cycle;
    end else begin
      cmd_held = cmd_valid;
    end

    // Responses, in command order
    if (rsp_valid && rsp_ready) begin
      if (sent.size() == 0) begin
        fail("response for a sent command", "response with nothing outstanding");
      end else begin
        flow_cmd_t c = sent.pop_front();
        check(rsp_data.tag == c.tag && rsp_data.tenant == c.tenant, "responses in command order",
              $sformatf("tag %0d, expected %0d", rsp_data.tag, c.tag));
      end
      check(!rsp_by_seq.exists(int'(rsp_data.seq)) && !event_by_seq.exists(int'(rsp_data.seq))
            && int'(rsp_data.seq) >= next_seq, "sequence number used once",
            $sformatf("seq %0d", rsp_data.seq));
      rsp_by_seq[int'(rsp_data.seq)] = rsp_data;
      handed_at_seq[int'(rsp_data.seq)] = handed;
      responses++;
      fill_last = cycle;
      if (rsp_data.status == CmdOk && sent_by_tag.exists(int'(rsp_data.tag))
          && sent_by_tag[int'(rsp_data.tag)].opcode == OpInsert) begin
        fill_inserts++;
      end
    end

    // Events
    if (event_valid) begin
      if (trace) $display("[%0d] event %0d/%0d seq %0d", cycle, event_data.way, event_data.index,
                          event_data.seq);
      check(event_space, "event only with space", "event_valid without event_space");
      // The event belongs to the oldest removal of its slot that saw its
      // entry and whose slot was first written by this removal after the
      // sweeper's read. The removals taken before that one were dropped.
      begin
        int pick = -1;
        foreach (open_q[j]) begin
          int n = first_write(int'(open_q[j].r.way), int'(open_q[j].r.index),
                              int'(open_q[j].r.write_seq));
          if (pick < 0 && open_q[j].r.way == event_data.way && open_q[j].r.index == event_data.index
              && open_q[j].ghost.tenant == event_data.tenant
              && open_q[j].ghost.key == event_data.key && n > 0 && !written_valid[n-1]
              && !open_q[j].window_sure) begin
            pick = j;
          end
        end
        check(pick >= 0, "event for a removal of the entry the sweeper saw",
              $sformatf("event for slot %0d/%0d", event_data.way, event_data.index));
        for (int j = 0; j < pick; j++) close_removal(open_q.pop_front());
        if (pick >= 0) void'(open_q.pop_front());
      end
      check(!rsp_by_seq.exists(int'(event_data.seq)) && int'(event_data.seq) >= next_seq,
            "sequence number used once", $sformatf("seq %0d", event_data.seq));
      event_by_seq[int'(event_data.seq)] = event_data;
      handed_at_seq[int'(event_data.seq)] = handed;
      event_fifo++;
      events++;
    end

    // Removals taken
    if (removal_valid && removal_ready) begin
      if (trace) $display("[%0d] removal %0d/%0d write_seq %0d handed %0d", cycle, held.r.way,
                          held.r.index, held.r.write_seq, handed);
      if (open_q.size() > 0 && open_q[$].limit < 0) open_q[$].limit = handed + 2;
      open_removal = held;
      open_removal.window = (handed + 2 - int'(held.r.write_seq)) > LogWindow;
      open_removal.window_sure = (handed - int'(held.r.write_seq)) > LogWindow;
      open_removal.limit = -1;
      open_q.push_back(open_removal);
      removal_held = 1'b0;
    end

    // Statistics
    seen_insert += int'(insert_pulse);
    seen_fail += int'(insert_fail_pulse);
    seen_delete += int'(delete_pulse);
    seen_aged += int'(aged_pulse);
    seen_moves += int'(move_pulse);
    seen_passes += int'(pass_pulse);
    if (depth_valid) seen_depth[depth]++;
    check(int'(insert_pulse) + int'(insert_fail_pulse) + int'(delete_pulse) + int'(aged_pulse)
          <= 1, "at most one commit a cycle", "two commit pulses");

    check_drops(1'b0);
    settle();
  endtask

  task automatic finish();
    string name = Name;
    void'($value$plusargs("name=%s", name));
    $display("responses %0d, events %0d, dropped removals %0d, writes %0d, passes %0d", responses,
             events, removals_dropped, handed, passes_handed);
    $display("INSERTs by moves from 0, then FULL: %p", seen_depth);
    begin
      int live = 0;
      for (int w = 0; w < Ways; w++) for (int i = 0; i < D; i++) live += int'(age_view[w][i].valid);
      $display("age view %0d valid, applied %0d, sweep %0d", live, applied, sweep_on);
    end
    close_checks(name);
  endtask

  // Wait until the engine and the pipeline are quiet
  task automatic drain(string label);
    int n = 0;
    while (n < DrainLimit && (to_send.size() > 0 || cmd_held || sent.size() > 0)) begin
      step();
      n++;
    end
    sweep_on = 1'b0;
    while (n < DrainLimit && !(to_send.size() == 0 && !cmd_held && sent.size() == 0 && idle
           && pipe_q.size() == 0 && back_q.size() == 0 && age_q.size() == 0 && !slot_valid
           && !removal_held && !removal_valid)) begin
      step();
      n++;
    end
    check(n < DrainLimit, "engine drains", $sformatf("%s: not idle after %0d cycles", label, n));
    repeat (4) step();
  endtask

  // Table, counts and statistics against the reference while quiet
  task automatic compare(string label);
    int wrong = 0;
    if (trace) $display("[%0d] compare %s", cycle, label);
    close_all_removals();
    check_drops(1'b1);
    for (int w = 0; w < Ways; w++) begin
      for (int i = 0; i < D; i++) begin
        if (table_q[w][i] != ref_table[w][i]) wrong++;
      end
    end
    check(wrong == 0, "table as the reference", $sformatf("%s: %0d slots differ", label, wrong));
    check(rsp_by_seq.size() == 0 && event_by_seq.size() == 0, "no gap in sequence numbers",
          $sformatf("%s: %0d responses and %0d events waiting", label, rsp_by_seq.size(),
                    event_by_seq.size()));
    for (int t = 0; t < T; t++) begin
      check(int'(entries[t]) == ref_entries[t], "entries per tenant",
            $sformatf("%s: tenant %0d has %0d, expected %0d", label, t, entries[t],
                      ref_entries[t]));
    end
    check(table_empty == (ref_entries.sum() == 0), "table_empty", label);
    check(seen_insert == exp_insert && seen_fail == exp_fail && seen_delete == exp_delete
          && seen_aged == exp_aged && seen_moves == exp_moves, "statistics pulses",
          $sformatf("%s: %0d/%0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d/%0d", label, seen_insert,
                    seen_fail, seen_delete, seen_aged, seen_moves, exp_insert, exp_fail,
                    exp_delete, exp_aged, exp_moves));
    for (int d = 0; d < DepthBins; d++) begin
      check(seen_depth[d] == exp_depth[d], "depth histogram",
            $sformatf("%s: bin %0d has %0d, expected %0d", label, d, seen_depth[d], exp_depth[d]));
    end
    check(seen_passes == passes_handed, "one pass pulse per pass", label);
  endtask

  function automatic flow_cmd_t make_cmd(cmd_op_e op, int tenant, key_t k);
    flow_cmd_t c = '0;
    c.opcode = op;
    c.tenant = tenant_t'(tenant);
    c.tag = tag_t'(next_tag);
    c.key = k;
    c.action = random_action();
    next_tag = (next_tag + 1) % 65536;
    return c;
  endfunction

  task automatic configure(int limit_tenant, int limit);
    for (int t = 0; t < T; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].enable = (t != T - 1);
      tenant_cfg[t].entry_limit = limit_t'(4 * D);
    end
    if (limit_tenant >= 0) tenant_cfg[limit_tenant].entry_limit = limit_t'(limit);
  endtask

  // Random commands on a small pool of keys per tenant
  task automatic mixed(int count, int pool);
    key_t keys[$];
    for (int i = 0; i < pool; i++) keys.push_back(random_key());
    for (int n = 0; n < count; n++) begin
      int r = urange(0, 99);
      int t = urange(0, 2);
      cmd_op_e op = (r < 55) ? OpInsert : (r < 70) ? OpUpdate : (r < 96) ? OpDelete : OpBad;
      if (chance(3)) t = urange(0, 15);
      to_send.push_back(make_cmd(op, t, keys[urange(0, pool - 1)]));
    end
  endtask

  // Reset in the middle of traffic: everything held is gone
  task automatic reset_engine();
    running = 1'b0;
    rst_n = 1'b0;
    ready = 1'b0;
    @(negedge clk);
    #1;
    check(!cmd_ready && !rsp_valid && !slot_valid && !event_valid && !removal_ready && idle,
          "outputs low in reset", "a valid or ready output is high during reset");
    repeat (3) @(negedge clk);
    to_send.delete();
    sent.delete();
    sent_by_tag.delete();
    rsp_by_seq.delete();
    event_by_seq.delete();
    pipe_q.delete();
    back_q.delete();
    age_q.delete();
    cmd_held = 1'b0;
    cmd_valid = 1'b0;
    removal_held = 1'b0;
    removal_valid = 1'b0;
    open_removal.open = 1'b0;
    pass_valid = 1'b0;
    next_seq = 0;
    writes_before = 0;
    event_fifo = 0;
    handed_at_seq.delete();
    applied = 0;
    handed = 0;
    clear_tables();
    seen_insert = 0;
    seen_fail = 0;
    seen_delete = 0;
    seen_aged = 0;
    seen_moves = 0;
    exp_insert = 0;
    exp_fail = 0;
    exp_delete = 0;
    exp_aged = 0;
    exp_moves = 0;
    seen_depth = '{default: 0};
    exp_depth = '{default: 0};
    dropped_q.delete();
    written_slot.delete();
    written_valid.delete();
    open_q.delete();
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    ready = 1'b1;
    running = 1'b1;
    repeat (3) step();
    check(idle && table_empty && !rsp_valid && entries == '0, "clean after reset",
          "state left over after reset");
  endtask

  // Tenants enabled and disabled while their commands wait behind a stalled
  // response stream, and matrix writes that close the intake
  task automatic config_change();
    key_t keys[$];
    int late = T - 1;
    for (int i = 0; i < 8; i++) keys.push_back(random_key());
    rsp_pct = 0;
    for (int i = 0; i < 3; i++) to_send.push_back(make_cmd(OpInsert, 0, keys[i]));
    for (int i = 0; i < 2; i++) to_send.push_back(make_cmd(OpInsert, late, keys[i]));
    for (int i = 0; i < 3; i++) to_send.push_back(make_cmd(OpInsert, 2, keys[4+i]));
    repeat (100) step();
    check(sent.size() == 8 && to_send.size() == 0, "queue takes eight commands",
          $sformatf("%0d taken", sent.size()));
    tenant_cfg[late].enable = 1'b1;
    tenant_cfg[2].enable = 1'b0;
    rsp_pct = 70;
    drain("config");
    compare("config");
    tenant_cfg[late].enable = 1'b0;
    tenant_cfg[2].enable = 1'b1;
    matrix_pct = 30;
    mixed(200, 24);
    drain("matrix writes");
    compare("matrix writes");
    matrix_pct = 0;
  endtask

  // New keys of one tenant, committed and compared
  task automatic load(int count, int tenant);
    for (int n = 0; n < count; n++) to_send.push_back(make_cmd(OpInsert, tenant, random_key()));
    drain("load");
    compare("load");
  endtask

  // A removal waits for event space that never comes while commands of
  // another tenant arrive. They must commit and answer, and the removal goes
  // once the event stream drains.
  task automatic event_stall();
    int start;
    int answered;
    configure(-1, 0);
    load(40, 0);

    space_pct = 0;
    removal_pct = 100;
    sweep_on = 1'b1;
    start = cycle;
    while (cycle - start < 5000 && !(!event_space && !removal_ready)) step();
    check(!event_space && !removal_ready, "a removal waits for event space",
          $sformatf("event FIFO %0d, removal_ready %b", event_fifo, removal_ready));
    removal_pct = 0;
    repeat (200) step();

    answered = responses;
    for (int n = 0; n < 12; n++) to_send.push_back(make_cmd(OpInsert, 1, random_key()));
    for (int n = 0; n < 4; n++) to_send.push_back(make_cmd(OpDelete, 1, random_key()));
    start = cycle;
    while (cycle - start < 3000 && (to_send.size() > 0 || cmd_held || sent.size() > 0)) step();
    $display("event stream held: %0d of 16 commands answered in %0d cycles, %0d events",
             responses - answered, cycle - start, events);
    check(responses - answered == 16 && !event_space, "commands answered while events wait",
          $sformatf("%0d of 16 answered", responses - answered));

    space_pct = 60;
    drain("event stall");
    compare("event stall");
  endtask

  // Commands wait for response space while the sweeper removes entries. The
  // removals must commit and send their events meanwhile.
  task automatic rsp_stall();
    int start;
    int events_at_start;
    configure(-1, 0);
    load(40, 0);

    rsp_pct = 0;
    for (int n = 0; n < 20; n++) to_send.push_back(make_cmd(OpInsert, 1, random_key()));
    repeat (400) step();
    check(sent.size() == 10 && to_send.size() == 10, "commands wait for response space",
          $sformatf("%0d taken, %0d left", sent.size(), to_send.size()));

    events_at_start = events;
    space_pct = 100;
    removal_pct = 100;
    sweep_on = 1'b1;
    start = cycle;
    while (cycle - start < 3000 && events - events_at_start < 20) step();
    $display("response stream held: %0d removals committed in %0d cycles", events - events_at_start,
             cycle - start);
    check(events - events_at_start >= 20 && sent.size() == 10,
          "removals commit while responses wait",
          $sformatf("%0d events", events - events_at_start));
    removal_pct = 0;

    rsp_pct = 70;
    drain("response stall");
    compare("response stall");
  endtask

  // INSERTs of new random keys from empty to 80% full, no lookups
  task automatic throughput();
    int target = (4 * D * 8) / 10;
    real per_insert;
    new_matrices(IdxW);
    configure(-1, 0);
    fill_first = -1;
    fill_inserts = 0;
    ready_pct = 100;
    rsp_pct = 100;
    cmd_pct = 100;
    for (int n = 0; n < target; n++) to_send.push_back(make_cmd(OpInsert, 0, random_key()));
    drain("fill");
    per_insert = real'(fill_last - fill_first) / real'(fill_inserts);
    $display("fill to 80%%: %0d INSERTs OK of %0d in %0d cycles, %.2f cycles each", fill_inserts,
             target, fill_last - fill_first, per_insert);
    check(per_insert <= real'(InsertTarget), "INSERT rate to 80% full",
          $sformatf("%.2f cycles per INSERT, target %0d", per_insert, InsertTarget));
    compare("fill");
  endtask

  initial begin
    int seed;
    int rounds;
    string phase;

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    trace = $test$plusargs("trace");
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());
    if (!$value$plusargs("latency=%d", latency)) latency = urange(4, 8);
    ram_delay = latency / 2;
    if (!$value$plusargs("index_bits=%d", index_bits)) index_bits = 3;
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("rsp=%d", rsp_pct)) rsp_pct = 70;
    if (!$value$plusargs("space=%d", space_pct)) space_pct = 60;
    if (!$value$plusargs("removals=%d", removal_pct)) removal_pct = 0;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    if (!$value$plusargs("phase=%s", phase)) phase = "mixed";
    cmd_pct = 80;
    matrix_pct = 0;
    $display("latency %0d, index bits %0d, ready %0d%%, removals %0d%%", latency, index_bits,
             ready_pct, removal_pct);

    ready = 1'b0;
    cmd_valid = 1'b0;
    cmd_data = '0;
    rsp_ready = 1'b0;
    matrix_write = 1'b0;
    slot_ready = 1'b0;
    pass_valid = 1'b0;
    pass = '0;
    removal_valid = 1'b0;
    removal = '0;
    event_space = 1'b0;
    removal_held = 1'b0;
    open_removal.open = 1'b0;
    sweep_on = 1'b1;
    writes_before = 0;
    event_fifo = 0;
    fill_first = -1;
    seen_depth = '{default: 0};
    exp_depth = '{default: 0};
    configure(1, 6);
    new_matrices(index_bits);
    clear_tables();

    repeat (5) @(negedge clk);
    check(!cmd_ready && !rsp_valid && !slot_valid && !event_valid && !removal_ready,
          "outputs low in reset", "a valid or ready output is high during reset");
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    #1;
    check(!cmd_ready && !removal_ready, "nothing taken before ready", "ready output high");
    ready = 1'b1;
    running = 1'b1;

    if (phase == "throughput") begin
      throughput();
    end else if (phase == "config") begin
      config_change();
    end else if (phase == "event_stall") begin
      event_stall();
    end else if (phase == "rsp_stall") begin
      rsp_stall();
    end else begin
      for (int r = 0; r < rounds; r++) begin
        mixed(400, 24);
        if (phase == "reset" && r == 1) begin
          repeat (urange(50, 300)) step();
          reset_engine();
          continue;
        end
        drain($sformatf("round %0d", r));
        compare($sformatf("round %0d", r));
        sweep_on = 1'b1;
      end
    end
    finish();
  end

endmodule
