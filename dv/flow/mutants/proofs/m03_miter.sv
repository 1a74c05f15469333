// Flow admission against its copy with the m03 mutant, from a common reset
module m03_miter
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowSmall,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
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
    input logic drain_req_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle, where the flops without reset start alike
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (u_gold.pipe_q == u_gate.pipe_q);
    end
  end

  for (genvar t = 0; t < T; t++) begin : gen_queue_start
    always_comb begin
      if (!started_q) begin
        assume (u_gold.u_queues.gen_queue[t].u_queue.mem_q == u_gate.u_queues.gen_queue[t].u_queue.mem_q);
      end
    end
  end

  logic [1:0] lookup_ready;
  logic [1:0][T-1:0] ingress_space;
  logic [1:0] cmd_ready;
  logic [1:0] pipe_valid;
  pipe_slot_t [1:0] pipe;
  quota_t [1:0][T-1:0] in_use;
  logic [1:0][QuotaW:0] shared_in_use;
  logic [1:0] lookup;
  tenant_t [1:0] lookup_tenant;
  logic [1:0] bad_tenant;

  swl_flow_admission_gold #(
      .Build(Build)
  ) u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .s_lookup_tvalid_i(s_lookup_tvalid_i),
      .s_lookup_tdata_i(s_lookup_tdata_i),
      .tenant_cfg_i(tenant_cfg_i),
      .lookup_weight_i(lookup_weight_i),
      .cmd_weight_i(cmd_weight_i),
      .release_valid_i(release_valid_i),
      .release_tenant_i(release_tenant_i),
      .cmd_slot_valid_i(cmd_slot_valid_i),
      .cmd_slot_i(cmd_slot_i),
      .drain_req_i(drain_req_i),
      .s_lookup_tready_o(lookup_ready[0]),
      .ingress_space_o(ingress_space[0]),
      .cmd_slot_ready_o(cmd_ready[0]),
      .pipe_valid_o(pipe_valid[0]),
      .pipe_o(pipe[0]),
      .in_use_o(in_use[0]),
      .shared_in_use_o(shared_in_use[0]),
      .lookup_o(lookup[0]),
      .lookup_tenant_o(lookup_tenant[0]),
      .bad_tenant_o(bad_tenant[0])
  );

  swl_flow_admission_gate #(
      .Build(Build)
  ) u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .s_lookup_tvalid_i(s_lookup_tvalid_i),
      .s_lookup_tdata_i(s_lookup_tdata_i),
      .tenant_cfg_i(tenant_cfg_i),
      .lookup_weight_i(lookup_weight_i),
      .cmd_weight_i(cmd_weight_i),
      .release_valid_i(release_valid_i),
      .release_tenant_i(release_tenant_i),
      .cmd_slot_valid_i(cmd_slot_valid_i),
      .cmd_slot_i(cmd_slot_i),
      .drain_req_i(drain_req_i),
      .s_lookup_tready_o(lookup_ready[1]),
      .ingress_space_o(ingress_space[1]),
      .cmd_slot_ready_o(cmd_ready[1]),
      .pipe_valid_o(pipe_valid[1]),
      .pipe_o(pipe[1]),
      .in_use_o(in_use[1]),
      .shared_in_use_o(shared_in_use[1]),
      .lookup_o(lookup[1]),
      .lookup_tenant_o(lookup_tenant[1]),
      .bad_tenant_o(bad_tenant[1])
  );

  // Same outputs in every cycle
  always_comb begin
    assert (lookup_ready[0] == lookup_ready[1]);
    assert (ingress_space[0] == ingress_space[1]);
    assert (cmd_ready[0] == cmd_ready[1]);
    assert (pipe_valid[0] == pipe_valid[1]);
    assert (pipe[0] == pipe[1]);
    assert (in_use[0] == in_use[1]);
    assert (shared_in_use[0] == shared_in_use[1]);
    assert (lookup[0] == lookup[1]);
    assert (lookup_tenant[0] == lookup_tenant[1]);
    assert (bad_tenant[0] == bad_tenant[1]);
  end

  // The same state, but for a slots-left count of 1 against the copy's 0
  always_comb begin
    assert (u_gold.guaranteed_q == u_gate.guaranteed_q);
    assert (u_gold.shared_limit_q == u_gate.shared_limit_q);
    assert (u_gold.limit_q == u_gate.limit_q);
    assert (u_gold.pool_q == u_gate.pool_q);
    assert (u_gold.quota_moved_q == u_gate.quota_moved_q);
    assert (u_gold.chargeable_q == u_gate.chargeable_q);
    assert (u_gold.turn_q == u_gate.turn_q);
    assert (u_gold.pipe_valid_q == u_gate.pipe_valid_q);
    assert (u_gold.lookup_sent_q == u_gate.lookup_sent_q);
    assert (u_gold.pipe_q == u_gate.pipe_q);
    assert (u_gold.release_valid_q == u_gate.release_valid_q);
    assert (u_gold.released_q == u_gate.released_q);
    assert (u_gold.in_use_q == u_gate.in_use_q);
    assert (u_gold.total_q == u_gate.total_q);
    assert (u_gold.shared_in_use_q == u_gate.shared_in_use_q);
    assert (u_gold.u_arb.mask_q == u_gate.u_arb.mask_q);
    assert ((u_gold.left_q == u_gate.left_q) ||
            (u_gold.left_q == weight_t'(1) && u_gate.left_q == '0));
  end

  for (genvar t = 0; t < T; t++) begin : gen_queue
    always_comb begin
      assert (u_gold.u_queues.gen_queue[t].u_queue.mem_q == u_gate.u_queues.gen_queue[t].u_queue.mem_q);
      assert (u_gold.u_queues.gen_queue[t].u_queue.wr_ptr_q == u_gate.u_queues.gen_queue[t].u_queue.wr_ptr_q);
      assert (u_gold.u_queues.gen_queue[t].u_queue.rd_ptr_q == u_gate.u_queues.gen_queue[t].u_queue.rd_ptr_q);
      assert (u_gold.u_queues.gen_queue[t].u_queue.count_q == u_gate.u_queues.gen_queue[t].u_queue.count_q);
    end
  end

endmodule
