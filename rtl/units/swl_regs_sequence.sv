// Enabling TENANT_CTRL writes and epoch switches share one isolation scan, in
// the order they arrive. An enabling write starts the scan in its first access
// cycle, unless another tenant's switch is scanning or waits for its
// decision. The write then starts in the cycle after that decision, once the
// flip is visible in the claims, and it is decided in the scan's done cycle.
module swl_regs_sequence
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1,
    localparam int unsigned DataW = 32,
    localparam int unsigned WindowBaseW = AddrW - $clog2(BucketBytes),
    localparam int unsigned WindowLog2W = 6,
    localparam int unsigned RegionLog2W = 4,
    localparam int unsigned TableLog2W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Epoch switches from the update engine
    input logic epoch_req_valid_i,
    input tenant_t epoch_req_tenant_i,
    output logic epoch_rsp_valid_o,
    output update_status_e epoch_rsp_status_o,

    // Captured access, of which the sequencer reads area, tenant and offset
    input logic access_first_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input reg_decode_t dec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic write_i,
    input logic strobe_full_i,
    input logic [DataW-1:0] wdata_i,
    input logic pready_i,

    // Tenant registers and banks
    input logic [T-1:0] tenant_enable_i,
    input logic [T-1:0] active_bank_i,
    input logic [T-1:0][WindowBaseW-1:0] window_base_i,
    input logic [T-1:0][WindowLog2W-1:0] window_log2_i,
    input addr_t [T-1:0] window_mask_i,
    input bank_cfg_t [T-1:0][1:0] bank_cfg_i,
    input logic [T-1:0][1:0][1:0][RegionLog2W-1:0] region_log2_i,
    input logic [T-1:0][1:0][1:0][TableLog2W-1:0] table_log2_i,
    input logic [T-1:0][1:0] family_overlap_i,
    input bank_fail_t bank_fail_i,

    // State from the datapath
    input logic [T-1:0][1:0] bank_busy_i,
    input logic [T-1:0] cmd_in_flight_i,

    // Enabling writes
    output logic enable_hold_o,
    output logic enable_request_o,
    output logic enable_decide_o,
    output logic enable_refused_o,
    output logic enable_commit_o,

    // Switches and drains
    output logic flip_valid_o,
    output logic [TenantIdxW-1:0] flip_tenant_o,
    output logic [T-1:0] drain_busy_o,
    output err_event_t drain_done_o,

    output logic [DataW-1:0] check_status_o
);

  `include "swl_assert.svh"

  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned TenantShift = $clog2(TenantStride);

  typedef logic [TenantShift-1:0] tenant_offset_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  localparam tenant_offset_t OffTenantCtrl = tenant_offset_t'(TenantCtrlOffset);

  // TENANT_CTRL bits
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlBankBit = 1;

  tenant_offset_t tenant_reg;
  tenant_idx_t tenant;
  logic is_tenant;
  logic is_bank;
  logic check_bank;
  logic new_enable;
  logic new_bank;

  assign tenant_reg = dec_i.addr[TenantShift-1:0];
  assign tenant = tenant_idx_t'(dec_i.tenant);
  assign is_tenant = (dec_i.area == AreaTenant);
  assign is_bank = (dec_i.area == AreaBank);
  assign check_bank = active_bank_i[tenant];
  assign new_enable = wdata_i[CtrlEnableBit];
  assign new_bank = wdata_i[CtrlBankBit];

  // Epoch switches, never decided in the first access cycle of an APB access.
  // A switch starts its scan only when no enabling write waits or scans, but
  // it can be decided while a write waits, because that write takes effect only
  // after its own scan.

  logic enable_pending_q;
  logic enable_wait_q;
  logic flip_valid;
  tenant_idx_t flip_tenant;
  logic [T-1:0] drain_busy;
  logic [T-1:0] drain_bank;
  logic [T-1:0][WindowBaseW-1:0] window_mask_base;
  logic epoch_restart;
  logic epoch_checking;
  logic epoch_scan_start;
  logic [1:0] epoch_scan_counts;
  word_t [1:0] epoch_scan_base;
  logic [1:0][RegionLog2W-1:0] epoch_scan_log2;
  logic epoch_check_valid;
  check_fail_t epoch_check_fail;
  logic scan_busy;
  logic scan_done;
  logic scan_region_fail;
  logic scan_window_fail;
  tenant_t scan_found;

  for (genvar t = 0; t < T; t++) begin : gen_window_mask
    assign window_mask_base[t] = window_mask_i[t][AddrW-1:BucketShift];
  end

  swl_regs_epoch #(
      .Cfg(Cfg)
  ) u_epoch (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(epoch_req_valid_i),
      .req_tenant_i(epoch_req_tenant_i),
      .rsp_valid_o(epoch_rsp_valid_o),
      .rsp_status_o(epoch_rsp_status_o),
      .start_hold_i(access_first_i || enable_pending_q || enable_wait_q),
      .decide_hold_i(access_first_i || enable_wait_q),
      .restart_i(epoch_restart),
      .checking_o(epoch_checking),
      .scan_start_o(epoch_scan_start),
      .scan_counts_o(epoch_scan_counts),
      .scan_region_base_o(epoch_scan_base),
      .scan_region_log2_o(epoch_scan_log2),
      .scan_done_i(scan_done),
      .scan_region_fail_i(scan_region_fail),
      .check_valid_o(epoch_check_valid),
      .check_fail_o(epoch_check_fail),
      .bank_cfg_i(bank_cfg_i),
      .region_log2_i(region_log2_i),
      .table_log2_i(table_log2_i),
      .family_overlap_i(family_overlap_i),
      .window_base_i(window_base_i),
      .window_log2_i(window_log2_i),
      .window_mask_i(window_mask_base),
      .active_bank_i(active_bank_i),
      .bank_busy_i(bank_busy_i),
      .flip_valid_o(flip_valid),
      .flip_tenant_o(flip_tenant),
      .drain_busy_o(drain_busy),
      .drain_bank_o(drain_bank),
      .drain_done_o(drain_done_o)
  );

  // Claims of every tenant, as the scan fetches them

  logic [T-1:0][1:0] claimed;
  logic [T-1:0][1:0][1:0] counts;
  word_t [T-1:0][1:0][1:0] region_base;
  logic [T-1:0] window_held;

  for (genvar t = 0; t < T; t++) begin : gen_claim
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      assign claimed[t][b] = (tenant_enable_i[t] && (active_bank_i[t] == b)) ||
                             (drain_busy[t] && (drain_bank[t] == b));
      for (genvar f = 0; f < 2; f++) begin : gen_family
        assign counts[t][b][f] = (bank_cfg_i[t][b].family[f].slot_valid != '0);
        assign region_base[t][b][f] = bank_cfg_i[t][b].family[f].region_base;
      end
    end
    assign window_held[t] = tenant_enable_i[t] || cmd_in_flight_i[t];
  end

  // Scan start

  logic enable_request;
  logic enable_defer;
  logic enable_resume;
  logic enable_start;
  logic scan_start;
  tenant_idx_t scan_subject;
  logic [1:0] scan_counts;
  word_t [1:0] scan_base;
  logic [1:0][RegionLog2W-1:0] scan_log2;

  assign enable_request = access_first_i && write_i && is_tenant && strobe_full_i &&
                          (tenant_reg == OffTenantCtrl) && !tenant_enable_i[tenant] &&
                          new_enable && (new_bank == active_bank_i[tenant]);
  assign enable_defer = enable_request && epoch_checking && (tenant != flip_tenant);
  assign enable_resume = enable_pending_q && !epoch_checking;
  assign enable_start = (enable_request && !enable_defer) || enable_resume;
  assign scan_start = enable_start || epoch_scan_start;

  // A write that could change the shadow bank restarts a switch. This takes
  // in an enabling write of the switching tenant, which then starts at once.
  assign epoch_restart = access_first_i && write_i && (tenant == flip_tenant) &&
                         (is_bank || (is_tenant && (tenant_reg == OffTenantCtrl)));

  // The switch never starts in a cycle with an APB access or an enabling
  // write, so its start alone selects the subject and keeps the write's
  // decode off the select.
  always_comb begin
    if (epoch_scan_start) begin
      scan_subject = flip_tenant;
      scan_counts = epoch_scan_counts;
      scan_base = epoch_scan_base;
      scan_log2 = epoch_scan_log2;
    end else begin
      scan_subject = tenant;
      scan_counts = counts[tenant][check_bank];
      scan_base = region_base[tenant][check_bank];
      scan_log2 = region_log2_i[tenant][check_bank];
    end
  end

  swl_regs_isolation #(
      .Cfg(Cfg)
  ) u_isolation (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(scan_start),
      .abort_i(epoch_restart),
      .subject_i(scan_subject),
      .subject_counts_i(scan_counts),
      .subject_region_base_i(scan_base),
      .subject_region_log2_i(scan_log2),
      .window_check_i(!epoch_scan_start),
      .window_tenant_i(tenant),
      .claimed_i(claimed),
      .counts_i(counts),
      .region_base_i(region_base),
      .region_log2_i(region_log2_i),
      .held_i(window_held),
      .window_base_i(window_base_i),
      .window_log2_i(window_log2_i),
      .busy_o(scan_busy),
      .done_o(scan_done),
      .region_fail_o(scan_region_fail),
      .window_fail_o(scan_window_fail),
      .found_o(scan_found)
  );

  // Enabling write: configuration checks registered in the first access
  // cycle, scan results at the end, decided in the done cycle. Nothing the
  // checks read can change while the write waits for a switch, because that
  // switch is of another tenant.

  bank_fail_t enable_bank_fail_q;
  check_fail_t enable_fail;
  logic enable_decide;
  logic enable_refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_pending_q <= 1'b0;
      enable_wait_q <= 1'b0;
      enable_bank_fail_q <= '0;
    end else begin
      enable_pending_q <= enable_defer || (enable_pending_q && epoch_checking);
      enable_wait_q <= enable_start || (enable_wait_q && !scan_done);
      if (enable_request) begin
        enable_bank_fail_q <= bank_fail_i;
      end
    end
  end

  always_comb begin
    enable_fail = '0;
    enable_fail[NumBankChecks-1:0] = enable_bank_fail_q;
    enable_fail[CheckTenantRegion] = scan_region_fail;
    enable_fail[CheckTenantWindow] = scan_window_fail;
  end

  assign enable_decide  = enable_wait_q && scan_done;
  assign enable_refused = (enable_fail != '0);

  // CHECK_STATUS: the last refusal by a check

  function automatic logic [DataW-1:0] check_word(check_fail_t fail, tenant_idx_t subject,
                                                  tenant_t found, logic switched);
    logic [DataW-1:0] word;
    word = '0;
    word[NumChecks-1:0] = fail;
    word[CheckTenantLsb+:TenantW] = tenant_t'(subject);
    word[CheckOtherLsb+:TenantW] = found;
    word[CheckSwitchBit] = switched;
    return word;
  endfunction

  logic [DataW-1:0] check_status_q;
  logic check_refusal;

  assign check_refusal = (enable_decide && enable_refused) || epoch_check_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_status_q <= '0;
    end else if (enable_decide && enable_refused) begin
      check_status_q <= check_word(enable_fail, tenant, scan_found, 1'b0);
    end else if (epoch_check_valid) begin
      check_status_q <= check_word(epoch_check_fail, flip_tenant, scan_found, 1'b1);
    end
  end

  assign enable_hold_o = enable_pending_q || enable_wait_q;
  assign enable_request_o = enable_request;
  assign enable_decide_o = enable_decide;
  assign enable_refused_o = enable_refused;
  assign enable_commit_o = enable_decide && !enable_refused;
  assign flip_valid_o = flip_valid;
  assign flip_tenant_o = flip_tenant;
  assign drain_busy_o = drain_busy;
  assign check_status_o = check_status_q;

  `SWL_ASSERT(EnableAnsweredAfterScan, enable_request && !enable_defer |-> ##(T+3) pready_i)
  `SWL_ASSERT(ResumedAnsweredAfterScan, enable_resume |-> ##(T+3) pready_i)
  `SWL_ASSERT(EnableScanOwned, enable_wait_q |-> scan_busy || scan_done)
  `SWL_ASSERT(PendingOrScanning, !(enable_pending_q && enable_wait_q))
  `SWL_ASSERT(PendingBehindSwitch, enable_pending_q |-> !scan_start || enable_resume)
  `SWL_ASSERT(EnableLandsAfterScan, enable_request |=> !tenant_enable_i[$past(tenant)])
  `SWL_ASSERT(NoFlipUnderApb, flip_valid |-> !access_first_i && !enable_wait_q)
  `SWL_ASSERT(NoDecisionInFirstAccess, access_first_i && !enable_request |=> !epoch_rsp_valid_o)
  `SWL_ASSERT(OneScanStart, !(enable_start && epoch_scan_start))
  `SWL_ASSERT(
      SwitchKeepsScan,
      enable_request && epoch_checking && (tenant != flip_tenant) |-> !epoch_restart && !scan_start)
  `SWL_COVER(EnableBehindSwitch, enable_defer)
  `SWL_COVER(SwitchBehindEnable, enable_wait_q && !epoch_checking && epoch_req_valid_i)
  `SWL_ASSERT(SwitchWaitsForWrite, enable_pending_q || enable_wait_q |-> !epoch_scan_start)
`ifndef SYNTHESIS
  // Access cycle of a waiting enabling write, the first one being 1
  int unsigned enable_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_cycle_q <= 0;
    end else if (enable_request) begin
      enable_cycle_q <= 2;
    end else if (enable_pending_q || enable_wait_q) begin
      enable_cycle_q <= enable_cycle_q + 1;
    end
  end

  `SWL_ASSERT(EnableWaitBounded, enable_pending_q || enable_wait_q |-> enable_cycle_q <= 2 * T + 7)
  `SWL_ASSERT(EnableAnsweredInTime, pready_i && $past(enable_wait_q)
                                    |-> enable_cycle_q inside {[T + 4 : 2 * T + 8]})
`endif
  `SWL_ASSERT(OneRefusalRecorded, !(enable_decide && epoch_check_valid))
  `SWL_ASSERT(CheckStatusOnRefusal, !$stable(check_status_q) |-> $past(check_refusal))

endmodule
