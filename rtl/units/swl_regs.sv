// APB register file. It holds the hash matrix, the live tenant registers,
// both configuration banks and the statistics of every tenant, serves epoch
// switches, and gathers the error causes into ERR_STATUS and the interrupt.
// The access stage decodes, refuses and answers, the tenant stage holds the
// tenant registers and banks, and the sequencer runs the isolation scan for
// enabling TENANT_CTRL writes and epoch switches, one at a time.
module swl_regs
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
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

    // Configuration
    output logic engine_enable_o,
    output matrix_t matrix_o,
    output bank_cfg_t [T-1:0][1:0] bank_cfg_o,
    output tenant_cfg_t [T-1:0] tenant_cfg_o,
    output weight_t update_weight_o,

    // State from the datapath
    input quota_t [T-1:0] guarantee_charged_i,
    input quota_t shared_in_use_i,
    input logic [T-1:0][1:0] bank_busy_i,
    input logic idle_i,
    input logic [T-1:0] cmd_in_flight_i,

    // Error causes
    input err_event_t credit_overflow_i,
    input err_event_t read_resp_err_i,
    input err_event_t window_err_i,
    input err_event_t bad_tenant_i,
    input err_event_t update_err_i,

    // Statistics events
    input stat_event_t lookup_stat_i,
    input stat_event_t read_stat_i,
    input stat_event_t fp_read_stat_i,
    input logic [T-1:0] adm_stall_i,
    input logic [T-1:0] credit_stall_i,

    // Epoch switches from the update engine
    input logic epoch_req_valid_i,
    input tenant_t epoch_req_tenant_i,
    output logic epoch_rsp_valid_o,
    output update_status_e epoch_rsp_status_o,

    output logic irq_o
);

  `include "swl_assert.svh"

  localparam int unsigned DataW = 32;
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned RowW = $clog2(MatrixRows);
  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned WindowBaseW = AddrW - BucketShift;
  localparam int unsigned WindowLog2W = 6;
  localparam int unsigned RegionLog2W = 4;
  localparam int unsigned TableLog2W = 6;
  localparam int unsigned GlobalShift = 6;
  localparam int unsigned HalfBit = 2;
  localparam int unsigned TenantShift = $clog2(TenantStride);
  localparam int unsigned StatsShift = $clog2(StatsStride);
  localparam int unsigned StatClearBit = 0;

  typedef logic [GlobalShift-1:0] global_offset_t;
  typedef logic [TenantShift-1:0] tenant_offset_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [StatsShift-1:0] stats_offset_t;

  localparam global_offset_t OffCtrl = RegCtrl[GlobalShift-1:0];
  localparam global_offset_t OffErrStatus = RegErrStatus[GlobalShift-1:0];
  localparam global_offset_t OffIrqMask = RegIrqMask[GlobalShift-1:0];
  localparam global_offset_t OffUpdateWeight = RegUpdateWeight[GlobalShift-1:0];
  localparam tenant_offset_t OffWindowLo = tenant_offset_t'(TenantWindowLoOffset);
  localparam tenant_offset_t OffWindowHi = tenant_offset_t'(TenantWindowHiOffset);
  localparam tenant_offset_t OffWindowLog2 = tenant_offset_t'(TenantWindowLog2Offset);
  localparam stats_offset_t OffStatClear = stats_offset_t'(StatClearOffset);

  // Register state

  logic engine_enable_q;
  logic [NumErr-1:0] err_status_q;
  logic [NumErr-1:0] irq_mask_q;
  tenant_t err_tenant_q;
  weight_t update_weight_q;
  matrix_t matrix_q;
  logic irq_q;

  logic [T-1:0] tenant_enable;
  logic [T-1:0] active_bank;
  weight_t [T-1:0] weight;
  quota_t [T-1:0] guarantee;
  quota_t [T-1:0] shared_max;
  logic [T-1:0][WindowBaseW-1:0] window_base;
  logic [T-1:0][WindowLog2W-1:0] window_log2;
  addr_t [T-1:0] window_mask;

  bank_cfg_t [T-1:0][1:0] bank_cfg;
  logic [T-1:0][1:0][1:0][RegionLog2W-1:0] region_log2;
  logic [T-1:0][1:0][1:0][TableLog2W-1:0] table_log2;
  logic [T-1:0][1:0][DataW-1:0] bank_word;
  logic [T-1:0][1:0] family_overlap;
  bank_fail_t bank_fail;

  logic [T-1:0] drain_busy;
  err_event_t drain_done;
  logic [DataW-1:0] check_status;
  logic flip_valid;
  tenant_idx_t flip_tenant;

  // APB access, decode and refusals

  logic capture;
  // The statistics read takes area and tenant of the setup decode
  /* verilator lint_off UNUSEDSIGNAL */
  reg_decode_t dec_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] counter;
  reg_decode_t dec_q;
  logic write_q;
  logic strobe_full_q;
  logic [DataW-1:0] wdata_q;
  logic access_first;
  logic commit;
  logic global_write;
  logic tenant_write;
  logic guarantee_write;
  logic window_write;
  logic bank_write;
  logic matrix_write;
  logic enable_hold;
  logic enable_request;
  logic enable_decide;
  logic enable_refused;
  logic enable_commit;
  logic [DataW-1:0] read_word;
  logic [DataW-1:0] stats_word;

  swl_regs_access #(
      .Cfg(Cfg)
  ) u_access (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .capture_o(capture),
      .setup_dec_o(dec_d),
      .setup_counter_o(counter),
      .dec_o(dec_q),
      .write_o(write_q),
      .strobe_full_o(strobe_full_q),
      .wdata_o(wdata_q),
      .access_first_o(access_first),
      .commit_o(commit),
      .global_write_o(global_write),
      .tenant_write_o(tenant_write),
      .guarantee_write_o(guarantee_write),
      .window_write_o(window_write),
      .bank_write_o(bank_write),
      .matrix_write_o(matrix_write),
      .engine_enable_i(engine_enable_q),
      .idle_i(idle_i),
      .guarantee_i(guarantee),
      .guarantee_charged_i(guarantee_charged_i),
      .shared_in_use_i(shared_in_use_i),
      .tenant_enable_i(tenant_enable),
      .active_bank_i(active_bank),
      .bank_busy_i(bank_busy_i),
      .cmd_in_flight_i(cmd_in_flight_i),
      .drain_busy_i(drain_busy),
      .enable_hold_i(enable_hold),
      .enable_request_i(enable_request),
      .enable_decide_i(enable_decide),
      .enable_refused_i(enable_refused),
      .read_word_i(read_word)
  );

  global_offset_t global_offset;
  tenant_offset_t tenant_reg;
  tenant_idx_t tenant;
  logic is_bank;
  logic is_matrix;
  logic is_stats;

  assign global_offset = dec_q.addr[GlobalShift-1:0];
  assign tenant_reg = dec_q.addr[TenantShift-1:0];
  assign tenant = tenant_idx_t'(dec_q.tenant);
  assign is_bank = (dec_q.area == AreaBank);
  assign is_matrix = (dec_q.area == AreaMatrix);
  assign is_stats = (dec_q.area == AreaStats);

  // Tenant registers and banks

  swl_regs_tenant #(
      .Cfg(Cfg)
  ) u_tenant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dec_i(dec_q),
      .wdata_i(wdata_q),
      .tenant_write_i(tenant_write),
      .guarantee_write_i(guarantee_write),
      .window_write_i(window_write),
      .bank_write_i(bank_write),
      .enable_request_i(enable_request),
      .enable_commit_i(enable_commit),
      .flip_valid_i(flip_valid),
      .flip_tenant_i(flip_tenant),
      .tenant_enable_o(tenant_enable),
      .active_bank_o(active_bank),
      .weight_o(weight),
      .guarantee_o(guarantee),
      .shared_max_o(shared_max),
      .window_base_o(window_base),
      .window_log2_o(window_log2),
      .window_mask_o(window_mask),
      .bank_cfg_o(bank_cfg),
      .region_log2_o(region_log2),
      .table_log2_o(table_log2),
      .bank_word_o(bank_word),
      .family_overlap_o(family_overlap),
      .bank_fail_o(bank_fail)
  );

  // Enabling writes and epoch switches

  swl_regs_sequence #(
      .Cfg(Cfg)
  ) u_sequence (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .epoch_req_valid_i(epoch_req_valid_i),
      .epoch_req_tenant_i(epoch_req_tenant_i),
      .epoch_rsp_valid_o(epoch_rsp_valid_o),
      .epoch_rsp_status_o(epoch_rsp_status_o),
      .access_first_i(access_first),
      .dec_i(dec_q),
      .write_i(write_q),
      .strobe_full_i(strobe_full_q),
      .wdata_i(wdata_q),
      .pready_i(pready_o),
      .tenant_enable_i(tenant_enable),
      .active_bank_i(active_bank),
      .window_base_i(window_base),
      .window_log2_i(window_log2),
      .window_mask_i(window_mask),
      .bank_cfg_i(bank_cfg),
      .region_log2_i(region_log2),
      .table_log2_i(table_log2),
      .family_overlap_i(family_overlap),
      .bank_fail_i(bank_fail),
      .bank_busy_i(bank_busy_i),
      .cmd_in_flight_i(cmd_in_flight_i),
      .enable_hold_o(enable_hold),
      .enable_request_o(enable_request),
      .enable_decide_o(enable_decide),
      .enable_refused_o(enable_refused),
      .enable_commit_o(enable_commit),
      .flip_valid_o(flip_valid),
      .flip_tenant_o(flip_tenant),
      .drain_busy_o(drain_busy),
      .drain_done_o(drain_done),
      .check_status_o(check_status)
  );

  // Read mux

  swl_regs_read #(
      .Cfg(Cfg)
  ) u_read (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dec_i(dec_q),
      .engine_enable_i(engine_enable_q),
      .idle_i(idle_i),
      .err_status_i(err_status_q),
      .irq_mask_i(irq_mask_q),
      .err_tenant_i(err_tenant_q),
      .update_weight_i(update_weight_q),
      .drain_busy_i(drain_busy),
      .shared_in_use_i(shared_in_use_i),
      .check_status_i(check_status),
      .matrix_i(matrix_q),
      .tenant_enable_i(tenant_enable),
      .active_bank_i(active_bank),
      .weight_i(weight),
      .guarantee_i(guarantee),
      .shared_max_i(shared_max),
      .window_base_i(window_base),
      .window_log2_i(window_log2),
      .guarantee_charged_i(guarantee_charged_i),
      .bank_busy_i(bank_busy_i),
      .bank_word_i(bank_word),
      .stats_word_i(stats_word),
      .read_word_o(read_word)
  );

  // Global registers and matrix

  logic [NumErr-1:0] err_set;
  logic [NumErr-1:0] err_clear;
  logic [NumErr-1:0] err_status_d;
  logic [NumErr-1:0] irq_mask_d;
  tenant_t err_tenant_d;

  always_comb begin
    err_set = '0;
    err_set[ErrCreditOverflow] = credit_overflow_i.valid;
    err_set[ErrReadResp] = read_resp_err_i.valid;
    err_set[ErrOverflowWindow] = window_err_i.valid;
    err_set[ErrDrainDone] = drain_done.valid;
    err_set[ErrUpdate] = update_err_i.valid;
    err_set[ErrBadTenant] = bad_tenant_i.valid;
  end

  // Of several events in one cycle, the lowest cause bit names the tenant
  always_comb begin
    if (credit_overflow_i.valid) begin
      err_tenant_d = credit_overflow_i.tenant;
    end else if (read_resp_err_i.valid) begin
      err_tenant_d = read_resp_err_i.tenant;
    end else if (window_err_i.valid) begin
      err_tenant_d = window_err_i.tenant;
    end else if (drain_done.valid) begin
      err_tenant_d = drain_done.tenant;
    end else if (update_err_i.valid) begin
      err_tenant_d = update_err_i.tenant;
    end else if (bad_tenant_i.valid) begin
      err_tenant_d = bad_tenant_i.tenant;
    end else begin
      err_tenant_d = err_tenant_q;
    end
  end

  // A cause that arrives with its clear stays set
  assign err_clear = (global_write && global_offset == OffErrStatus) ? wdata_q[NumErr-1:0] : '0;
  assign err_status_d = (err_status_q & ~err_clear) | err_set;
  assign irq_mask_d = (global_write && global_offset == OffIrqMask) ? wdata_q[NumErr-1:0] :
                                                                       irq_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_enable_q <= 1'b0;
      err_status_q <= '0;
      irq_mask_q <= '0;
      err_tenant_q <= '0;
      update_weight_q <= WeightW'(1);
    end else begin
      err_status_q <= err_status_d;
      irq_mask_q   <= irq_mask_d;
      err_tenant_q <= err_tenant_d;
      if (global_write && global_offset == OffCtrl) begin
        engine_enable_q <= wdata_q[0];
      end
      if (global_write && global_offset == OffUpdateWeight) begin
        update_weight_q <= wdata_q[WeightW-1:0];
      end
    end
  end

  // Like the APB answer, the interrupt is cleared at an edge and not
  // asynchronously, because its receiver need not be reset with the block
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(err_status_d & irq_mask_d);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < MatrixRows; r++) begin
        matrix_q[r] <= '0;
      end
    end else if (matrix_write) begin
      for (int unsigned r = 0; r < MatrixRows; r++) begin
        if (dec_q.row == RowW'(r)) begin
          if (dec_q.addr[HalfBit]) begin
            matrix_q[r][HashW-1:32] <= wdata_q;
          end else begin
            matrix_q[r][31:0] <= wdata_q;
          end
        end
      end
    end
  end

  // Statistics

  logic stats_setup;
  logic stats_read;
  logic stats_clear;

  // The clear is taken from the decode rather than from commit, which would
  // bring the guarantee sum into the counters' path. A write of the clear
  // word is refused only for its strobes.
  assign stats_setup = capture && (dec_d.area == AreaStats);
  assign stats_read = access_first && !write_q && is_stats;
  assign stats_clear = access_first && write_q && strobe_full_q && is_stats &&
                       (dec_q.addr[StatsShift-1:0] == OffStatClear) && wdata_q[StatClearBit];

  swl_regs_stats #(
      .Cfg(Cfg)
  ) u_stats (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_stat_i(lookup_stat_i),
      .read_stat_i(read_stat_i),
      .fp_read_stat_i(fp_read_stat_i),
      .adm_stall_i(adm_stall_i),
      .credit_stall_i(credit_stall_i),
      .rd_setup_i(stats_setup),
      .rd_tenant_i(tenant_idx_t'(dec_d.tenant)),
      .rd_counter_i(counter),
      .rd_high_i(paddr_i[HalfBit]),
      .rd_access_i(stats_read),
      .rd_data_o(stats_word),
      .clear_valid_i(stats_clear),
      .clear_tenant_i(tenant)
  );

  // Outputs

  assign engine_enable_o = engine_enable_q;
  assign matrix_o = matrix_q;
  assign bank_cfg_o = bank_cfg;
  assign update_weight_o = update_weight_q;
  assign irq_o = irq_q;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      tenant_cfg_o[t].enable = tenant_enable[t];
      tenant_cfg_o[t].active_bank = active_bank[t];
      tenant_cfg_o[t].weight = weight[t];
      tenant_cfg_o[t].guarantee = guarantee[t];
      tenant_cfg_o[t].shared_max = shared_max[t];
      tenant_cfg_o[t].window_base = {window_base[t], BucketShift'(0)};
      tenant_cfg_o[t].window_mask = window_mask[t];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // PPROT carries nothing this block uses
  logic pprot_unused;
  assign pprot_unused = ^pprot_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // Enabling writes hold the requester
  `SWL_ASSERT(EnableWaitsQuietly, enable_hold |-> !pready_o && !capture && !access_first)
  `SWL_ASSERT(EnableHeldByRequester, enable_hold |-> psel_i && penable_i && pwrite_i)
  `SWL_ASSERT_KNOWN(IrqKnown, irq_o)
  `SWL_ASSERT_KNOWN(CausesKnown, {credit_overflow_i.valid, read_resp_err_i.valid,
                                  window_err_i.valid, drain_done.valid, update_err_i.valid,
                                  bad_tenant_i.valid})

  // Refused writes change nothing, and enabled tenants keep their bank
  // unless an epoch switch flips it
  `SWL_ASSERT(RefusedLeavesMatrix, pslverr_o |-> $stable(matrix_q))
  `SWL_ASSERT(RefusedLeavesTenants, pslverr_o |-> $stable(tenant_cfg_o))
  `SWL_ASSERT(RefusedLeavesBanks, pslverr_o |-> $stable(bank_cfg))
  `SWL_ASSERT(MatrixFrozenWhileEnabled, $past(engine_enable_q) |-> $stable(matrix_q))
  for (genvar t = 0; t < T; t++) begin : gen_tenant_check
`ifndef SYNTHESIS
    logic flipped;

    assign flipped = flip_valid && (flip_tenant == tenant_idx_t'(t));

    `SWL_ASSERT(EnabledKeepsBank, tenant_enable[t] && !flipped |=> $stable(active_bank[t]))
`endif
    `SWL_ASSERT(DrainingKeepsBanks, drain_busy[t] |=> $stable(bank_cfg[t]))
    `SWL_ASSERT(EnabledKeepsWindow,
                tenant_enable[t] |=> $stable(window_base[t]) && $stable(window_log2[t]))
    `SWL_ASSERT(CommandKeepsWindow,
                cmd_in_flight_i[t] |=> $stable(window_base[t]) && $stable(window_log2[t]))
    for (genvar b = 0; b < 2; b++) begin : gen_bank_check
      `SWL_ASSERT(EnabledKeepsActiveBank,
                  tenant_enable[t] && (active_bank[t] == b) |=> $stable(bank_cfg[t][b]))
    end
  end
`ifndef SYNTHESIS
  logic is_window;

  assign is_window = tenant_reg inside {OffWindowLo, OffWindowHi, OffWindowLog2};
`endif
  `SWL_ASSERT(ClearIsCommitted, stats_clear |-> commit)
  `SWL_ASSERT(WindowWriteIsCommitted, window_write && is_window |-> commit)
  `SWL_ASSERT(BankWriteIsCommitted, bank_write == (commit && is_bank))
  `SWL_ASSERT(MatrixWriteIsCommitted, matrix_write == (commit && is_matrix))
  `SWL_ASSERT(IrqFollowsStatus, irq_q == |(err_status_q & irq_mask_q))
  `SWL_ASSERT(ResetClearsIrq, !rst_ni |=> !irq_o, clk_i, 1'b1)

endmodule
