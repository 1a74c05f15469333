// Proof harness of swl_flow_age with free table requests, except for the drain
// slots that admission leaves empty
module swl_flow_age_formal
  import swl_flow_pkg::*;
#(
    parameter int unsigned Depth = 16,
    parameter int unsigned Tenants = 2,
    parameter int unsigned IntervalMax = 7,
    // Cycles from drain_req_o to the empty slot at age_i: admission 1, hash 2,
    // table 4
    parameter int unsigned HoleCycles = 7,
    localparam flow_cfg_t Cfg = '{num_tenants: Tenants, way_depth: Depth, result_entries: 32},
    localparam int unsigned T = Tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input logic sweep_enable_i,
    input interval_t sweep_interval_i,
    input logic age_valid_i,
    input age_req_t age_i,
    input logic removal_ready_i,
    input logic event_valid_i,
    input flow_event_t event_i,
    input logic m_event_tready_i,
    input logic track_pick_i
);

  localparam int unsigned IdxW = $clog2(Depth);

  logic started_q = 1'b0;
  logic init_done;
  logic drain_req;
  logic removal_valid;
  removal_t removal;
  logic event_space;
  logic event_tvalid;
  flow_event_t event_tdata;
  logic [HoleCycles-1:0] hole_q;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Drain requests on their way to age_i as empty slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hole_q <= '0;
    end else begin
      hole_q <= {hole_q[HoleCycles-2:0], drain_req};
    end
  end

  // Requests only after initialization, in range, and none in a drain slot.
  // A short interval and free pauses of the sweeper stand for every longer
  // interval.
  always_comb begin
    if (rst_ni) begin
      assume (init_done || !age_valid_i);
      assume (!(hole_q[HoleCycles-1] && age_valid_i));
      assume (!event_valid_i || event_space);
    end
    assume ((age_i.index >> IdxW) == '0);
    assume ((age_i.src_index >> IdxW) == '0);
    assume (sweep_interval_i <= interval_t'(IntervalMax));
  end

  swl_flow_age #(
      .Build(FlowSmall),
      .Cfg  (Cfg)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_o(init_done),
      .tenant_cfg_i(tenant_cfg_i),
      .sweep_enable_i(sweep_enable_i),
      .sweep_interval_i(sweep_interval_i),
      .age_valid_i(age_valid_i),
      .age_i(age_i),
      .drain_req_o(drain_req),
      .removal_valid_o(removal_valid),
      .removal_ready_i(removal_ready_i),
      .removal_o(removal),
      .event_valid_i(event_valid_i),
      .event_i(event_i),
      .event_space_o(event_space),
      .m_event_tvalid_o(event_tvalid),
      .m_event_tready_i(m_event_tready_i),
      .m_event_tdata_o(event_tdata)
  );

endmodule

// The tracked mark is picked by the harness input
bind swl_flow_age_marks swl_flow_age_marks_props #(
    .Depth(Depth),
    .IdxW (IdxW)
) u_props (
    .track_pick_i(swl_flow_age_formal.track_pick_i),
    .*
);
