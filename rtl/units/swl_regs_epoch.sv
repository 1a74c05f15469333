// Epoch switches requested by the update engine, and the drains they start.
// We register the tenant of a held request, run the isolation scan of the
// shadow bank once the APB side lets the scan start, and decide in a later
// cycle that the APB side does not hold.
// Drain busy, the checks of the shadow bank, the renumbering rule, the other
// family's active region and the scan give the status, and a passing switch
// flips ACTIVE_BANK at the end of that cycle and starts the drain, which ends
// once the old bank has left use.
module swl_regs_epoch
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1,
    localparam int unsigned RegionLog2W = 4,
    localparam int unsigned TableLog2W = 6,
    localparam int unsigned WindowLog2W = 6,
    localparam int unsigned WindowBaseW = AddrW - $clog2(BucketBytes)
) (
    input logic clk_i,
    input logic rst_ni,

    // Switch requests from the update engine
    input logic req_valid_i,
    input tenant_t req_tenant_i,
    output logic rsp_valid_o,
    output update_status_e rsp_status_o,

    // Holds from the APB side, one on the scan start and one on the decision.
    // A restart comes with both and drops a scan already made.
    input  logic start_hold_i,
    input  logic decide_hold_i,
    input  logic restart_i,
    output logic checking_o,

    // Isolation scan of the shadow bank
    output logic scan_start_o,
    output logic [1:0] scan_counts_o,
    output word_t [1:0] scan_region_base_o,
    output logic [1:0][RegionLog2W-1:0] scan_region_log2_o,
    input logic scan_done_i,
    input logic scan_region_fail_i,

    // Refusal by a check, for CHECK_STATUS
    output logic check_valid_o,
    output check_fail_t check_fail_o,

    // Tenant configuration
    input bank_cfg_t [T-1:0][1:0] bank_cfg_i,
    input logic [T-1:0][1:0][1:0][RegionLog2W-1:0] region_log2_i,
    input logic [T-1:0][1:0][1:0][TableLog2W-1:0] table_log2_i,
    input logic [T-1:0][1:0] family_overlap_i,
    input logic [T-1:0][WindowBaseW-1:0] window_base_i,
    input logic [T-1:0][WindowLog2W-1:0] window_log2_i,
    input logic [T-1:0][WindowBaseW-1:0] window_mask_i,
    input logic [T-1:0] active_bank_i,
    input logic [T-1:0][1:0] bank_busy_i,

    // Bank flip
    output logic flip_valid_o,
    output logic [TenantIdxW-1:0] flip_tenant_o,

    // Drains
    output logic [T-1:0] drain_busy_o,
    output logic [T-1:0] drain_bank_o,
    output err_event_t drain_done_o
);

  `include "swl_assert.svh"

  localparam int unsigned NB = Cfg.num_banks;

  // An admission in the flip cycle is stamped with the old bank and reaches
  // bank_busy_i one cycle later and our registered copy two cycles later. We
  // wait three cycles before looking at it, one more than needed.
  localparam int unsigned DrainSettle = 3;
  localparam int unsigned SettleW = $clog2(DrainSettle + 1);

  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [SettleW-1:0] settle_t;

  typedef enum logic [2:0] {
    SwitchIdle,
    SwitchWait,
    SwitchScan,
    SwitchDecide,
    SwitchRespond
  } switch_state_e;

  // Request

  switch_state_e state_q;
  switch_state_e state_d;
  tenant_idx_t tenant_q;
  update_status_e status_q;
  update_status_e status;
  logic ready;
  logic decide;

  assign ready = ((state_q == SwitchScan) && scan_done_i) || (state_q == SwitchDecide);
  assign decide = ready && !decide_hold_i;
  assign scan_start_o = (state_q == SwitchWait) && !start_hold_i;
  assign checking_o = (state_q inside {SwitchScan, SwitchDecide});

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SwitchIdle: begin
        if (req_valid_i) begin
          state_d = SwitchWait;
        end
      end
      SwitchWait: begin
        if (scan_start_o) begin
          state_d = SwitchScan;
        end
      end
      SwitchScan, SwitchDecide: begin
        if (restart_i) begin
          state_d = SwitchWait;
        end else if (decide) begin
          state_d = SwitchRespond;
        end else if (ready) begin
          state_d = SwitchDecide;
        end
      end
      SwitchRespond: state_d = SwitchIdle;
      default: state_d = SwitchIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= SwitchIdle;
      tenant_q <= '0;
      status_q <= UpdOk;
    end else begin
      state_q <= state_d;
      if (state_q == SwitchIdle && req_valid_i) begin
        tenant_q <= req_tenant_i[TenantIdxW-1:0];
      end
      if (decide) begin
        status_q <= status;
      end
    end
  end

  assign rsp_valid_o  = (state_q == SwitchRespond);
  assign rsp_status_o = status_q;

  // Shadow bank checks

  logic active;
  logic shadow;
  bank_cfg_t new_cfg;
  family_cfg_t [1:0] old_family;
  logic [1:0][RegionLog2W-1:0] new_log2;
  logic [1:0][RegionLog2W-1:0] old_log2;
  logic [1:0] new_counts;
  logic [1:0] old_counts;
  bank_fail_t bank_fail;

  assign active = active_bank_i[tenant_q];
  assign shadow = !active;
  assign new_cfg = bank_cfg_i[tenant_q][shadow];
  assign old_family = bank_cfg_i[tenant_q][active].family;
  assign new_log2 = region_log2_i[tenant_q][shadow];
  assign old_log2 = region_log2_i[tenant_q][active];

  swl_regs_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_i(new_cfg),
      .region_log2_i(new_log2),
      .table_log2_i(table_log2_i[tenant_q][shadow]),
      .window_base_i(window_base_i[tenant_q]),
      .window_log2_i(window_log2_i[tenant_q]),
      .window_mask_i(window_mask_i[tenant_q]),
      .family_overlap_i(family_overlap_i[tenant_q][shadow]),
      .fail_o(bank_fail)
  );

  // Lengths may change only in a fresh region, since lookups of the old bank
  // keep reading the region while they drain. The new regions must also stay
  // clear of the old bank's region of the other family.
  logic [1:0] same_meets;
  logic [1:0] cross_meets;
  logic [1:0] relength;
  logic [1:0] old_other_counts;
  logic renumber_clash;
  logic cross_clash;
  logic renumber_clash_q;
  logic cross_clash_q;

  for (genvar f = 0; f < 2; f++) begin : gen_family
    assign relength[f] = (new_cfg.family[f].lengths[NB-1:0] != old_family[f].lengths[NB-1:0]);

    swl_regs_overlap #(
        .BaseW(WordW),
        .Log2W(RegionLog2W)
    ) u_same (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .a_base_i(new_cfg.family[f].region_base),
        .a_log2_i(new_log2[f]),
        .b_base_i(old_family[f].region_base),
        .b_log2_i(old_log2[f]),
        .overlap_o(same_meets[f])
    );

    swl_regs_overlap #(
        .BaseW(WordW),
        .Log2W(RegionLog2W)
    ) u_cross (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .a_base_i(new_cfg.family[f].region_base),
        .a_log2_i(new_log2[f]),
        .b_base_i(old_family[1-f].region_base),
        .b_log2_i(old_log2[1-f]),
        .overlap_o(cross_meets[f])
    );

    assign new_counts[f] = (new_cfg.family[f].slot_valid != '0);
    assign old_counts[f] = (old_family[f].slot_valid != '0);
  end

  assign renumber_clash = |(same_meets & relength);
  assign old_other_counts = {old_counts[0], old_counts[1]};
  assign cross_clash = |(new_counts & old_other_counts & cross_meets);

  // Both are registered, to keep the carry chains of the compares off the
  // decision. The tenant is fixed from the request on, and a write that
  // changes either bank restarts the scan, so they have settled long before
  // the decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      renumber_clash_q <= 1'b0;
      cross_clash_q <= 1'b0;
    end else begin
      renumber_clash_q <= renumber_clash;
      cross_clash_q <= cross_clash;
    end
  end

  // The scan takes the shadow regions as they are at its start. Only a write
  // to this tenant can change them, and such a write restarts the scan.
  assign scan_counts_o = new_counts;
  for (genvar f = 0; f < 2; f++) begin : gen_scan
    assign scan_region_base_o[f] = new_cfg.family[f].region_base;
  end
  assign scan_region_log2_o = new_log2;

  // Decision

  logic [T-1:0] drain_busy_q;
  check_fail_t check_fail;

  always_comb begin
    check_fail = '0;
    check_fail[NumBankChecks-1:0] = bank_fail;
    check_fail[CheckShadowLengths] = renumber_clash_q;
    check_fail[CheckCrossFamily] = cross_clash_q;
    check_fail[CheckTenantRegion] = scan_region_fail_i;
  end

  always_comb begin
    if (drain_busy_q[tenant_q]) begin
      status = UpdErrDrainBusy;
    end else if (check_fail != '0) begin
      status = UpdErrConfig;
    end else begin
      status = UpdOk;
    end
  end

  assign flip_valid_o  = decide && (status == UpdOk);
  assign flip_tenant_o = tenant_q;
  assign check_valid_o = decide && (status == UpdErrConfig);
  assign check_fail_o  = check_fail;

  // Drains

  logic [T-1:0][1:0] bank_busy_q;
  logic [T-1:0] drain_bank_q;
  settle_t [T-1:0] settle_q;
  logic [T-1:0] drain_ready;
  logic [T-1:0] drain_finish;
  tenant_idx_t finish_tenant;

  for (genvar t = 0; t < T; t++) begin : gen_drain
    logic old_busy;

    assign old_busy = bank_busy_q[t][drain_bank_q[t]];
    assign drain_ready[t] = drain_busy_q[t] && (settle_q[t] == '0) && !old_busy;
  end

  // One drain ends per cycle, the lowest tenant first, since ERR_TENANT names one
  always_comb begin
    drain_finish  = '0;
    finish_tenant = '0;
    for (int t = T - 1; t >= 0; t--) begin
      if (drain_ready[t]) begin
        drain_finish  = T'(1) << t;
        finish_tenant = tenant_idx_t'(t);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_busy_q <= '0;
      drain_busy_q <= '0;
      drain_bank_q <= '0;
      settle_q <= '0;
    end else begin
      bank_busy_q <= bank_busy_i;
      for (int unsigned t = 0; t < T; t++) begin
        if (flip_valid_o && (tenant_q == tenant_idx_t'(t))) begin
          drain_busy_q[t] <= 1'b1;
          drain_bank_q[t] <= active_bank_i[t];
          settle_q[t] <= settle_t'(DrainSettle);
        end else begin
          if (drain_finish[t]) begin
            drain_busy_q[t] <= 1'b0;
          end
          if (settle_q[t] != '0) begin
            settle_q[t] <= settle_q[t] - settle_t'(1);
          end
        end
      end
    end
  end

  assign drain_busy_o = drain_busy_q;
  assign drain_bank_o = drain_bank_q;
  assign drain_done_o.valid = |drain_finish;
  assign drain_done_o.tenant = tenant_t'(finish_tenant);

  // Request held until its response
  `SWL_ASSERT_HANDSHAKE(RequestHeld, req_valid_i, rsp_valid_o, req_tenant_i)
  `SWL_ASSERT_KNOWN(RequestKnown, req_valid_i)
  `SWL_ASSERT_KNOWN(RequestTenantKnown, req_valid_i ? req_tenant_i : '0)
  `SWL_ASSERT(RequestTenantInRange, req_valid_i |-> 32'(req_tenant_i) < T)
  `SWL_ASSERT(ResponseWithRequest, rsp_valid_o |-> req_valid_i)
  `SWL_ASSERT(DecideWithRequest, state_q != SwitchIdle |-> req_valid_i)
  `SWL_ASSERT(ResponseOneCycle, rsp_valid_o |=> !rsp_valid_o)
  `SWL_ASSERT(ResponseStatusKnown,
              rsp_valid_o |-> rsp_status_o inside {UpdOk, UpdErrDrainBusy, UpdErrConfig})

  // Scan before every decision, restarted by a write that could change it
  `SWL_ASSERT(RestartOnlyUnderHold, restart_i |-> start_hold_i && decide_hold_i)
  `SWL_ASSERT(ScanStartsFromWait, scan_start_o |-> state_q == SwitchWait)
  `SWL_ASSERT(DecideAfterScan, decide |-> (state_q == SwitchDecide) || scan_done_i)
  `SWL_ASSERT(WaitAfterRestart,
              restart_i && (state_q inside {SwitchScan, SwitchDecide}) |=> state_q == SwitchWait)
  `SWL_ASSERT(CheckEndsInDecision, checking_o && !restart_i |=> checking_o || rsp_valid_o)
  `SWL_ASSERT(CheckWithStatus, check_valid_o |-> check_fail_o != '0)
  `SWL_ASSERT(ClashesSettled,
              decide |-> (renumber_clash_q == renumber_clash) && (cross_clash_q == cross_clash))

  // Flips and drains
  `SWL_ASSERT(NoFlipUnderApb, flip_valid_o |-> !decide_hold_i)
  `SWL_ASSERT(NoFlipWhileDraining, flip_valid_o |-> !drain_busy_q[tenant_q])
  `SWL_ASSERT(FlipStartsDrain, flip_valid_o |=> drain_busy_q[$past(tenant_q)])
  `SWL_ASSERT_ONEHOT0(OneDrainEnds, drain_finish)
  `SWL_ASSERT(DrainEndsOnce, drain_done_o.valid |=> !drain_busy_q[$past(finish_tenant)])
  `SWL_ASSERT(DrainWaitsForBank, drain_finish != '0 |-> (drain_finish & ~drain_busy_q) == '0)

endmodule
