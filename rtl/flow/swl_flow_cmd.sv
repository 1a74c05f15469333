// Command engine of the flow table. Commands wait in a queue of eight and
// each one sends its pass into the pipeline as soon as it is queued. The head
// commits when its pass is still valid by the write log (otherwise the pass
// is made again), taking turns with the sweeper's removals, and every write
// enters the log as it is handed to the pipeline. An INSERT whose four
// candidates are taken hands over to the cuckoo search.
module swl_flow_cmd
  import swl_flow_pkg::*;
  import swl_flow_cmd_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    parameter flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic s_cmd_tvalid_i,
    output logic s_cmd_tready_o,
    input flow_cmd_t s_cmd_tdata_i,
    output logic m_rsp_tvalid_o,
    input logic m_rsp_tready_i,
    output flow_rsp_t m_rsp_tdata_o,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input logic matrix_write_i,
    output logic slot_valid_o,
    input logic slot_ready_i,
    output pipe_slot_t slot_o,
    input logic pass_valid_i,
    input pass_result_t pass_i,
    input logic removal_valid_i,
    output logic removal_ready_o,
    input removal_t removal_i,
    output logic event_valid_o,
    output flow_event_t event_o,
    input logic event_space_i,
    output entry_count_t [T-1:0] entries_o,
    output logic table_empty_o,
    output logic idle_o,
    output logic insert_o,
    output logic insert_fail_o,
    output logic delete_o,
    output logic aged_o,
    output tenant_t stat_tenant_o,
    output logic move_o,
    output logic pass_o,
    output logic depth_valid_o,
    output logic [DepthBinW-1:0] depth_o
);

  `include "swl_assert.svh"

  localparam int unsigned Q = CmdQueueDepth;

  // A response waits until the writes numbered up to need have been taken by
  // admission, so that a lookup accepted after it sees the command
  typedef struct packed {
    write_seq_t need;
    flow_rsp_t  rsp;
  } pending_rsp_t;

  // Writes up to number need taken by admission
  function automatic logic taken(write_seq_t handed, write_seq_t need);
    write_seq_t ahead;
    ahead = need - handed;
    return ahead == '0 || ahead[WriteSeqW-1];
  endfunction

  function automatic logic tenant_enabled(flow_tenant_cfg_t [T-1:0] cfg, tenant_t tenant);
    logic enabled;
    enabled = 1'b0;
    for (int unsigned t = 0; t < T; t++) begin
      if (tenant == tenant_t'(t)) begin
        enabled = cfg[t].enable;
      end
    end
    return enabled;
  endfunction

  function automatic logic needs_pass(flow_tenant_cfg_t [T-1:0] cfg, cmd_op_e opcode,
                                      tenant_t tenant);
    return (opcode != OpBad) && tenant_enabled(cfg, tenant);
  endfunction

  function automatic logic [QueueIdxW-1:0] next_entry(logic [QueueIdxW-1:0] entry);
    return (entry == QueueIdxW'(Q - 1)) ? '0 : entry + QueueIdxW'(1);
  endfunction

  // Queue
  logic [Q-1:0] valid_q;
  flow_cmd_t [Q-1:0] cmd_q;
  pass_state_e [Q-1:0] pass_state_q;
  write_seq_t [Q-1:0] snapshot_q;
  logic [Q-1:0][Ways-1:0] match_q;
  logic [Q-1:0][Ways-1:0] occupied_q;
  index_t [Q-1:0][Ways-1:0] index_q;
  node_key_t [Q-1:0][Ways-1:0] occupant_q;
  logic [QueueIdxW-1:0] head_q;
  logic [QueueIdxW-1:0] tail_q;
  logic [QueueCountW-1:0] count_q;
  logic accept;

  // Write log
  slot_loc_t [LogDepth-1:0] log_q;
  write_seq_t write_count_q;
  logic write_push;
  slot_loc_t write_loc;

  // Slot issue
  logic outbox_in_valid;
  logic outbox_in_ready;
  cmd_write_t outbox_in;
  logic outbox_valid;
  cmd_write_t outbox_out;
  logic [$clog2(Q+1)-1:0] outbox_count;
  logic skid_in_valid;
  logic skid_in_ready;
  cmd_write_t skid_in;
  cmd_write_t skid_out;
  logic prefetch_valid;
  logic [QueueIdxW-1:0] prefetch_entry;
  logic removal_pick;
  logic prefetch_pick;

  // Pass results
  logic result_valid_q;
  pass_result_t result_q;
  cmd_tag_t result_tag;
  logic command_result;
  logic command_stale;

  // Removal
  logic removal_valid_q;
  removal_t removal_q;
  logic removal_drop_q;
  pass_state_e removal_state_q;
  flow_entry_t removal_entry_q;
  logic removal_accept;
  slot_loc_t removal_loc;
  logic removal_stale;
  logic removal_result;
  logic removal_waits;
  logic removal_gone;
  logic removal_can;
  logic removal_commit;

  // Commit
  logic turn_removal_q;
  seq_t seq_q;
  entry_count_t [T-1:0] entries_q;
  logic engine_free;
  flow_cmd_t head;
  logic head_valid;
  logic head_tenant_ok;
  logic head_needs_pass;
  logic head_ready;
  logic command_can;
  logic command_go;
  logic present;
  way_t match_way;
  logic has_free;
  way_t free_way;
  logic over_quota;
  logic search_start;
  logic rsp_push;
  logic rsp_ready;
  logic rsp_valid;
  logic rsp_released;
  write_seq_t rsp_writes;
  pending_rsp_t rsp_in;
  pending_rsp_t rsp_out;
  write_seq_t handed_q;
  logic event_pending_q;
  flow_event_t event_q;
  write_seq_t event_need_q;
  logic event_released;
  flow_rsp_t rsp;
  logic insert_done;
  logic insert_failed;
  logic delete_done;
  logic [DepthBinW-1:0] depth;

  // Search
  logic search_busy;
  logic search_pass_valid;
  pipe_slot_t search_pass;
  logic search_write_valid;
  cmd_write_t search_write;
  logic search_done;
  logic search_found;
  moves_t search_moves;
  slot_loc_t search_placed;
  slot_loc_t [Ways-1:0] start_slot;
  occupant_t new_occupant;

  // Intake
  assign s_cmd_tready_o = ready_i && !matrix_write_i && (count_q != QueueCountW'(Q));
  assign accept = s_cmd_tvalid_i && s_cmd_tready_o;

  // Oldest queued command that needs a pass
  always_comb begin
    logic [QueueIdxW-1:0] entry;
    prefetch_valid = 1'b0;
    prefetch_entry = '0;
    entry = head_q;
    for (int unsigned i = 0; i < Q; i++) begin
      if (!prefetch_valid && valid_q[entry] && pass_state_q[entry] == PassNone && needs_pass(
              tenant_cfg_i, cmd_q[entry].opcode, cmd_q[entry].tenant
          )) begin
        prefetch_valid = 1'b1;
        prefetch_entry = entry;
      end
      entry = next_entry(entry);
    end
  end

  // Slot issue: writes first, then search passes, the removal's pass and the
  // commands' passes
  assign removal_waits = removal_valid_q && !removal_drop_q;
  assign removal_pick = !outbox_valid && !search_pass_valid && removal_waits
      && (removal_state_q == PassNone);
  assign prefetch_pick = !outbox_valid && !search_pass_valid && !removal_pick && prefetch_valid;
  assign skid_in_valid = outbox_valid || search_pass_valid || removal_pick || prefetch_pick;

  always_comb begin
    cmd_tag_t tag;
    tag = '0;
    skid_in = '0;
    if (outbox_valid) begin
      skid_in = outbox_out;
    end else if (search_pass_valid) begin
      skid_in.slot = search_pass;
    end else if (removal_pick) begin
      tag.kind = TagRemoval;
      skid_in.slot.kind = SlotPassLoc;
      skid_in.slot.tenant = removal_q.tenant;
      skid_in.slot.way = removal_q.way;
      skid_in.slot.index = removal_q.index;
      skid_in.slot.pass_tag = pass_tag_t'(tag);
    end else begin
      tag.kind = TagCommand;
      tag.entry = prefetch_entry;
      skid_in.slot.kind = SlotPassKey;
      skid_in.slot.tenant = cmd_q[prefetch_entry].tenant;
      skid_in.slot.key = cmd_q[prefetch_entry].key;
      skid_in.slot.pass_tag = pass_tag_t'(tag);
    end
  end

  assign write_push = outbox_valid && skid_in_ready;
  assign write_loc  = '{way: outbox_out.slot.way, index: outbox_out.slot.index};

  swl_skid #(
      .Width($bits(cmd_write_t))
  ) u_slot (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(skid_in_valid),
      .in_ready_o(skid_in_ready),
      .in_data_i(skid_in),
      .out_valid_o(slot_valid_o),
      .out_ready_i(slot_ready_i),
      .out_data_o(skid_out)
  );

  assign slot_o = skid_out.slot;
  assign pass_o = slot_valid_o && slot_ready_i && (skid_out.slot.kind != SlotWrite);
  assign move_o = slot_valid_o && slot_ready_i && (skid_out.slot.kind == SlotWrite)
      && skid_out.move;

  // Writes of the current commit, handed to the pipeline in order
  swl_fifo #(
      .Depth(Q),
      .Width($bits(cmd_write_t))
  ) u_outbox (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(outbox_in_valid),
      .in_ready_o(outbox_in_ready),
      .in_data_i(outbox_in),
      .out_valid_o(outbox_valid),
      .out_ready_i(skid_in_ready),
      .out_data_o(outbox_out),
      .count_o(outbox_count)
  );

  // Pass results, registered on arrival
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= pass_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_valid_i) begin
      result_q <= pass_i;
    end
  end

  assign result_tag = cmd_tag_t'(result_q.pass_tag);
  assign command_result = result_valid_q && (result_tag.kind == TagCommand);
  assign removal_result = result_valid_q && (result_tag.kind == TagRemoval);

  // A pass is stale when a write numbered above its snapshot hit one of its
  // candidates. The write handed over in this cycle is not in the log yet.
  always_comb begin
    write_seq_t age;
    age = write_count_q - snapshot_q[result_tag.entry];
    command_stale = (age > write_seq_t'(LogDepth));
    for (int unsigned e = 0; e < LogDepth; e++) begin
      if (write_seq_t'(e) < age && log_q[e].index == result_q.index[log_q[e].way]) begin
        command_stale = 1'b1;
      end
    end
    if (write_push && write_loc.index == result_q.index[write_loc.way]) begin
      command_stale = 1'b1;
    end
  end

  // A removal is dropped once a write numbered above its write_seq hit its slot
  always_comb begin
    write_seq_t age;
    slot_loc_t  loc;
    age = write_count_q - removal_i.write_seq;
    loc = '{way: removal_i.way, index: removal_i.index};
    removal_stale = (age > write_seq_t'(LogDepth));
    for (int unsigned e = 0; e < LogDepth; e++) begin
      if (write_seq_t'(e) < age && log_q[e] == loc) begin
        removal_stale = 1'b1;
      end
    end
    if (write_push && write_loc == loc) begin
      removal_stale = 1'b1;
    end
  end

  // Head of the queue
  assign head = cmd_q[head_q];
  assign head_valid = (count_q != '0);
  assign head_tenant_ok = tenant_enabled(tenant_cfg_i, head.tenant);
  assign head_needs_pass = (head.opcode != OpBad) && head_tenant_ok;
  assign head_ready = head_valid && (pass_state_q[head_q] != PassIssued)
      && (!head_needs_pass || pass_state_q[head_q] == PassHave);

  // One commit at a time, once the writes of the last one are handed over.
  // When the head command and the removal can both commit they take turns.
  // A side that waits for its own output space (response FIFO, event FIFO)
  // never holds the turn, so a stalled stream cannot stop the other one.
  assign engine_free = (outbox_count == '0) && !search_busy;
  assign command_can = head_ready && engine_free && rsp_ready;
  assign removal_can = removal_waits && (removal_state_q == PassHave) && !removal_gone
      && engine_free && event_space_i && !event_pending_q;
  assign command_go = command_can && !(removal_can && turn_removal_q);

  always_comb begin
    present   = |match_q[head_q];
    has_free  = (occupied_q[head_q] != '1);
    match_way = '0;
    free_way  = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (match_q[head_q][w]) begin
        match_way = way_t'(w);
      end
      if (!occupied_q[head_q][w]) begin
        free_way = way_t'(w);
      end
    end
    over_quota = 1'b0;
    for (int unsigned t = 0; t < T; t++) begin
      if (head.tenant == tenant_t'(t)) begin
        over_quota = (LimitW'(entries_q[t]) >= tenant_cfg_i[t].entry_limit);
      end
    end
  end

  // Decision of the head command
  always_comb begin
    cmd_write_t write;
    logic write_valid;
    slot_loc_t hit;
    slot_loc_t spot;

    hit = '{way: match_way, index: index_q[head_q][match_way]};
    spot = '{way: free_way, index: index_q[head_q][free_way]};
    write = '0;
    write.slot.kind = SlotWrite;
    write.slot.tenant = head.tenant;
    write_valid = 1'b0;
    search_start = 1'b0;
    insert_done = 1'b0;
    insert_failed = 1'b0;
    delete_done = 1'b0;
    depth = '0;
    rsp_writes = '0;

    rsp = '0;
    rsp.tag = head.tag;
    rsp.tenant = head.tenant;
    rsp.seq = seq_q;

    if (head.opcode == OpBad) begin
      rsp.status = CmdBadOpcode;
    end else if (!head_tenant_ok) begin
      rsp.status = CmdDisabled;
    end else begin
      case (head.opcode)
        OpInsert: begin
          if (present) begin
            rsp.status = CmdExists;
            rsp.way = hit.way;
            rsp.index = hit.index;
          end else if (over_quota) begin
            rsp.status = CmdQuota;
            insert_failed = 1'b1;
          end else if (has_free) begin
            rsp.status = CmdOk;
            rsp.way = spot.way;
            rsp.index = spot.index;
            write_valid = 1'b1;
            write.slot.key = head.key;
            write.slot.action = head.action;
            write.slot.way = spot.way;
            write.slot.index = spot.index;
            write.slot.write_valid = 1'b1;
            write.slot.age_op = AgeFresh;
            write.slot.src_way = spot.way;
            write.slot.src_index = spot.index;
            insert_done = 1'b1;
          end else begin
            search_start = 1'b1;
          end
        end
        OpUpdate: begin
          if (present) begin
            rsp.status = CmdOk;
            rsp.way = hit.way;
            rsp.index = hit.index;
            write_valid = 1'b1;
            write.slot.key = head.key;
            write.slot.action = head.action;
            write.slot.way = hit.way;
            write.slot.index = hit.index;
            write.slot.write_valid = 1'b1;
            write.slot.age_op = AgeCopy;
            write.slot.src_way = hit.way;
            write.slot.src_index = hit.index;
          end else begin
            rsp.status = CmdNotFound;
          end
        end
        OpDelete: begin
          if (present) begin
            rsp.status = CmdOk;
            rsp.way = hit.way;
            rsp.index = hit.index;
            write_valid = 1'b1;
            write.slot.way = hit.way;
            write.slot.index = hit.index;
            write.slot.age_op = AgeClear;
            write.slot.src_way = hit.way;
            write.slot.src_index = hit.index;
            delete_done = 1'b1;
          end else begin
            rsp.status = CmdNotFound;
          end
        end
        default: rsp.status = CmdBadOpcode;
      endcase
    end

    if (!command_go) begin
      insert_done   = 1'b0;
      insert_failed = 1'b0;
      delete_done   = 1'b0;
      search_start  = 1'b0;
      write_valid   = 1'b0;
    end

    // The search answers in the cycle it ends
    if (search_done) begin
      rsp.status = search_found ? CmdOk : CmdFull;
      rsp.way = search_found ? search_placed.way : '0;
      rsp.index = search_found ? search_placed.index : '0;
      rsp.moves = search_found ? search_moves : '0;
      insert_done = search_found;
      insert_failed = !search_found;
      depth = search_found ? DepthBinW'(search_moves) : DepthBinW'(MaxMoves + 1);
      rsp_writes = search_found ? write_seq_t'(search_moves) + write_seq_t'(1) : '0;
    end else begin
      rsp_writes = write_seq_t'(write_valid);
    end

    // Removal and command writes never meet: they commit in different cycles
    outbox_in_valid = 1'b0;
    outbox_in = '0;
    if (search_write_valid) begin
      outbox_in_valid = 1'b1;
      outbox_in = search_write;
    end else if (removal_commit) begin
      outbox_in_valid = 1'b1;
      outbox_in.slot.kind = SlotWrite;
      outbox_in.slot.tenant = removal_q.tenant;
      outbox_in.slot.way = removal_q.way;
      outbox_in.slot.index = removal_q.index;
      outbox_in.slot.age_op = AgeClear;
      outbox_in.slot.src_way = removal_q.way;
      outbox_in.slot.src_index = removal_q.index;
    end else if (write_valid) begin
      outbox_in_valid = 1'b1;
      outbox_in = write;
    end
  end

  assign rsp_push = (command_go && !search_start) || search_done;
  assign rsp_in = '{need: write_count_q + rsp_writes, rsp: rsp};

  // Search
  assign new_occupant = '{tenant: head.tenant, key: head.key, action: head.action};

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      start_slot[w] = '{way: way_t'(w), index: index_q[head_q][w]};
    end
  end

  swl_flow_cmd_search u_search (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(search_start),
      .new_i(new_occupant),
      .start_slot_i(start_slot),
      .start_node_i(occupant_q[head_q]),
      .busy_o(search_busy),
      .pass_valid_o(search_pass_valid),
      .pass_ready_i(skid_in_ready && !outbox_valid),
      .pass_o(search_pass),
      .result_valid_i(result_valid_q && (result_tag.kind == TagSearch)),
      .result_i(result_q),
      .write_valid_o(search_write_valid),
      .write_ready_i(outbox_in_ready),
      .write_o(search_write),
      .done_o(search_done),
      .found_o(search_found),
      .moves_o(search_moves),
      .placed_o(search_placed)
  );

  // Removal
  assign removal_ready_o = ready_i && !removal_valid_q;
  assign removal_loc = '{way: removal_q.way, index: removal_q.index};
  assign removal_accept = removal_valid_i && removal_ready_o;
  assign removal_gone = removal_valid_q && (removal_state_q != PassIssued)
      && (removal_drop_q || (removal_state_q == PassHave
      && (!removal_entry_q.valid || removal_entry_q.tenant != removal_q.tenant)));
  assign removal_commit = removal_can && !(command_can && !turn_removal_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      removal_valid_q <= 1'b0;
      removal_drop_q  <= 1'b0;
      removal_state_q <= PassNone;
    end else begin
      if (removal_accept) begin
        removal_valid_q <= 1'b1;
        removal_drop_q  <= removal_stale;
        removal_state_q <= PassNone;
      end else begin
        if (removal_gone || removal_commit) begin
          removal_valid_q <= 1'b0;
        end
        if (write_push && removal_valid_q && write_loc == removal_loc) begin
          removal_drop_q <= 1'b1;
        end
        if (removal_pick && skid_in_ready) begin
          removal_state_q <= PassIssued;
        end
        if (removal_result) begin
          removal_state_q <= PassHave;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (removal_accept) begin
      removal_q <= removal_i;
    end
    if (removal_result) begin
      removal_entry_q <= result_q.entry[removal_q.way];
    end
  end

  // The event leaves once the removal's write has been taken by admission.
  // Space for it was seen at the commit and only this unit fills the event
  // FIFO, so the space is still there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_pending_q <= 1'b0;
    end else if (removal_commit) begin
      event_pending_q <= 1'b1;
    end else if (event_valid_o) begin
      event_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (removal_commit) begin
      event_q <= '{
          reserved: '0,
          seq: seq_q,
          index: removal_q.index,
          way: removal_q.way,
          tenant: removal_q.tenant,
          action: removal_entry_q.action,
          key: removal_entry_q.key
      };
      event_need_q <= write_count_q + write_seq_t'(1);
    end
  end

  assign event_released = taken(handed_q, event_need_q);
  assign event_valid_o = event_pending_q && event_released && event_space_i;
  assign event_o = event_q;

  // Queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      pass_state_q <= {Q{PassNone}};
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Q; e++) begin
        // A write to a candidate of a held pass sends it again
        if (write_push && pass_state_q[e] == PassHave
            && index_q[e][write_loc.way] == write_loc.index) begin
          pass_state_q[e] <= PassNone;
        end
      end
      if (prefetch_pick && skid_in_ready) begin
        pass_state_q[prefetch_entry] <= PassIssued;
      end
      if (command_result) begin
        pass_state_q[result_tag.entry] <= command_stale ? PassNone : PassHave;
      end
      if (rsp_push) begin
        valid_q[head_q] <= 1'b0;
        pass_state_q[head_q] <= PassNone;
        head_q <= next_entry(head_q);
      end
      if (accept) begin
        valid_q[tail_q] <= 1'b1;
        pass_state_q[tail_q] <= PassNone;
        tail_q <= next_entry(tail_q);
      end
      count_q <= count_q + QueueCountW'(accept) - QueueCountW'(rsp_push);
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      cmd_q[tail_q] <= s_cmd_tdata_i;
    end
    if (prefetch_pick && skid_in_ready) begin
      snapshot_q[prefetch_entry] <= write_count_q;
    end
    if (command_result) begin
      for (int w = 0; w < Ways; w++) begin
        match_q[result_tag.entry][w] <= result_q.match[w];
        occupied_q[result_tag.entry][w] <= result_q.entry[w].valid;
        index_q[result_tag.entry][w] <= result_q.index[w];
        occupant_q[result_tag.entry][w] <= '{
            tenant: result_q.entry[w].tenant,
            key: result_q.entry[w].key
        };
      end
    end
  end

  // Write log and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_count_q <= '0;
    end else if (write_push) begin
      write_count_q <= write_count_q + write_seq_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_push) begin
      log_q[0] <= write_loc;
      for (int unsigned e = 1; e < LogDepth; e++) begin
        log_q[e] <= log_q[e-1];
      end
    end
  end

  // Sequence numbers, turns and entry counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
      turn_removal_q <= 1'b0;
      entries_q <= '0;
    end else begin
      if (rsp_push || removal_commit) begin
        seq_q <= seq_q + seq_t'(1);
      end
      if (rsp_push) begin
        turn_removal_q <= 1'b1;
      end else if (removal_commit) begin
        turn_removal_q <= 1'b0;
      end
      for (int unsigned t = 0; t < T; t++) begin
        if (insert_done && head.tenant == tenant_t'(t)) begin
          entries_q[t] <= entries_q[t] + entry_count_t'(1);
        end
        if ((delete_done && head.tenant == tenant_t'(t))
            || (removal_commit && removal_q.tenant == tenant_t'(t))) begin
          entries_q[t] <= entries_q[t] - entry_count_t'(1);
        end
      end
    end
  end

  // Responses in command order
  swl_fifo #(
      .Depth(2),
      .Width($bits(pending_rsp_t))
  ) u_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(rsp_push),
      .in_ready_o(rsp_ready),
      .in_data_i(rsp_in),
      .out_valid_o(rsp_valid),
      .out_ready_i(m_rsp_tready_i && rsp_released),
      .out_data_o(rsp_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rsp_released   = taken(handed_q, rsp_out.need);
  assign m_rsp_tvalid_o = rsp_valid && rsp_released;
  assign m_rsp_tdata_o  = rsp_out.rsp;

  // Write slots taken by admission
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handed_q <= '0;
    end else if (slot_valid_o && slot_ready_i && skid_out.slot.kind == SlotWrite) begin
      handed_q <= handed_q + write_seq_t'(1);
    end
  end

  // Counters and statistics
  assign entries_o = entries_q;
  assign table_empty_o = (entries_q == '0);
  assign idle_o = (count_q == '0) && !removal_valid_q && !event_pending_q && (outbox_count == '0)
      && !search_busy;
  assign insert_o = insert_done;
  assign insert_fail_o = insert_failed;
  assign delete_o = delete_done;
  assign aged_o = removal_commit;
  assign stat_tenant_o = removal_commit ? removal_q.tenant : head.tenant;
  assign depth_valid_o = insert_done || (search_done && !search_found);
  assign depth_o = depth;

  // Fields the engine does not use
  logic unused_fields;

  assign unused_fields = ^{result_tag.zero, result_tag.epoch, removal_q.write_seq,
                           removal_entry_q.zero, head.reserved};

  `SWL_ASSERT_HANDSHAKE(SlotSteady, slot_valid_o, slot_ready_i, slot_o)
  `SWL_ASSERT_HANDSHAKE(RspSteady, m_rsp_tvalid_o, m_rsp_tready_i, m_rsp_tdata_o)
  `SWL_ASSERT(OneCommit, !(rsp_push && removal_commit))
  `SWL_ASSERT(CommitWhenAble, (command_can || removal_can) |-> (command_go || removal_commit))
  `SWL_ASSERT(SearchAnswersHead, search_done |-> head_valid && head.opcode == OpInsert)
  `SWL_ASSERT(ResponseRoom, rsp_push |-> rsp_ready)
  `SWL_ASSERT(OutboxRoom, outbox_in_valid |-> outbox_in_ready)
  `SWL_ASSERT(EventSpace, event_valid_o |-> event_space_i)
  `SWL_ASSERT(SearchStartsQuiet, search_start |-> outbox_count == '0)
  `SWL_ASSERT(
      ExpectedCommandPass,
      command_result |-> valid_q[result_tag.entry] && pass_state_q[result_tag.entry] == PassIssued)
  `SWL_ASSERT(ExpectedRemovalPass,
              removal_result |-> removal_valid_q && removal_state_q == PassIssued)
  `SWL_ASSERT(NoTransferBeforeReady, !ready_i |-> !accept && !removal_accept)
  `SWL_ASSERT(QueueCount, count_q <= QueueCountW'(Q))

endmodule
