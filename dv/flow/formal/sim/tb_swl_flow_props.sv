// Random traffic through the flow table units under proof, with the proven
// properties bound in as concurrent assertions
module tb_swl_flow_props;
  import swl_flow_pkg::*;
  import swl_flow_formal_pkg::*;

  localparam flow_cfg_t CfgProof = '{num_tenants: 2, way_depth: 1024, result_entries: 32};
  localparam int unsigned CycleLimit = 200_000;
  localparam int unsigned Cycles = 100_000;
  localparam int unsigned Units = 2;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  logic ready = 1'b0;

  always #5 clk = !clk;

  `include "tb_common.svh"

  // Completion at the proof size and in the small build
  localparam int unsigned TenantsOf[Units] = '{2, 4};
  localparam int unsigned EntriesOf[Units] = '{32, 64};

  logic [Units-1:0] result_valid;
  table_result_t [Units-1:0] result;
  logic [Units-1:0] credit_valid;
  logic [Units-1:0] credit_ready;
  tenant_t [Units-1:0] credit_tenant;
  logic [Units-1:0][CreditW-1:0] credit_count;
  logic [Units-1:0] result_tvalid;
  logic [Units-1:0] result_tready;
  flow_result_t [Units-1:0] result_tdata;
  logic [Units-1:0] release_valid;
  tenant_t [Units-1:0] release_tenant;
  int unsigned held[Units];
  int unsigned results_sent[Units];

  swl_flow_completion #(
      .Cfg(CfgProof)
  ) u_completion_proof (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .ready_i(ready),
      .result_valid_i(result_valid[0]),
      .result_i(result[0]),
      .credit_valid_i(credit_valid[0]),
      .credit_ready_o(credit_ready[0]),
      .credit_tenant_i(credit_tenant[0]),
      .credit_count_i(credit_count[0]),
      .m_result_tvalid_o(result_tvalid[0]),
      .m_result_tready_i(result_tready[0]),
      .m_result_tdata_o(result_tdata[0]),
      .release_valid_o(release_valid[0]),
      .release_tenant_o(release_tenant[0]),
      .credits_o(),
      .credit_stall_o(),
      .credit_overflow_o(),
      .credit_overflow_tenant_o()
  );

  swl_flow_completion #(
      .Build(FlowSmall)
  ) u_completion_small (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .ready_i(ready),
      .result_valid_i(result_valid[1]),
      .result_i(result[1]),
      .credit_valid_i(credit_valid[1]),
      .credit_ready_o(credit_ready[1]),
      .credit_tenant_i(credit_tenant[1]),
      .credit_count_i(credit_count[1]),
      .m_result_tvalid_o(result_tvalid[1]),
      .m_result_tready_i(result_tready[1]),
      .m_result_tdata_o(result_tdata[1]),
      .release_valid_o(release_valid[1]),
      .release_tenant_o(release_tenant[1]),
      .credits_o(),
      .credit_stall_o(),
      .credit_overflow_o(),
      .credit_overflow_tenant_o()
  );

  // Admission in the small build
  localparam int unsigned AdmT = FlowCfgSmall.num_tenants;
  localparam int unsigned AdmB = FlowCfgSmall.result_entries;

  logic lookup_tvalid;
  logic lookup_tready;
  flow_lookup_req_t lookup_tdata;
  flow_tenant_cfg_t [AdmT-1:0] tenant_cfg;
  weight_t lookup_weight;
  weight_t cmd_weight;
  logic adm_release_valid;
  tenant_t adm_release_tenant;
  logic cmd_slot_valid;
  logic cmd_slot_ready;
  pipe_slot_t cmd_slot;
  logic cmd_idle;
  logic drain_req;
  logic pipe_valid;
  logic lookup_sent;
  tenant_t lookup_sent_tenant;
  int unsigned charged[AdmT];
  int unsigned lookups;
  int unsigned cmd_slots;
  bit lookup_taken;
  bit cmd_taken;

  swl_flow_admission #(
      .Build(FlowSmall)
  ) u_admission (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .ready_i(ready),
      .s_lookup_tvalid_i(lookup_tvalid),
      .s_lookup_tready_o(lookup_tready),
      .s_lookup_tdata_i(lookup_tdata),
      .ingress_space_o(),
      .tenant_cfg_i(tenant_cfg),
      .lookup_weight_i(lookup_weight),
      .cmd_weight_i(cmd_weight),
      .release_valid_i(adm_release_valid),
      .release_tenant_i(adm_release_tenant),
      .cmd_slot_valid_i(cmd_slot_valid),
      .cmd_slot_ready_o(cmd_slot_ready),
      .cmd_slot_i(cmd_slot),
      .cmd_idle_i(cmd_idle),
      .drain_req_i(drain_req),
      .pipe_valid_o(pipe_valid),
      .pipe_o(),
      .in_use_o(),
      .shared_in_use_o(),
      .lookup_o(lookup_sent),
      .lookup_tenant_o(lookup_sent_tenant),
      .bad_tenant_o()
  );

  // Age unit at the proof size, with the drain slots left empty
  localparam flow_cfg_t CfgAge = '{num_tenants: 2, way_depth: 16, result_entries: 32};
  localparam int unsigned HoleCycles = 7;

  logic age_init_done;
  flow_tenant_cfg_t [1:0] age_cfg;
  logic sweep_enable;
  interval_t sweep_interval;
  logic age_valid;
  age_req_t age_req;
  logic age_drain_req;
  logic age_removal_valid;
  logic age_removal_ready;
  logic age_event_valid;
  logic age_event_space;
  logic age_event_tvalid;
  logic age_event_tready;
  logic [HoleCycles-1:0] age_holes;
  int unsigned age_marks;
  bit age_storm;
  int unsigned age_fill;
  int unsigned age_inserts;
  int unsigned age_drains;

  swl_flow_age #(
      .Build(FlowSmall),
      .Cfg  (CfgAge)
  ) u_age (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .init_done_o(age_init_done),
      .tenant_cfg_i(age_cfg),
      .sweep_enable_i(sweep_enable),
      .sweep_interval_i(sweep_interval),
      .age_valid_i(age_valid),
      .age_i(age_req),
      .drain_req_o(age_drain_req),
      .removal_valid_o(age_removal_valid),
      .removal_ready_i(age_removal_ready),
      .removal_o(),
      .event_valid_i(age_event_valid),
      .event_i('0),
      .event_space_o(age_event_space),
      .m_event_tvalid_o(age_event_tvalid),
      .m_event_tready_i(age_event_tready),
      .m_event_tdata_o()
  );

  // Command engine at the proof size. Passes come back after PassLatency
  // cycles with the candidates of their key and random table contents, so a
  // search never finds a free slot here.
  localparam flow_cfg_t CfgCmd = '{num_tenants: 2, way_depth: 1024, result_entries: 32};
  localparam int unsigned PassLatency = 3;
  localparam int unsigned EventDepth = 4;

  logic cmd_tvalid;
  logic cmd_tready;
  flow_cmd_t cmd_tdata;
  logic rsp_tvalid;
  logic rsp_tready;
  flow_tenant_cfg_t [1:0] cmd_cfg;
  logic eng_slot_valid;
  logic eng_slot_ready;
  pipe_slot_t eng_slot;
  logic eng_pass_valid;
  pass_result_t eng_pass;
  logic eng_removal_valid;
  logic eng_removal_ready;
  removal_t eng_removal;
  logic eng_event_valid;
  logic [31:0] pass_bits;
  logic [PassLatency-1:0] pass_valid_q;
  pipe_slot_t [PassLatency-1:0] pass_q;
  int unsigned eng_events;
  int unsigned eng_writes_taken;
  int unsigned eng_last_seq;
  int unsigned responses;
  int unsigned removals;
  bit cmd_taken_eng;
  bit removal_taken;

  swl_flow_cmd #(
      .Cfg(CfgCmd)
  ) u_cmd (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .ready_i(ready),
      .s_cmd_tvalid_i(cmd_tvalid),
      .s_cmd_tready_o(cmd_tready),
      .s_cmd_tdata_i(cmd_tdata),
      .m_rsp_tvalid_o(rsp_tvalid),
      .m_rsp_tready_i(rsp_tready),
      .m_rsp_tdata_o(),
      .tenant_cfg_i(cmd_cfg),
      .matrix_write_i(1'b0),
      .slot_valid_o(eng_slot_valid),
      .slot_ready_i(eng_slot_ready),
      .slot_o(eng_slot),
      .pass_valid_i(eng_pass_valid),
      .pass_i(eng_pass),
      .removal_valid_i(eng_removal_valid),
      .removal_ready_o(eng_removal_ready),
      .removal_i(eng_removal),
      .event_valid_o(eng_event_valid),
      .event_o(),
      .event_space_i(eng_events < EventDepth),
      .entries_o(),
      .table_empty_o(),
      .idle_o(),
      .insert_o(),
      .insert_fail_o(),
      .delete_o(),
      .aged_o(),
      .stat_tenant_o(),
      .move_o(),
      .pass_o(),
      .depth_valid_o(),
      .depth_o()
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q <= '0;
      age_holes <= '0;
    end else begin
      pass_valid_q <= {
        pass_valid_q[PassLatency-2:0],
        eng_slot_valid && eng_slot_ready && eng_slot.kind != SlotWrite
      };
      age_holes <= {age_holes[HoleCycles-2:0], age_drain_req};
    end
  end

  always_ff @(posedge clk) begin
    pass_q <= {pass_q[PassLatency-2:0], eng_slot};
  end

  always_comb begin
    pipe_slot_t done;
    done = pass_q[PassLatency-1];
    eng_pass_valid = pass_valid_q[PassLatency-1];
    eng_pass = '0;
    eng_pass.pass_tag = done.pass_tag;
    eng_pass.kind = done.kind;
    eng_pass.tenant = done.tenant;
    eng_pass.key = done.key;
    for (int w = 0; w < Ways; w++) begin
      eng_pass.index[w] = (done.kind == SlotPassLoc) ? done.index : candidate(done.key, way_t'(w));
      // Search passes find every slot taken, because a node's own slot must
      // hold it and the bench keeps no table
      eng_pass.entry[w].valid = pass_bits[w] || (done.pass_tag[PassTagW-1-:2] == 2'd1);
      eng_pass.entry[w].tenant = tenant_t'(pass_bits[4+w]);
      eng_pass.entry[w].key = key_t'(pass_bits[8+3*w+:3]);
      eng_pass.match[w] = pass_bits[20+w] && pass_bits[w];
    end
  end

  // Stimulus
  int unsigned phase_load;

  task automatic drive();
    if (cycle % 5000 == 0) begin
      phase_load = urange(10, 95);
    end
    ready = (cycle > 4);

    // Results within the buffer, credits now and then, TREADY at random
    for (int u = 0; u < Units; u++) begin
      result_valid[u] = ready && (held[u] < EntriesOf[u]) && chance(phase_load);
      result[u] = '0;
      result[u].tenant = tenant_t'(urange(0, int'(TenantsOf[u]) - 1));
      result[u].tag = tag_t'(rand32());
      result[u].status = lookup_status_e'(urange(0, 2));
      result[u].action = {16'(rand32()), rand32()};
      credit_valid[u] = chance(20);
      credit_tenant[u] = tenant_t'(urange(0, int'(TenantsOf[u])));
      credit_count[u] = CreditW'(urange(0, 6));
      result_tready[u] = chance(100 - phase_load / 2);
    end

    // Lookups held until taken
    if (!lookup_tvalid || lookup_taken) begin
      lookup_tvalid = chance(phase_load);
      lookup_tdata = '0;
      lookup_tdata.tenant = tenant_t'(urange(0, int'(AdmT)));
      lookup_tdata.tag = tag_t'(rand32());
      lookup_tdata.key = {10{rand32()}};
    end

    // Releases of charged entries
    adm_release_valid  = 1'b0;
    adm_release_tenant = '0;
    if (chance(phase_load)) begin
      int unsigned pick;
      pick = unsigned'(urange(0, int'(AdmT) - 1));
      for (int i = 0; i < int'(AdmT); i++) begin
        int unsigned t;
        t = (pick + unsigned'(i)) % AdmT;
        if (charged[t] != 0) begin
          adm_release_valid  = 1'b1;
          adm_release_tenant = tenant_t'(t);
          break;
        end
      end
    end

    // Command slots, writes among them
    if (!cmd_slot_valid || cmd_taken || chance(10)) begin
      cmd_slot_valid = chance(50);
      cmd_slot = '0;
      cmd_slot.kind = slot_kind_e'(urange(1, 3));
      cmd_slot.tenant = tenant_t'(urange(0, int'(AdmT) - 1));
    end
    cmd_idle = !cmd_slot_valid && chance(30);
    drain_req = chance(8);

    // Age requests, none in a drain slot, mostly marks in the sweeper's way so
    // that they lose the port to its writes and fill the buffer
    age_storm = (cycle % 4000) < 1000;
    age_valid = age_init_done && !age_holes[HoleCycles-1] && (age_storm || chance(phase_load));
    age_req = '0;
    age_req.op = (age_storm || chance(90)) ? AgeMark : age_op_e'(urange(1, 3));
    age_req.way = (age_storm || chance(80)) ? u_age.u_sweep.pos_way_q : way_t'(urange(0, 3));
    age_req.index = index_t'(urange(0, 15));
    // In a storm the mark that meets the sweeper's write names the slot it
    // just visited, so it stays buffered for a whole pass of the way, and
    // every other mark names a slot two ahead, which keeps the way's port
    // busy without retiring buffered marks
    if (age_storm) begin
      age_req.index = index_t'(4'(u_age.u_sweep.pos_index_q + 4'd2));
      if (u_age.u_sweep.read_valid_o) begin
        age_req.index = index_t'(4'(u_age.u_sweep.pos_index_q - 4'd1));
      end
    end
    age_req.tenant = tenant_t'(urange(0, 1));
    age_req.src_way = way_t'(urange(0, 3));
    age_req.src_index = index_t'(urange(0, 15));
    sweep_enable = !(cycle % 3000 < 300);
    if (cycle % 1000 == 0) sweep_interval = interval_t'(urange(0, 7));
    age_removal_ready = chance(50);
    age_event_valid   = age_event_space && chance(10);
    age_event_tready  = chance(70);

    // Commands of 3-bit keys, held until taken, and removals of the four slots
    if (!cmd_tvalid || cmd_taken_eng) begin
      cmd_tvalid = chance(phase_load);
      cmd_tdata = '0;
      cmd_tdata.opcode = cmd_op_e'(chance(95) ? urange(0, 2) : 3);
      cmd_tdata.tenant = tenant_t'(urange(0, 2));
      cmd_tdata.tag = tag_t'(rand32());
      cmd_tdata.key = key_t'(urange(0, 7));
      cmd_tdata.action = action_t'(rand32());
    end
    rsp_tready = chance(100 - phase_load / 2);
    eng_slot_ready = chance(70);
    pass_bits = rand32();
    if (!eng_removal_valid || removal_taken) begin
      eng_removal_valid = chance(5);
      eng_removal = '0;
      eng_removal.way = way_t'(urange(0, 3));
      eng_removal.index = index_t'(urange(0, 3));
      eng_removal.tenant = tenant_t'(urange(0, 1));
      eng_removal.write_seq = write_seq_t'(eng_writes_taken - unsigned'(urange(0, 3)));
      if (eng_writes_taken < 4) eng_removal.write_seq = write_seq_t'(eng_writes_taken);
    end

    // Reset under traffic now and then
    rst_ni = !(cycle % 20011 == 20000);
  endtask

  task automatic sample ();
    lookup_taken = lookup_tvalid && lookup_tready;
    cmd_taken = cmd_slot_valid && cmd_slot_ready;
    cmd_taken_eng = cmd_tvalid && cmd_tready;
    removal_taken = eng_removal_valid && eng_removal_ready;
    if (!rst_ni) begin
      foreach (held[u]) held[u] = 0;
      foreach (charged[t]) charged[t] = 0;
      eng_events = 0;
      eng_writes_taken = 0;
      return;
    end
    for (int u = 0; u < Units; u++) begin
      if (result_valid[u]) held[u]++;
      if (result_tvalid[u] && result_tready[u]) begin
        held[u]--;
        results_sent[u]++;
      end
    end
    if (adm_release_valid) charged[adm_release_tenant]--;
    if (lookup_sent) begin
      charged[lookup_sent_tenant]++;
      lookups++;
    end
    if (cmd_slot_valid && cmd_slot_ready) cmd_slots++;
    if (age_valid && age_req.op == AgeMark) age_marks++;
    if (age_drain_req) age_drains++;
    if (u_age.u_marks.count > age_fill) age_fill = u_age.u_marks.count;
    if (age_valid && u_age.u_sweep.write_valid_o) age_inserts++;
    if (eng_event_valid) eng_events++;
    if (eng_events != 0 && chance(30)) eng_events--;
    if (eng_slot_valid && eng_slot_ready && eng_slot.kind == SlotWrite) eng_writes_taken++;
    if (rsp_tvalid && rsp_tready) responses++;
    if (removal_taken) removals++;
  endtask

  task automatic finish();
    check(results_sent[0] > 10_000 && results_sent[1] > 10_000, "result traffic", $sformatf(
          "%0d and %0d results", results_sent[0], results_sent[1]));
    check(lookups > 10_000 && cmd_slots > 10_000, "admission traffic", $sformatf(
          "%0d lookups, %0d command slots", lookups, cmd_slots));
    check(age_marks > 10_000 && age_drains > 100, "age traffic", $sformatf(
          "%0d marks, %0d drain requests, %0d sweeper writes, up to %0d buffered",
          age_marks,
          age_drains,
          age_inserts,
          age_fill
          ));
    check(responses > 5_000 && removals > 500, "command traffic", $sformatf(
          "%0d responses, %0d removals", responses, removals));
    $display("flow_formal_props: age unit %0d marks, %0d drain requests, up to %0d marks buffered",
             age_marks, age_drains, age_fill);
    $display("flow_formal_props: command engine %0d responses, %0d removals", responses, removals);
    close_checks("flow_formal_props");
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng ^= 64'(seed) * 64'h2545_F491_4F6C_DD1D;
    lookup_tvalid = 1'b0;
    cmd_slot_valid = 1'b0;
    cmd_idle = 1'b1;
    cmd_tvalid = 1'b0;
    eng_removal_valid = 1'b0;
    sweep_interval = interval_t'(4);
    for (int t = 0; t < 2; t++) begin
      age_cfg[t] = '0;
      age_cfg[t].enable = 1'b1;
      age_cfg[t].age_limit = age_t'(2 + t);
      cmd_cfg[t] = '0;
      cmd_cfg[t].enable = 1'b1;
      cmd_cfg[t].entry_limit = limit_t'(6);
    end
    lookup_weight = 8'd3;
    cmd_weight = 8'd2;
    for (int t = 0; t < int'(AdmT); t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].enable = 1'b1;
      tenant_cfg[t].quota_guaranteed = quota_t'(AdmB / 8);
      tenant_cfg[t].quota_shared = quota_t'((t == 0) ? AdmB : AdmB / 4);
    end
    drive();
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    running = 1'b1;
    wait (cycle >= Cycles);
    step();
    finish();
  end

endmodule
