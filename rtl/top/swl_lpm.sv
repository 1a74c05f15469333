// Swellendam-LPM top level. Lookups pass admission, hashing and the Bloom
// banks, then priority select and the probe scheduler issue bucket reads,
// the read tracker compares the returned buckets, and completion sends the
// results in tenant order.
module swl_lpm
  import swl_lpm_pkg::*;
#(
    parameter build_e Build = BuildLarge,
    localparam cfg_t Cfg = build_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned IdW = $clog2(Cfg.num_reads),
    localparam int unsigned DataW = Cfg.axi_data_w,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup requests
    input logic s_lookup_tvalid_i,
    output logic s_lookup_tready_o,
    input lookup_req_t s_lookup_tdata_i,
    output logic [T-1:0] ingress_space_o,

    // Lookup results
    output logic m_result_tvalid_o,
    input logic m_result_tready_i,
    output result_t m_result_tdata_o,

    // Result credits
    input logic credit_valid_i,
    output logic credit_ready_o,
    input tenant_t credit_tenant_i,
    input logic [CreditW-1:0] credit_count_i,

    // Update commands and responses
    input logic s_update_tvalid_i,
    output logic s_update_tready_o,
    input update_cmd_t s_update_tdata_i,
    output logic m_update_tvalid_o,
    input logic m_update_tready_i,
    output update_rsp_t m_update_tdata_o,

    // AXI4 manager, read channels
    output logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    output logic [IdW-1:0] m_axi_arid_o,
    output addr_t m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic [3:0] m_axi_arcache_o,
    output logic [2:0] m_axi_arprot_o,
    input logic m_axi_rvalid_i,
    output logic m_axi_rready_o,
    input logic [IdW-1:0] m_axi_rid_i,
    input logic [DataW-1:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,

    // AXI4 manager, write channels
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output logic [UctxW-1:0] m_axi_awid_o,
    output addr_t m_axi_awaddr_o,
    output logic [7:0] m_axi_awlen_o,
    output logic [2:0] m_axi_awsize_o,
    output logic [1:0] m_axi_awburst_o,
    output logic [3:0] m_axi_awcache_o,
    output logic [2:0] m_axi_awprot_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    output logic [DataW-1:0] m_axi_wdata_o,
    output logic [StrbW-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    input logic [UctxW-1:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,

    // APB4 registers
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,

    output logic irq_o
);

  logic rst_n;

  // Configuration
  logic engine_enable;
  matrix_t matrix;
  bank_cfg_t [T-1:0][1:0] bank_cfg;
  tenant_cfg_t [T-1:0] tenant_cfg;
  weight_t update_weight;
  budget_t [T-1:0][1:0] budget;
  logic [T-1:0][1:0][1:0] default_valid;
  nexthop_t [T-1:0][1:0][1:0] default_nexthop;

  // Lookup path
  logic [1:0] hold_req;
  logic adm_valid;
  lookup_t adm;
  logic hashed_early_valid;
  logic hashed_valid;
  hashed_t hashed;
  logic cand_valid;
  cand_t cand;
  logic round_valid;
  logic round_ready;
  round_req_t round;
  logic issue_valid;
  issue_t issue;
  logic slot_avail;
  rslot_t slot_id;
  logic slot_take;
  logic slot_wr_valid;
  rslot_t slot_wr_id;
  rslot_entry_t slot_wr;
  logic ovf_valid;
  overflow_req_t ovf;
  logic outcome_valid;
  outcome_t outcome;
  logic decision_valid;
  logic skip_beat;
  logic beat_held;
  decision_t decision;
  logic sent_valid;
  ctx_t sent_ctx;
  logic [1:0] release_valid;
  ctx_t [1:0] release_ctx;
  logic [T-1:0] listed;

  // Update path
  logic fw_valid;
  logic fw_ready;
  filter_write_t fw;
  logic upd_rd_valid;
  logic upd_rd_ready;
  update_read_t upd_rd;
  logic upd_data_valid;
  update_data_t upd_data;

  // Status and errors
  quota_t [T-1:0] guarantee_charged;
  quota_t shared_in_use;
  logic [T-1:0][1:0] bank_busy;
  logic idle;
  err_event_t credit_overflow;
  err_event_t read_resp_err;
  err_event_t window_err;
  err_event_t bad_tenant;
  err_event_t update_err;

  // Statistics and epoch switches
  stat_event_t lookup_stat;
  stat_event_t read_stat;
  stat_event_t fp_read_stat;
  logic [T-1:0] adm_stall;
  logic [T-1:0] tenant_waiting;
  logic [T-1:0] tenant_active;
  logic update_active;
  logic [T-1:0] credit_stall;
  logic epoch_req_valid;
  tenant_t epoch_req_tenant;
  logic epoch_rsp_valid;
  update_status_e epoch_rsp_status;
  logic [T-1:0] cmd_in_flight;

  swl_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  for (genvar t = 0; t < T; t++) begin : gen_tenant_cfg
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      assign budget[t][b] = bank_cfg[t][b].budget;
      for (genvar f = 0; f < 2; f++) begin : gen_family
        assign default_valid[t][b][f]   = bank_cfg[t][b].family[f].default_valid;
        assign default_nexthop[t][b][f] = bank_cfg[t][b].family[f].default_nexthop;
      end
    end
  end

  swl_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .engine_enable_o(engine_enable),
      .matrix_o(matrix),
      .bank_cfg_o(bank_cfg),
      .tenant_cfg_o(tenant_cfg),
      .update_weight_o(update_weight),
      .guarantee_charged_i(guarantee_charged),
      .shared_in_use_i(shared_in_use),
      .bank_busy_i(bank_busy),
      .idle_i(idle),
      .cmd_in_flight_i(cmd_in_flight),
      .credit_overflow_i(credit_overflow),
      .read_resp_err_i(read_resp_err),
      .window_err_i(window_err),
      .bad_tenant_i(bad_tenant),
      .update_err_i(update_err),
      .lookup_stat_i(lookup_stat),
      .read_stat_i(read_stat),
      .fp_read_stat_i(fp_read_stat),
      .adm_stall_i(adm_stall),
      .credit_stall_i(credit_stall),
      .epoch_req_valid_i(epoch_req_valid),
      .epoch_req_tenant_i(epoch_req_tenant),
      .epoch_rsp_valid_o(epoch_rsp_valid),
      .epoch_rsp_status_o(epoch_rsp_status),
      .irq_o(irq_o)
  );

  swl_admission #(
      .Cfg(Cfg)
  ) u_admission (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .s_lookup_tvalid_i(s_lookup_tvalid_i),
      .s_lookup_tready_o(s_lookup_tready_o),
      .s_lookup_tdata_i(s_lookup_tdata_i),
      .ingress_space_o(ingress_space_o),
      .engine_enable_i(engine_enable),
      .tenant_cfg_i(tenant_cfg),
      .hold_req_i(hold_req),
      .adm_valid_o(adm_valid),
      .adm_o(adm),
      .release_valid_i(release_valid),
      .release_ctx_i(release_ctx),
      .listed_i(listed),
      .guarantee_charged_o(guarantee_charged),
      .shared_in_use_o(shared_in_use),
      .bank_busy_o(bank_busy),
      .idle_o(idle),
      .bad_tenant_o(bad_tenant),
      .adm_stall_o(adm_stall),
      .waiting_o(tenant_waiting),
      .active_o(tenant_active)
  );

  swl_hash #(
      .Cfg(Cfg)
  ) u_hash (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .adm_valid_i(adm_valid),
      .adm_i(adm),
      .matrix_i(matrix),
      .bank_cfg_i(bank_cfg),
      .hashed_early_valid_o(hashed_early_valid),
      .hashed_valid_o(hashed_valid),
      .hashed_o(hashed)
  );

  swl_bloom #(
      .Cfg(Cfg)
  ) u_bloom (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .hashed_early_valid_i(hashed_early_valid),
      .hashed_valid_i(hashed_valid),
      .hashed_i(hashed),
      .fw_valid_i(fw_valid),
      .fw_ready_o(fw_ready),
      .fw_i(fw),
      .hold_req_o(hold_req[0]),
      .cand_valid_o(cand_valid),
      .cand_o(cand)
  );

  swl_prio_select #(
      .Cfg(Cfg)
  ) u_prio_select (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .cand_valid_i(cand_valid),
      .cand_i(cand),
      .budget_i(budget),
      .round_valid_o(round_valid),
      .round_ready_i(round_ready),
      .round_o(round),
      .hold_req_o(hold_req[1]),
      .issue_valid_i(issue_valid),
      .issue_i(issue),
      .outcome_valid_i(outcome_valid),
      .outcome_i(outcome),
      .decision_valid_o(decision_valid),
      .decision_o(decision),
      .skip_beat_o(skip_beat),
      .sent_valid_i(sent_valid),
      .sent_ctx_i(sent_ctx),
      .release_valid_o(release_valid),
      .release_ctx_o(release_ctx)
  );

  assign update_active = |cmd_in_flight;

  swl_probe_sched #(
      .Cfg(Cfg)
  ) u_probe_sched (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .adm_valid_i(adm_valid),
      .adm_i(adm),
      .round_valid_i(round_valid),
      .round_ready_o(round_ready),
      .round_i(round),
      .ovf_valid_i(ovf_valid),
      .ovf_i(ovf),
      .upd_rd_valid_i(upd_rd_valid),
      .upd_rd_ready_o(upd_rd_ready),
      .upd_rd_i(upd_rd),
      .matrix_i(matrix),
      .bank_cfg_i(bank_cfg),
      .tenant_cfg_i(tenant_cfg),
      .update_weight_i(update_weight),
      .tenant_waiting_i(tenant_waiting),
      .tenant_active_i(tenant_active),
      .update_active_i(update_active),
      .beat_held_i(beat_held),
      .slot_avail_i(slot_avail),
      .slot_id_i(slot_id),
      .slot_take_o(slot_take),
      .slot_wr_valid_o(slot_wr_valid),
      .slot_wr_id_o(slot_wr_id),
      .slot_wr_o(slot_wr),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arid_o(m_axi_arid_o),
      .issue_valid_o(issue_valid),
      .issue_o(issue)
  );

  swl_read_tracker #(
      .Cfg(Cfg)
  ) u_read_tracker (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .slot_avail_o(slot_avail),
      .slot_id_o(slot_id),
      .slot_take_i(slot_take),
      .slot_wr_valid_i(slot_wr_valid),
      .slot_wr_id_i(slot_wr_id),
      .slot_wr_i(slot_wr),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .skip_beat_i(skip_beat),
      .m_axi_rready_o(m_axi_rready_o),
      .beat_held_o(beat_held),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .tenant_cfg_i(tenant_cfg),
      .ovf_valid_o(ovf_valid),
      .ovf_o(ovf),
      .outcome_valid_o(outcome_valid),
      .outcome_o(outcome),
      .upd_data_valid_o(upd_data_valid),
      .upd_data_o(upd_data),
      .read_resp_err_o(read_resp_err),
      .window_err_o(window_err),
      .fp_read_o(fp_read_stat)
  );

  swl_completion #(
      .Cfg(Cfg)
  ) u_completion (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .adm_valid_i(adm_valid),
      .adm_i(adm),
      .decision_valid_i(decision_valid),
      .decision_i(decision),
      .default_valid_i(default_valid),
      .default_nexthop_i(default_nexthop),
      .credit_valid_i(credit_valid_i),
      .credit_ready_o(credit_ready_o),
      .credit_tenant_i(credit_tenant_i),
      .credit_count_i(credit_count_i),
      .m_result_tvalid_o(m_result_tvalid_o),
      .m_result_tready_i(m_result_tready_i),
      .m_result_tdata_o(m_result_tdata_o),
      .sent_valid_o(sent_valid),
      .sent_ctx_o(sent_ctx),
      .credit_overflow_o(credit_overflow),
      .listed_o(listed),
      .credit_stall_o(credit_stall)
  );

  // Fixed AR and AW attributes: one whole bucket per burst
  assign m_axi_arlen_o = 8'(Cfg.beats_per_bucket - 1);
  assign m_axi_arsize_o = 3'($clog2(StrbW));
  assign m_axi_arburst_o = 2'b01;
  assign m_axi_arcache_o = 4'b0011;
  assign m_axi_arprot_o = 3'b000;
  assign m_axi_awlen_o = 8'(Cfg.beats_per_bucket - 1);
  assign m_axi_awsize_o = 3'($clog2(StrbW));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awcache_o = 4'b0011;
  assign m_axi_awprot_o = 3'b000;

  // Statistics events of the lookup path
  assign lookup_stat = '{valid: adm_valid, tenant: adm.tenant, count: 2'd1};
  assign read_stat = '{valid: issue_valid, tenant: issue.tenant, count: 2'd1};

  swl_update #(
      .Cfg(Cfg)
  ) u_update (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .s_update_tvalid_i(s_update_tvalid_i),
      .s_update_tready_o(s_update_tready_o),
      .s_update_tdata_i(s_update_tdata_i),
      .m_update_tvalid_o(m_update_tvalid_o),
      .m_update_tready_i(m_update_tready_i),
      .m_update_tdata_o(m_update_tdata_o),
      .tenant_cfg_i(tenant_cfg),
      .bank_cfg_i(bank_cfg),
      .upd_rd_valid_o(upd_rd_valid),
      .upd_rd_ready_i(upd_rd_ready),
      .upd_rd_o(upd_rd),
      .upd_data_valid_i(upd_data_valid),
      .upd_data_i(upd_data),
      .fw_valid_o(fw_valid),
      .fw_ready_i(fw_ready),
      .fw_o(fw),
      .adm_valid_i(adm_valid),
      .adm_i(adm),
      .decision_valid_i(decision_valid),
      .decision_i(decision),
      .epoch_req_valid_o(epoch_req_valid),
      .epoch_req_tenant_o(epoch_req_tenant),
      .epoch_rsp_valid_i(epoch_rsp_valid),
      .epoch_rsp_status_i(epoch_rsp_status),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .update_err_o(update_err),
      .cmd_in_flight_o(cmd_in_flight)
  );

endmodule
