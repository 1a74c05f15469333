// Update engine. Commands are checked and started in order, up to one per
// cycle, each ADD or DELETE on its own update context, where it waits until
// no earlier context holds its primary bucket. Every command takes an entry
// of the retirement queue at start. Filter words leave in command order per
// tenant and responses in global command order. A DELETE writes once the
// earlier FILTER_WRITEs, EPOCH_SWITCHes and nesting ADDs of its tenant are
// past their filter word and the lookups of its tenant from before its shared
// flip are decided.
module swl_update
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned DataW = Cfg.axi_data_w,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Command and response streams
    input logic s_update_tvalid_i,
    output logic s_update_tready_o,
    input update_cmd_t s_update_tdata_i,
    output logic m_update_tvalid_o,
    input logic m_update_tready_i,
    output update_rsp_t m_update_tdata_o,

    // Configuration, for the command checks
    input tenant_cfg_t [T-1:0] tenant_cfg_i,
    input bank_cfg_t [T-1:0][1:0] bank_cfg_i,

    // Bucket reads through the probe scheduler, data from the read tracker
    output logic upd_rd_valid_o,
    input logic upd_rd_ready_i,
    output update_read_t upd_rd_o,
    input logic upd_data_valid_i,
    input update_data_t upd_data_i,

    // Filter writes into the Bloom banks
    output logic fw_valid_o,
    input logic fw_ready_i,
    output filter_write_t fw_o,

    // Lookups admitted and decided, for the DELETE fence
    input logic adm_valid_i,
    input lookup_t adm_i,
    input logic decision_valid_i,
    input decision_t decision_i,

    // Epoch switch, served by the register file: the request is held until
    // the response pulse
    output logic epoch_req_valid_o,
    output tenant_t epoch_req_tenant_o,
    input logic epoch_rsp_valid_i,
    input update_status_e epoch_rsp_status_i,

    // AXI4 manager, write channels
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output uctx_t m_axi_awid_o,
    output addr_t m_axi_awaddr_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    output logic [DataW-1:0] m_axi_wdata_o,
    output logic [StrbW-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    input uctx_t m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,

    // Command retired with an error
    output err_event_t update_err_o,

    // Tenants with a command between its handshake and its response
    output logic [T-1:0] cmd_in_flight_o
);

  `include "swl_assert.svh"

  localparam int unsigned U = Cfg.num_uctx;
  localparam int unsigned RingDepth = 4 * U;
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned SeqW = RingW + 1;
  localparam int unsigned CmdW = $bits(update_cmd_t);
  // The retirement queue, the response queue, the start stage and both skid
  // entries
  localparam int unsigned InFlightMax = RingDepth + 5;
  localparam int unsigned InFlightW = $clog2(InFlightMax + 1);
  localparam int unsigned FailW = InFlightW;
  localparam int unsigned NestW = 16;

  // Command intake
  logic open_q;
  logic bready_q;
  logic in_ready;
  logic c_valid;
  logic c_ready;
  logic [FailW+CmdW-1:0] c_bits;
  update_cmd_t c_cmd;
  logic [FailW-1:0] c_failed;
  logic [RingDepth-1:0] c_nest;
  update_status_e c_status;
  logic c_filter;
  logic [T-1:0] c_other;
  logic [U-1:0] c_lock;

  // Start stage
  logic s_valid_q;
  update_cmd_t s_cmd_q;
  update_status_e s_status_q;
  update_status_e s_status;
  logic s_filter_q;
  logic [T-1:0] s_other_q;
  logic [U-1:0] s_lock_q;
  logic [FailW-1:0] s_failed_q;
  logic [RingDepth-1:0] s_nest_q;
  logic s_needs_ctx;
  logic s_in_flight;
  logic s_fire;
  filter_write_t s_fw;
  logic free_valid;
  logic [U-1:0] release_vec;
  logic ring_ready;
  logic [RingW-1:0] ring_idx;

  // Contexts, writes and retirement
  logic wr_valid;
  logic wr_ready;
  uctx_t wr_uctx;
  addr_t wr_addr;
  logic [BucketW-1:0] wr_data;
  logic [BucketBytes-1:0] wr_strb;
  logic [2:0] done_valid;
  logic [2:0][RingW-1:0] done_ring;
  update_status_e [2:0] done_status;
  update_step_e [2:0] done_step;
  logic [T-1:0] flip;
  logic [T-1:0] drained;
  logic [SeqW-1:0] push_seq;
  logic [T-1:0][SeqW-1:0] filtered_seq;
  logic [T-1:0][FailW-1:0] failed;
  logic [RingDepth-1:0] filter_pass;
  logic fw_idle;
  logic fw_landed;
  logic [U-1:0] turn_waiting;
  logic [U-1:0] turn_delete;
  tenant_t [U-1:0] turn_tenant;
  logic [U-1:0][SeqW-1:0] turn_seq;
  logic [U-1:0][FailW-1:0] turn_failed;
  logic [U-1:0] turn_nest_clear;
  logic [U-1:0] turn_go;
  logic [U-1:0] turn_refuse;

  // Failed responses per tenant, sampled with each command in the first
  // cycle it is presented and held until its handshake
  logic [T-1:0][FailW-1:0] rsp_failed_q;
  logic [FailW-1:0] in_failed;
  logic [FailW-1:0] in_failed_now;
  logic [FailW-1:0] held_failed_q;
  logic presented_q;

  // Intake: the command stream opens one edge after reset, like BREADY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      bready_q <= 1'b0;
    end else begin
      open_q   <= 1'b1;
      bready_q <= 1'b1;
    end
  end

  assign s_update_tready_o = open_q && in_ready;
  assign m_axi_bready_o = bready_q;

  swl_skid #(
      .Width(FailW + CmdW)
  ) u_intake (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(s_update_tvalid_i && open_q),
      .in_ready_o(in_ready),
      .in_data_i({in_failed, s_update_tdata_i}),
      .out_valid_o(c_valid),
      .out_ready_i(c_ready),
      .out_data_o(c_bits)
  );

  assign c_cmd = update_cmd_t'(c_bits[CmdW-1:0]);
  assign c_failed = c_bits[FailW+CmdW-1:CmdW];

  // Top bits of the route masks, for the nesting compare of the retirement
  // queue
  function automatic logic [NestW-1:0] nest_mask(len_t length);
    logic [NestW-1:0] mask;
    for (int unsigned i = 0; i < NestW; i++) begin
      mask[NestW-1-i] = (i < length);
    end
    return mask;
  endfunction

  logic [NestW-1:0] c_mask;
  logic [NestW-1:0] s_mask;

  assign c_mask = nest_mask(c_cmd.length);
  assign s_mask = nest_mask(s_cmd_q.length);

  // Check stage
  swl_update_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_valid_i(c_valid),
      .cmd_i(c_cmd),
      .tenant_cfg_i(tenant_cfg_i),
      .bank_cfg_i(bank_cfg_i),
      .status_o(c_status),
      .filter_o(c_filter),
      .other_hit_o(c_other)
  );

  assign c_ready = !s_valid_q || s_fire;

  // The lock vector only loses contexts while the command waits, since the
  // start stage is the only place a context is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q  <= 1'b0;
      s_status_q <= UpdOk;
      s_filter_q <= 1'b0;
      s_other_q  <= '0;
      s_lock_q   <= '0;
      s_nest_q   <= '0;
    end else begin
      if (c_ready) begin
        s_valid_q  <= c_valid;
        s_status_q <= c_status;
        s_filter_q <= c_filter;
        s_other_q  <= c_other;
        s_lock_q   <= c_lock & ~release_vec;
        s_nest_q   <= c_nest & ~filter_pass;
      end else begin
        s_lock_q <= s_lock_q & ~release_vec;
        s_nest_q <= s_nest_q & ~filter_pass;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_ready && c_valid) begin
      s_cmd_q <= c_cmd;
      s_failed_q <= c_failed;
    end
  end

  // The check stage registers one region hit per tenant, and the start stage
  // folds them into the status. The other checks come first, so a hit only
  // turns UpdOk into UpdErrFilterRegion.
  assign s_status = ((s_status_q == UpdOk) && s_filter_q && (s_other_q != '0)) ?
      UpdErrFilterRegion : s_status_q;

  // Start: in command order, an ADD or DELETE once a context is free. It takes
  // the lock vector along and waits in its context, so a lock holds up no
  // later command.
  assign s_needs_ctx = (s_cmd_q.op inside {OpAdd, OpDelete}) && (s_status == UpdOk);
  assign s_in_flight = s_needs_ctx || ((s_cmd_q.op == OpEpochSwitch) && (s_status == UpdOk));
  assign s_fire = s_valid_q && ring_ready && (!s_needs_ctx || free_valid);

  always_comb begin
    s_fw = '0;
    s_fw.bank = s_cmd_q.filter_bank;
    s_fw.word = s_cmd_q.filter_word;
    s_fw.data = s_cmd_q.filter_data;
  end

  swl_update_ctx #(
      .Cfg  (Cfg),
      .RingW(RingW),
      .SeqW (SeqW),
      .FailW(FailW)
  ) u_ctx (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tenant_cfg_i(tenant_cfg_i),
      .free_valid_o(free_valid),
      .start_valid_i(s_fire && s_needs_ctx),
      .start_cmd_i(s_cmd_q),
      .start_ring_i(ring_idx),
      .start_seq_i(push_seq),
      .start_failed_i(s_failed_q),
      .start_lock_i(s_lock_q),
      .start_nest_i(s_nest_q),
      .filter_pass_i(filter_pass),
      .lock_bucket_i(c_cmd.bucket),
      .lock_o(c_lock),
      .release_o(release_vec),
      .upd_rd_valid_o(upd_rd_valid_o),
      .upd_rd_ready_i(upd_rd_ready_i),
      .upd_rd_o(upd_rd_o),
      .upd_data_valid_i(upd_data_valid_i),
      .upd_data_i(upd_data_i),
      .wr_valid_o(wr_valid),
      .wr_ready_i(wr_ready),
      .wr_uctx_o(wr_uctx),
      .wr_addr_o(wr_addr),
      .wr_data_o(wr_data),
      .wr_strb_o(wr_strb),
      .b_valid_i(m_axi_bvalid_i && bready_q),
      .b_uctx_i(m_axi_bid_i),
      .b_resp_i(m_axi_bresp_i),
      .done_valid_o(done_valid),
      .done_ring_o(done_ring),
      .done_status_o(done_status),
      .done_step_o(done_step),
      .turn_waiting_o(turn_waiting),
      .turn_delete_o(turn_delete),
      .turn_tenant_o(turn_tenant),
      .turn_seq_o(turn_seq),
      .turn_failed_o(turn_failed),
      .turn_nest_clear_o(turn_nest_clear),
      .turn_go_i(turn_go),
      .turn_refuse_i(turn_refuse)
  );

  swl_update_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wr_valid_i(wr_valid),
      .wr_ready_o(wr_ready),
      .wr_id_i(wr_uctx),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .wr_strb_i(wr_strb),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o)
  );

  swl_update_retire #(
      .Cfg  (Cfg),
      .Depth(RingDepth),
      .NestW(NestW),
      .FailW(FailW)
  ) u_retire (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(s_fire),
      .push_ready_o(ring_ready),
      .push_idx_o(ring_idx),
      .push_tag_i(s_cmd_q.tag),
      .push_tenant_i(s_cmd_q.tenant),
      .push_op_i(s_cmd_q.op),
      .push_filter_i(s_filter_q),
      .push_fw_i(s_fw),
      .push_status_i(s_status),
      .push_step_i((s_status == UpdOk) ? UpdStepNone : UpdStepCheck),
      .push_done_i(!s_in_flight),
      .push_family_i(s_cmd_q.family),
      .push_prefix_i(s_cmd_q.prefix[KeyW-1-:NestW]),
      .push_mask_i(s_mask),
      .push_seq_o(push_seq),
      .probe_tenant_i(c_cmd.tenant),
      .probe_family_i(c_cmd.family),
      .probe_prefix_i(c_cmd.prefix[KeyW-1-:NestW]),
      .probe_mask_i(c_mask),
      .probe_nest_o(c_nest),
      .filter_pass_o(filter_pass),
      .done_valid_i(done_valid),
      .done_idx_i(done_ring),
      .done_status_i(done_status),
      .done_step_i(done_step),
      .filtered_seq_o(filtered_seq),
      .failed_o(failed),
      .fw_idle_o(fw_idle),
      .fw_landed_o(fw_landed),
      .epoch_req_valid_o(epoch_req_valid_o),
      .epoch_req_tenant_o(epoch_req_tenant_o),
      .epoch_rsp_valid_i(epoch_rsp_valid_i),
      .epoch_rsp_status_i(epoch_rsp_status_i),
      .fw_valid_o(fw_valid_o),
      .fw_ready_i(fw_ready_i),
      .fw_o(fw_o),
      .m_update_tvalid_o(m_update_tvalid_o),
      .m_update_tready_i(m_update_tready_i),
      .m_update_tdata_o(m_update_tdata_o),
      .update_err_o(update_err_o),
      .adm_valid_i(adm_valid_i)
  );

  swl_update_turn #(
      .Cfg  (Cfg),
      .SeqW (SeqW),
      .FailW(FailW)
  ) u_turn (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .waiting_i(turn_waiting),
      .delete_i(turn_delete),
      .tenant_i(turn_tenant),
      .seq_i(turn_seq),
      .failed_seen_i(turn_failed),
      .nest_clear_i(turn_nest_clear),
      .filtered_seq_i(filtered_seq),
      .failed_i(failed),
      .fw_idle_i(fw_idle),
      .fw_landed_i(fw_landed),
      .flip_o(flip),
      .drained_i(drained),
      .go_o(turn_go),
      .refuse_o(turn_refuse)
  );

  swl_update_fence #(
      .Cfg(Cfg)
  ) u_fence (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .adm_valid_i(adm_valid_i),
      .adm_i(adm_i),
      .decision_valid_i(decision_valid_i),
      .decision_i(decision_i),
      .flip_i(flip),
      .drained_o(drained)
  );

  // Commands in flight per tenant, counted from the command handshake to the
  // response handshake. A tenant of T or above is not counted at either end.
  logic cmd_accept;
  logic rsp_leave;
  logic [T-1:0][InFlightW-1:0] in_flight_q;
  logic [T-1:0] in_flight_any_q;

  assign cmd_accept = s_update_tvalid_i && s_update_tready_o;
  assign rsp_leave  = m_update_tvalid_o && m_update_tready_i;

  for (genvar t = 0; t < T; t++) begin : gen_in_flight
    logic up;
    logic down;
    logic [InFlightW-1:0] count;

    assign up = cmd_accept && (s_update_tdata_i.tenant == tenant_t'(t));
    assign down = rsp_leave && (m_update_tdata_o.tenant == tenant_t'(t));
    assign count = in_flight_q[t] + InFlightW'(up) - InFlightW'(down);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_flight_q[t] <= '0;
        in_flight_any_q[t] <= 1'b0;
      end else begin
        in_flight_q[t] <= count;
        in_flight_any_q[t] <= (count != '0);
      end
    end

    `SWL_ASSERT(InFlightNoUnderflow, down |-> in_flight_q[t] != '0)
    `SWL_ASSERT(InFlightBounded, 32'(in_flight_q[t]) <= InFlightMax)
    `SWL_ASSERT(InFlightFlag, in_flight_any_q[t] == (in_flight_q[t] != '0))
  end

  assign cmd_in_flight_o = in_flight_any_q;

  // Failed responses per tenant, of any status. A command takes the count of
  // those that left before the first cycle in which it is presented (TVALID
  // high), and holds it until its handshake: software cannot have seen a
  // later response when it presented the command, and cannot take a
  // presented transfer back. A response leaving in that first cycle is not
  // in the sample. The count is a register, so the sample needs no path
  // from the response handshake.
  logic rsp_failed;

  assign rsp_failed = rsp_leave && (m_update_tdata_o.status != UpdOk);

  for (genvar t = 0; t < T; t++) begin : gen_rsp_failed
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_failed_q[t] <= '0;
      end else if (rsp_failed && (m_update_tdata_o.tenant == tenant_t'(t))) begin
        rsp_failed_q[t] <= rsp_failed_q[t] + FailW'(1);
      end
    end
  end

  assign in_failed_now = (32'(s_update_tdata_i.tenant) < T) ?
      rsp_failed_q[s_update_tdata_i.tenant[$clog2(
      T
  )-1:0]] : '0;
  assign in_failed = presented_q ? held_failed_q : in_failed_now;

  // A command presented and not taken keeps its sample. TVALID low or a
  // handshake ends the presentation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_q <= 1'b0;
    end else begin
      presented_q <= s_update_tvalid_i && !s_update_tready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_update_tvalid_i && !presented_q) begin
      held_failed_q <= in_failed_now;
    end
  end

  `SWL_ASSERT(OtherHitOnlyWithFilter, s_valid_q && (s_status == UpdErrFilterRegion) |-> s_filter_q)
  `SWL_ASSERT(BresponseIdInRange, m_axi_bvalid_i && bready_q |-> 32'(m_axi_bid_i) < U)
  `SWL_ASSERT_KNOWN(ReadiesKnown, {s_update_tready_o, m_axi_bready_o})

endmodule
