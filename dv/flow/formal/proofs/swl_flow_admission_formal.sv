// Proof harness of swl_flow_admission with free inputs
module swl_flow_admission_formal
  import swl_flow_pkg::*;
#(
    parameter int unsigned Tenants = 2,
    parameter int unsigned Entries = 8,
    parameter int unsigned WeightMax = 255,
    parameter int unsigned KeyBits = KeyW,
    localparam flow_cfg_t Cfg = '{
        num_tenants: Tenants,
        way_depth: 1024,
        result_entries: Entries
    },
    localparam int unsigned T = Tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic s_lookup_tvalid_i,
    input flow_lookup_req_t s_lookup_tdata_i,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input weight_t lookup_weight_i,
    input weight_t cmd_weight_i,
    input logic release_valid_i,
    input tenant_t release_tenant_i,
    input logic cmd_slot_valid_i,
    input pipe_slot_t cmd_slot_i,
    input logic cmd_idle_i,
    input logic drain_req_i,
    input logic track_pick_i
);

  logic started_q = 1'b0;
  logic lookup_tready;
  logic [T-1:0] ingress_space;
  logic cmd_slot_ready;
  logic pipe_valid;
  pipe_slot_t pipe;
  quota_t [T-1:0] in_use;
  logic [QuotaW:0] shared_in_use;
  logic lookup;
  tenant_t lookup_tenant;
  logic bad_tenant;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Slot weights up to WeightMax, and keys of KeyBits bits. Admission moves a
  // key without looking at it, so a few bits still tell the lookups apart.
  always_comb begin
    assume ((lookup_weight_i <= weight_t'(WeightMax)) && (cmd_weight_i <= weight_t'(WeightMax)));
    assume ((s_lookup_tdata_i.key >> KeyBits) == '0);
  end

  swl_flow_admission #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .s_lookup_tvalid_i(s_lookup_tvalid_i),
      .s_lookup_tready_o(lookup_tready),
      .s_lookup_tdata_i(s_lookup_tdata_i),
      .ingress_space_o(ingress_space),
      .tenant_cfg_i(tenant_cfg_i),
      .lookup_weight_i(lookup_weight_i),
      .cmd_weight_i(cmd_weight_i),
      .release_valid_i(release_valid_i),
      .release_tenant_i(release_tenant_i),
      .cmd_slot_valid_i(cmd_slot_valid_i),
      .cmd_slot_ready_o(cmd_slot_ready),
      .cmd_slot_i(cmd_slot_i),
      .cmd_idle_i(cmd_idle_i),
      .drain_req_i(drain_req_i),
      .pipe_valid_o(pipe_valid),
      .pipe_o(pipe),
      .in_use_o(in_use),
      .shared_in_use_o(shared_in_use),
      .lookup_o(lookup),
      .lookup_tenant_o(lookup_tenant),
      .bad_tenant_o(bad_tenant)
  );

  swl_flow_admission_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .s_lookup_tvalid_i(s_lookup_tvalid_i),
      .s_lookup_tready_o(lookup_tready),
      .s_lookup_tdata_i(s_lookup_tdata_i),
      .tenant_cfg_i(tenant_cfg_i),
      .lookup_weight_i(lookup_weight_i),
      .cmd_weight_i(cmd_weight_i),
      .release_valid_i(release_valid_i),
      .release_tenant_i(release_tenant_i),
      .cmd_slot_valid_i(cmd_slot_valid_i),
      .cmd_slot_ready_o(cmd_slot_ready),
      .cmd_slot_i(cmd_slot_i),
      .cmd_idle_i(cmd_idle_i),
      .drain_req_i(drain_req_i),
      .in_use_o(in_use),
      .shared_in_use_o(shared_in_use),
      .pipe_o(pipe),
      .lookup_o(lookup),
      .lookup_tenant_o(lookup_tenant),
      .track_pick_i(track_pick_i)
  );

endmodule
