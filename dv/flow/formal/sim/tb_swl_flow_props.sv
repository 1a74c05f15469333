// Random traffic through the flow table units under proof, with the proven
// properties bound in as concurrent assertions
module tb_swl_flow_props;
  import swl_flow_pkg::*;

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
      .drain_req_i(drain_req),
      .pipe_valid_o(pipe_valid),
      .pipe_o(),
      .in_use_o(),
      .shared_in_use_o(),
      .lookup_o(lookup_sent),
      .lookup_tenant_o(lookup_sent_tenant),
      .bad_tenant_o()
  );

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
    drain_req = chance(8);

    // Reset under traffic now and then
    rst_ni = !(cycle % 20011 == 20000);
  endtask

  task automatic sample ();
    lookup_taken = lookup_tvalid && lookup_tready;
    cmd_taken = cmd_slot_valid && cmd_slot_ready;
    if (!rst_ni) begin
      foreach (held[u]) held[u] = 0;
      foreach (charged[t]) charged[t] = 0;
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
  endtask

  task automatic finish();
    check(results_sent[0] > 10_000 && results_sent[1] > 10_000, "result traffic", $sformatf(
          "%0d and %0d results", results_sent[0], results_sent[1]));
    check(lookups > 10_000 && cmd_slots > 10_000, "admission traffic", $sformatf(
          "%0d lookups, %0d command slots", lookups, cmd_slots));
    close_checks("flow_formal_props");
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng ^= 64'(seed) * 64'h2545_F491_4F6C_DD1D;
    lookup_tvalid = 1'b0;
    cmd_slot_valid = 1'b0;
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
