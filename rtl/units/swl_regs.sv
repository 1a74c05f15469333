// APB register file. It holds the hash matrix, the live tenant registers,
// both configuration banks and the statistics of every tenant, serves epoch
// switches, and gathers the error causes into ERR_STATUS and the interrupt.
// Every access but one takes one wait state: we decode the address in the
// setup cycle, read, check and commit a write in the first access cycle, and
// answer from flops in the second. A TENANT_CTRL write that sets ENABLE runs
// the isolation scan first and commits in the cycle after the scan, and when
// another tenant's switch holds the scan, it waits for that switch's decision.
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

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned DataW = 32;
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned RowW = $clog2(MatrixRows);
  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned WindowBaseW = AddrW - BucketShift;
  localparam int unsigned WindowLog2W = 6;
  localparam int unsigned RegionLog2W = 4;
  localparam int unsigned TableLog2W = 6;
  localparam int unsigned SumW = QuotaW + $clog2(T + 2);
  // Release 1.0, major number in the upper nibble
  localparam logic [7:0] Version = 8'h10;
  localparam bit SmallBuild = (Cfg == CfgSmall);

  // Address layout
  localparam int unsigned GlobalShift = 6;
  localparam int unsigned RowShift = 3;
  localparam int unsigned HalfBit = 2;
  localparam int unsigned TenantShift = $clog2(TenantStride);
  localparam int unsigned BankShift = $clog2(BankStride);
  localparam int unsigned BankTenantShift = $clog2(BankTenantStride);
  localparam int unsigned FamilyShift = $clog2(FamilyStride);
  localparam int unsigned MatrixBytes = MatrixRows * 8;
  localparam int unsigned TenantAreaBytes = T * TenantStride;
  localparam int unsigned BankAreaBytes = T * BankTenantStride;
  localparam int unsigned StatsShift = $clog2(StatsStride);
  localparam int unsigned StatsAreaBytes = T * StatsStride;
  localparam int unsigned CounterShift = 3;
  localparam int unsigned CounterIdxW = 3;
  localparam int unsigned NumCounters = 5;

  typedef logic [GlobalShift-1:0] global_offset_t;
  typedef logic [TenantShift-1:0] tenant_offset_t;
  typedef logic [FamilyShift-1:0] fam_offset_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [StatsShift-1:0] stats_offset_t;

  localparam global_offset_t OffId = RegId[GlobalShift-1:0];
  localparam global_offset_t OffCtrl = RegCtrl[GlobalShift-1:0];
  localparam global_offset_t OffStatus = RegStatus[GlobalShift-1:0];
  localparam global_offset_t OffErrStatus = RegErrStatus[GlobalShift-1:0];
  localparam global_offset_t OffIrqMask = RegIrqMask[GlobalShift-1:0];
  localparam global_offset_t OffErrTenant = RegErrTenant[GlobalShift-1:0];
  localparam global_offset_t OffUpdateWeight = RegUpdateWeight[GlobalShift-1:0];
  localparam global_offset_t OffDrainBusy = RegDrainBusy[GlobalShift-1:0];
  localparam global_offset_t OffSharedInUse = RegSharedInUse[GlobalShift-1:0];
  localparam global_offset_t OffCheckStatus = RegCheckStatus[GlobalShift-1:0];

  localparam tenant_offset_t OffTenantCtrl = tenant_offset_t'(TenantCtrlOffset);
  localparam tenant_offset_t OffWeight = tenant_offset_t'(TenantWeightOffset);
  localparam tenant_offset_t OffGuarantee = tenant_offset_t'(TenantGuaranteeOffset);
  localparam tenant_offset_t OffSharedMax = tenant_offset_t'(TenantSharedMaxOffset);
  localparam tenant_offset_t OffWindowLo = tenant_offset_t'(TenantWindowLoOffset);
  localparam tenant_offset_t OffWindowHi = tenant_offset_t'(TenantWindowHiOffset);
  localparam tenant_offset_t OffWindowLog2 = tenant_offset_t'(TenantWindowLog2Offset);
  localparam tenant_offset_t OffCharged = tenant_offset_t'(TenantChargedOffset);
  localparam tenant_offset_t OffTenantStatus = tenant_offset_t'(TenantStatusOffset);
  localparam stats_offset_t OffStatClear = stats_offset_t'(StatClearOffset);
  localparam int unsigned StatClearBit = 0;

  // TENANT_CTRL and TENANT_STATUS bits
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlBankBit = 1;
  localparam int unsigned StatusDrainBit = 2;

  typedef enum logic [2:0] {
    AreaNone,
    AreaGlobal,
    AreaMatrix,
    AreaTenant,
    AreaBank,
    AreaStats
  } area_e;

  typedef struct packed {
    area_e area;
    logic read_only;
    tenant_idx_t tenant;
    logic bank;
    logic [RowW-1:0] row;
    logic [ApbAddrW-1:0] addr;
  } decode_t;

  function automatic addr_t window_mask(logic [WindowLog2W-1:0] log2);
    addr_t mask;
    for (int unsigned i = 0; i < AddrW; i++) begin
      mask[i] = (i < 32'(log2));
    end
    return mask;
  endfunction

  function automatic logic fam_reg_mapped(fam_offset_t offset);
    return (32'(offset) < NB) ||
           (32'(offset) inside {FamRegionOffset, FamTableLoOffset, FamTableHiOffset,
                                FamTableLog2Offset, FamSaltLoOffset, FamSaltHiOffset,
                                FamDefaultOffset});
  endfunction

  // Setup cycle: capture and decode

  logic setup;
  logic [ApbAddrW-1:0] matrix_offset;
  logic [ApbAddrW-1:0] tenant_offset;
  logic [ApbAddrW-1:0] bank_offset;
  logic [ApbAddrW-1:0] stats_offset;
  logic [BankShift-1:0] in_bank;
  stats_offset_t in_stats;
  logic [CounterIdxW-1:0] counter;
  logic is_counter;
  logic fam_mapped;
  logic bank_reg_mapped;
  decode_t dec_d;

  assign setup = psel_i && !penable_i;
  assign matrix_offset = paddr_i - RegMatrixBase;
  assign tenant_offset = paddr_i - RegTenantBase;
  assign bank_offset = paddr_i - RegBankBase;
  assign stats_offset = paddr_i - RegStatsBase;
  assign in_stats = stats_offset[StatsShift-1:0];
  assign counter = in_stats[CounterShift+:CounterIdxW];
  assign is_counter = (32'(counter) < NumCounters);
  assign in_bank = bank_offset[BankShift-1:0];
  assign fam_mapped = fam_reg_mapped(in_bank[FamilyShift-1:0]);
  assign bank_reg_mapped = (32'(in_bank) == BankBudgetOffset) ||
                           ((32'(in_bank) < BankBudgetOffset) && fam_mapped);

  always_comb begin
    dec_d = '0;
    dec_d.addr = paddr_i;
    if (paddr_i[1:0] == 2'b00) begin
      if (paddr_i <= RegCheckStatus) begin
        dec_d.area = AreaGlobal;
        dec_d.read_only = (paddr_i inside {RegId, RegStatus, RegErrTenant, RegDrainBusy,
                                           RegSharedInUse, RegCheckStatus});
      end else if (paddr_i >= RegMatrixBase && 32'(matrix_offset) < MatrixBytes) begin
        dec_d.area = AreaMatrix;
        dec_d.row  = matrix_offset[RowShift+:RowW];
      end else if (paddr_i >= RegTenantBase && 32'(tenant_offset) < TenantAreaBytes &&
                   32'(tenant_offset[TenantShift-1:0]) <= TenantStatusOffset) begin
        dec_d.area = AreaTenant;
        dec_d.tenant = tenant_offset[TenantShift+:TenantIdxW];
        dec_d.read_only = (32'(tenant_offset[TenantShift-1:0]) inside {TenantChargedOffset,
                                                                      TenantStatusOffset});
      end else if (paddr_i >= RegBankBase && 32'(bank_offset) < BankAreaBytes &&
                   bank_reg_mapped) begin
        dec_d.area   = AreaBank;
        dec_d.tenant = bank_offset[BankTenantShift+:TenantIdxW];
        dec_d.bank   = bank_offset[BankShift];
      end else if (paddr_i >= RegStatsBase && 32'(stats_offset) < StatsAreaBytes &&
                   (is_counter || in_stats == OffStatClear)) begin
        dec_d.area = AreaStats;
        dec_d.tenant = stats_offset[StatsShift+:TenantIdxW];
        dec_d.read_only = is_counter;
      end
    end
  end

  decode_t dec_q;
  logic write_q;
  logic strobe_full_q;
  logic [DataW-1:0] wdata_q;

  // The request is captured in its setup cycle, or in the first cycle after
  // reset when its setup cycle fell into reset, so such an access still ends
  // normally, one cycle later.
  logic capture;
  logic decoded_q;
  logic access_first;
  logic pready_q;
  logic enable_pending_q;
  logic enable_wait_q;

  assign capture = psel_i && !decoded_q && !pready_q && !enable_pending_q && !enable_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q <= '0;
      write_q <= 1'b0;
      strobe_full_q <= 1'b0;
      wdata_q <= '0;
      decoded_q <= 1'b0;
    end else begin
      if (capture) begin
        dec_q <= dec_d;
        write_q <= pwrite_i;
        strobe_full_q <= (pstrb_i == 4'b1111);
        wdata_q <= pwdata_i;
      end
      decoded_q <= capture || (decoded_q && !access_first);
    end
  end

  // Handshake

  logic pslverr_q;
  logic [DataW-1:0] prdata_q;
  logic access_error;
  logic [DataW-1:0] read_word;
  logic commit;
  logic enable_request;
  logic enable_decide;
  logic enable_refused;
  logic enable_commit;
  logic answer;

  assign access_first = psel_i && penable_i && decoded_q;

  // A write lands in the cycle in which it was checked, so nothing can change
  // between the two. An enabling write is checked and lands in the cycle its
  // scan is done instead. Only the TENANT_CTRL branch looks at it, which
  // keeps the scan start off the paths into the other registers.
  assign commit = access_first && write_q && !access_error;
  assign enable_commit = enable_decide && !enable_refused;
  assign answer = (access_first && !enable_request) || enable_decide;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q <= answer;
      pslverr_q <= (access_first && !enable_request && access_error) ||
                   (enable_decide && enable_refused);
      prdata_q <= (access_first && !write_q && !access_error) ? read_word : '0;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // Register state

  logic engine_enable_q;
  logic [NumErr-1:0] err_status_q;
  logic [NumErr-1:0] irq_mask_q;
  tenant_t err_tenant_q;
  weight_t update_weight_q;
  matrix_t matrix_q;
  logic irq_q;

  logic [T-1:0] tenant_enable_q;
  logic [T-1:0] active_bank_q;
  weight_t [T-1:0] weight_q;
  quota_t [T-1:0] guarantee_q;
  quota_t [T-1:0] shared_max_q;
  logic [T-1:0][WindowBaseW-1:0] window_base_q;
  logic [T-1:0][WindowLog2W-1:0] window_log2_q;
  addr_t [T-1:0] window_mask_q;

  bank_cfg_t [T-1:0][1:0] bank_cfg;
  logic [T-1:0][1:0][1:0][RegionLog2W-1:0] region_log2;
  logic [T-1:0][1:0][1:0][TableLog2W-1:0] table_log2;
  logic [T-1:0][1:0][DataW-1:0] bank_word;
  logic [T-1:0][1:0] family_overlap;

  logic [T-1:0] drain_busy;
  logic [T-1:0] drain_bank;
  logic [DataW-1:0] check_status_q;

  // Access selects

  global_offset_t global_offset;
  tenant_offset_t tenant_reg;
  tenant_idx_t tenant;
  logic is_global;
  logic is_matrix;
  logic is_tenant;
  logic is_bank;
  logic is_stats;

  assign global_offset = dec_q.addr[GlobalShift-1:0];
  assign tenant_reg = dec_q.addr[TenantShift-1:0];
  assign tenant = dec_q.tenant;
  assign is_global = (dec_q.area == AreaGlobal);
  assign is_matrix = (dec_q.area == AreaMatrix);
  assign is_tenant = (dec_q.area == AreaTenant);
  assign is_bank = (dec_q.area == AreaBank);
  assign is_stats = (dec_q.area == AreaStats);

  // Guarantee raise: the sum of max(guarantee, charged) with the new value

  quota_t new_quota;
  quota_t [T-1:0] granted;
  quota_t [T-1:0] held;
  logic [SumW-1:0] quota_sum;
  logic guarantee_raise;

  assign new_quota = wdata_q[QuotaW-1:0];
  assign guarantee_raise = (new_quota > guarantee_q[tenant]);

  always_comb begin
    quota_sum = SumW'(shared_in_use_i);
    for (int unsigned t = 0; t < T; t++) begin
      granted[t] = (tenant == tenant_idx_t'(t)) ? new_quota : guarantee_q[t];
      held[t] = (granted[t] > guarantee_charged_i[t]) ? granted[t] : guarantee_charged_i[t];
      quota_sum += SumW'(held[t]);
    end
  end

  // Configuration checks on the active bank of the addressed tenant

  logic check_bank;
  bank_fail_t bank_fail;

  assign check_bank = active_bank_q[tenant];

  swl_regs_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bank_i(bank_cfg[tenant][check_bank]),
      .region_log2_i(region_log2[tenant][check_bank]),
      .table_log2_i(table_log2[tenant][check_bank]),
      .window_base_i(window_base_q[tenant]),
      .window_log2_i(window_log2_q[tenant]),
      .window_mask_i(window_mask_q[tenant][AddrW-1:BucketShift]),
      .family_overlap_i(family_overlap[tenant][check_bank]),
      .fail_o(bank_fail)
  );

  // Write refusals

  logic new_enable;
  logic new_bank;
  logic ctrl_refused;
  logic window_refused;
  logic window_write;
  logic tenant_refused;
  logic bank_refused;
  logic bank_write;
  logic matrix_refused;
  logic matrix_write;

  assign new_enable = wdata_q[CtrlEnableBit];
  assign new_bank = wdata_q[CtrlBankBit];
  assign ctrl_refused = (new_bank != active_bank_q[tenant]) &&
                        (tenant_enable_q[tenant] || new_enable);
  assign window_refused = tenant_enable_q[tenant] || (|bank_busy_i[tenant]) ||
                          cmd_in_flight_i[tenant];


  always_comb begin
    unique case (tenant_reg)
      OffTenantCtrl: tenant_refused = ctrl_refused;
      OffGuarantee: tenant_refused = guarantee_raise && (32'(quota_sum) > Cfg.num_ctx);
      OffWindowLo, OffWindowHi, OffWindowLog2: tenant_refused = window_refused;
      default: tenant_refused = 1'b0;
    endcase
  end

  assign bank_refused = bank_busy_i[tenant][dec_q.bank] || drain_busy[tenant] ||
                        (tenant_enable_q[tenant] && (active_bank_q[tenant] == dec_q.bank));
  assign matrix_refused = engine_enable_q || !idle_i;

  // Writes into the windows, the banks and the matrix take enables of their
  // own, without the guarantee sum that commit carries, like the statistics
  // clear. Each equals commit for its area.
  assign window_write = access_first && write_q && strobe_full_q && is_tenant && !window_refused;
  assign bank_write = access_first && write_q && strobe_full_q && is_bank && !bank_refused;
  assign matrix_write = access_first && write_q && strobe_full_q && is_matrix && !matrix_refused;

  always_comb begin
    access_error = 1'b0;
    if (dec_q.area == AreaNone) begin
      access_error = 1'b1;
    end else if (write_q) begin
      access_error = !strobe_full_q || dec_q.read_only ||
                     (is_matrix && matrix_refused) ||
                     (is_tenant && tenant_refused) || (is_bank && bank_refused);
    end
  end

  // Read mux

  logic [DataW-1:0] global_word;
  logic [DataW-1:0] tenant_word;
  logic [HashW-1:0] matrix_row;
  logic [DataW-1:0] stats_word;

  always_comb begin
    global_word = '0;
    unique case (global_offset)
      OffId: begin
        global_word[7:0] = 8'(T);
        global_word[15:8] = 8'(NB);
        global_word[16] = SmallBuild;
        global_word[31:24] = Version;
      end
      OffCtrl: global_word[0] = engine_enable_q;
      OffStatus: global_word[1:0] = {engine_enable_q, idle_i};
      OffErrStatus: global_word[NumErr-1:0] = err_status_q;
      OffIrqMask: global_word[NumErr-1:0] = irq_mask_q;
      OffErrTenant: global_word[TenantW-1:0] = err_tenant_q;
      OffUpdateWeight: global_word[WeightW-1:0] = update_weight_q;
      OffDrainBusy: global_word[T-1:0] = drain_busy;
      OffSharedInUse: global_word[QuotaW-1:0] = shared_in_use_i;
      OffCheckStatus: global_word = check_status_q;
      default: ;
    endcase
  end

  always_comb begin
    tenant_word = '0;
    unique case (tenant_reg)
      OffTenantCtrl: begin
        tenant_word[CtrlEnableBit] = tenant_enable_q[tenant];
        tenant_word[CtrlBankBit]   = active_bank_q[tenant];
      end
      OffWeight: tenant_word[WeightW-1:0] = weight_q[tenant];
      OffGuarantee: tenant_word[QuotaW-1:0] = guarantee_q[tenant];
      OffSharedMax: tenant_word[QuotaW-1:0] = shared_max_q[tenant];
      OffWindowLo: tenant_word[31:BucketShift] = window_base_q[tenant][31-BucketShift:0];
      OffWindowHi: tenant_word[AddrW-33:0] = window_base_q[tenant][WindowBaseW-1:32-BucketShift];
      OffWindowLog2: tenant_word[WindowLog2W-1:0] = window_log2_q[tenant];
      OffCharged: tenant_word[QuotaW-1:0] = guarantee_charged_i[tenant];
      OffTenantStatus: tenant_word[StatusDrainBit:0] = {drain_busy[tenant], bank_busy_i[tenant]};
      default: ;
    endcase
  end

  // An AND-OR over the rows rather than an index, so that row numbers past
  // the matrix read as zero. The rows are exclusive, and an OR can be built as
  // a tree where a chain of ifs keeps its priority order.
  always_comb begin
    matrix_row = '0;
    for (int unsigned r = 0; r < MatrixRows; r++) begin
      matrix_row |= (dec_q.row == RowW'(r)) ? matrix_q[r] : '0;
    end
  end

  always_comb begin
    unique case (dec_q.area)
      AreaGlobal: read_word = global_word;
      AreaMatrix: read_word = dec_q.addr[HalfBit] ? matrix_row[HashW-1:32] : matrix_row[31:0];
      AreaStats: read_word = stats_word;
      AreaTenant: read_word = tenant_word;
      AreaBank: read_word = bank_word[tenant][dec_q.bank];
      default: read_word = '0;
    endcase
  end

  // Global registers and matrix

  logic global_write;
  logic [NumErr-1:0] err_set;
  logic [NumErr-1:0] err_clear;
  logic [NumErr-1:0] err_status_d;
  logic [NumErr-1:0] irq_mask_d;
  tenant_t err_tenant_d;
  err_event_t drain_done;

  assign global_write = commit && is_global;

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
      irq_q <= 1'b0;
    end else begin
      err_status_q <= err_status_d;
      irq_mask_q <= irq_mask_d;
      err_tenant_q <= err_tenant_d;
      irq_q <= |(err_status_d & irq_mask_d);
      if (global_write && global_offset == OffCtrl) begin
        engine_enable_q <= wdata_q[0];
      end
      if (global_write && global_offset == OffUpdateWeight) begin
        update_weight_q <= wdata_q[WeightW-1:0];
      end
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
      .rd_tenant_i(dec_d.tenant),
      .rd_counter_i(counter),
      .rd_high_i(paddr_i[HalfBit]),
      .rd_access_i(stats_read),
      .rd_data_o(stats_word),
      .clear_valid_i(stats_clear),
      .clear_tenant_i(tenant)
  );

  // Epoch switches, never decided in the first access cycle of an APB access.
  // A switch starts its scan only when no enabling write waits or scans, but
  // it can be decided while a write waits, because that write takes effect only
  // after its own scan.

  logic flip_valid;
  tenant_idx_t flip_tenant;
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
    assign window_mask_base[t] = window_mask_q[t][AddrW-1:BucketShift];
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
      .start_hold_i(access_first || enable_pending_q || enable_wait_q),
      .decide_hold_i(access_first || enable_wait_q),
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
      .bank_cfg_i(bank_cfg),
      .region_log2_i(region_log2),
      .table_log2_i(table_log2),
      .family_overlap_i(family_overlap),
      .window_base_i(window_base_q),
      .window_log2_i(window_log2_q),
      .window_mask_i(window_mask_base),
      .active_bank_i(active_bank_q),
      .bank_busy_i(bank_busy_i),
      .flip_valid_o(flip_valid),
      .flip_tenant_o(flip_tenant),
      .drain_busy_o(drain_busy),
      .drain_bank_o(drain_bank),
      .drain_done_o(drain_done)
  );

  // Isolation scan, shared by enabling writes and switches in the order they
  // arrive. An enabling write starts it in its first access cycle, unless
  // another tenant's switch is scanning or waits for its decision. The write
  // then starts in the cycle after that decision, once the flip is visible in
  // the claims.

  logic [T-1:0][1:0] claimed;
  logic [T-1:0][1:0][1:0] counts;
  word_t [T-1:0][1:0][1:0] region_base;
  logic [T-1:0] window_held;

  for (genvar t = 0; t < T; t++) begin : gen_claim
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      assign claimed[t][b] = (tenant_enable_q[t] && (active_bank_q[t] == b)) ||
                             (drain_busy[t] && (drain_bank[t] == b));
      for (genvar f = 0; f < 2; f++) begin : gen_family
        assign counts[t][b][f] = (bank_cfg[t][b].family[f].slot_valid != '0);
        assign region_base[t][b][f] = bank_cfg[t][b].family[f].region_base;
      end
    end
    assign window_held[t] = tenant_enable_q[t] || cmd_in_flight_i[t];
  end

  logic enable_defer;
  logic enable_resume;
  logic enable_start;
  logic scan_start;
  tenant_idx_t scan_subject;
  logic [1:0] scan_counts;
  word_t [1:0] scan_base;
  logic [1:0][RegionLog2W-1:0] scan_log2;

  assign enable_request = access_first && write_q && is_tenant && strobe_full_q &&
                          (tenant_reg == OffTenantCtrl) && !tenant_enable_q[tenant] &&
                          new_enable && (new_bank == active_bank_q[tenant]);
  assign enable_defer = enable_request && epoch_checking && (tenant != flip_tenant);
  assign enable_resume = enable_pending_q && !epoch_checking;
  assign enable_start = (enable_request && !enable_defer) || enable_resume;
  assign scan_start = enable_start || epoch_scan_start;

  // A write that could change the shadow bank restarts a switch. This takes
  // in an enabling write of the switching tenant, which then starts at once.
  assign epoch_restart = access_first && write_q && (tenant == flip_tenant) &&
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
      scan_log2 = region_log2[tenant][check_bank];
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
      .region_log2_i(region_log2),
      .held_i(window_held),
      .window_base_i(window_base_q),
      .window_log2_i(window_log2_q),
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

  bank_fail_t  enable_bank_fail_q;
  check_fail_t enable_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_pending_q <= 1'b0;
      enable_wait_q <= 1'b0;
      enable_bank_fail_q <= '0;
    end else begin
      enable_pending_q <= enable_defer || (enable_pending_q && epoch_checking);
      enable_wait_q <= enable_start || (enable_wait_q && !scan_done);
      if (enable_request) begin
        enable_bank_fail_q <= bank_fail;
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

  // Live tenant registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tenant_enable_q <= '0;
      active_bank_q <= '0;
      weight_q <= {T{WeightW'(1)}};
      guarantee_q <= '0;
      shared_max_q <= '0;
      window_base_q <= '0;
      window_log2_q <= '0;
      window_mask_q <= '0;
    end else begin
      if (commit && is_tenant) begin
        unique case (tenant_reg)
          OffTenantCtrl: begin
            if (!enable_request) begin
              tenant_enable_q[tenant] <= wdata_q[CtrlEnableBit];
              active_bank_q[tenant]   <= wdata_q[CtrlBankBit];
            end
          end
          OffWeight: weight_q[tenant] <= wdata_q[WeightW-1:0];
          OffGuarantee: guarantee_q[tenant] <= wdata_q[QuotaW-1:0];
          OffSharedMax: shared_max_q[tenant] <= wdata_q[QuotaW-1:0];
          default: ;
        endcase
      end
      if (window_write) begin
        unique case (tenant_reg)
          OffWindowLo: window_base_q[tenant][31-BucketShift:0] <= wdata_q[31:BucketShift];
          OffWindowHi: begin
            window_base_q[tenant][WindowBaseW-1:32-BucketShift] <= wdata_q[AddrW-33:0];
          end
          OffWindowLog2: begin
            window_log2_q[tenant] <= wdata_q[WindowLog2W-1:0];
            window_mask_q[tenant] <= window_mask(wdata_q[WindowLog2W-1:0]);
          end
          default: ;
        endcase
      end
      if (enable_commit) begin
        tenant_enable_q[tenant] <= 1'b1;
      end
      if (flip_valid) begin
        active_bank_q[flip_tenant] <= !active_bank_q[flip_tenant];
      end
    end
  end

  // Configuration banks

  for (genvar t = 0; t < T; t++) begin : gen_tenant
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      logic write;

      assign write = bank_write && (tenant == tenant_idx_t'(t)) && (dec_q.bank == b);

      swl_regs_bank #(
          .Cfg(Cfg)
      ) u_bank (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_valid_i(write),
          .offset_i(dec_q.addr[BankShift-1:0]),
          .wr_data_i(wdata_q),
          .rd_data_o(bank_word[t][b]),
          .cfg_o(bank_cfg[t][b]),
          .region_log2_o(region_log2[t][b]),
          .table_log2_o(table_log2[t][b]),
          .family_overlap_o(family_overlap[t][b])
      );
    end
  end

  // Outputs

  assign engine_enable_o = engine_enable_q;
  assign matrix_o = matrix_q;
  assign bank_cfg_o = bank_cfg;
  assign update_weight_o = update_weight_q;
  assign irq_o = irq_q;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      tenant_cfg_o[t].enable = tenant_enable_q[t];
      tenant_cfg_o[t].active_bank = active_bank_q[t];
      tenant_cfg_o[t].weight = weight_q[t];
      tenant_cfg_o[t].guarantee = guarantee_q[t];
      tenant_cfg_o[t].shared_max = shared_max_q[t];
      tenant_cfg_o[t].window_base = {window_base_q[t], BucketShift'(0)};
      tenant_cfg_o[t].window_mask = window_mask_q[t];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // PPROT carries nothing this block uses
  logic pprot_unused;
  assign pprot_unused = ^pprot_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // APB protocol, as the requester must drive it
  `SWL_ASSERT(EnableNeedsSelect, penable_i |-> psel_i)
  `SWL_ASSERT(SetupThenAccess, setup |=> psel_i && penable_i)
  `SWL_ASSERT(RequestStable, psel_i && !pready_o |=> $stable(paddr_i) && $stable(pwrite_i)
                             && $stable(pwdata_i) && $stable(pstrb_i))

  // One wait state on every access
  `SWL_ASSERT(ReadyOnlyInAccess, pready_o |-> psel_i && penable_i)
  `SWL_ASSERT(SlverrOnlyWithReady, pslverr_o |-> pready_o)
  `SWL_ASSERT(FirstAccessWaits, setup |=> !pready_o)
  `SWL_ASSERT(SetupCaptured, setup |-> capture)
  `SWL_ASSERT(SecondAccessReady, access_first && !enable_request |=> pready_o)
  `SWL_ASSERT(EnableAnsweredAfterScan, enable_request && !enable_defer |-> ##(T+2) pready_o)
  `SWL_ASSERT(ResumedAnsweredAfterScan, enable_resume |-> ##(T+2) pready_o)
  `SWL_ASSERT(EnableWaitsQuietly,
              enable_pending_q || enable_wait_q |-> !pready_o && !capture && !access_first)
  `SWL_ASSERT(EnableHeldByRequester,
              enable_pending_q || enable_wait_q |-> psel_i && penable_i && pwrite_i)
  `SWL_ASSERT(EnableScanOwned, enable_wait_q |-> scan_busy || scan_done)
  `SWL_ASSERT(PendingOrScanning, !(enable_pending_q && enable_wait_q))
  `SWL_ASSERT(PendingBehindSwitch, enable_pending_q |-> !scan_start || enable_resume)
  `SWL_ASSERT(EnableLandsAfterScan, enable_request |=> !tenant_enable_q[$past(tenant)])
  `SWL_ASSERT(ReadDataOnlyWithReady, !pready_o |-> prdata_o == '0)
  `SWL_ASSERT_KNOWN(ReadyKnown, pready_o)
  `SWL_ASSERT_KNOWN(ResponseKnown, pready_o ? {pslverr_o, prdata_o} : '0)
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

    `SWL_ASSERT(EnabledKeepsBank, tenant_enable_q[t] && !flipped |=> $stable(active_bank_q[t]))
`endif
    `SWL_ASSERT(DrainingKeepsBanks, drain_busy[t] |=> $stable(bank_cfg[t]))
    `SWL_ASSERT(EnabledKeepsWindow,
                tenant_enable_q[t] |=> $stable(window_base_q[t]) && $stable(window_log2_q[t]))
    `SWL_ASSERT(CommandKeepsWindow,
                cmd_in_flight_i[t] |=> $stable(window_base_q[t]) && $stable(window_log2_q[t]))
    for (genvar b = 0; b < 2; b++) begin : gen_bank_check
      `SWL_ASSERT(EnabledKeepsActiveBank,
                  tenant_enable_q[t] && (active_bank_q[t] == b) |=> $stable(bank_cfg[t][b]))
    end
    `SWL_ASSERT(WindowMaskDerived, window_mask_q[t] == window_mask(window_log2_q[t]))
  end
  `SWL_ASSERT(NoFlipUnderApb, flip_valid |-> !access_first && !enable_wait_q)
  `SWL_ASSERT(NoDecisionInFirstAccess, access_first && !enable_request |=> !epoch_rsp_valid_o)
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

  `SWL_ASSERT(EnableWaitBounded, enable_pending_q || enable_wait_q |-> enable_cycle_q <= 2 * T + 5)
  `SWL_ASSERT(EnableAnsweredInTime, pready_o && $past(enable_wait_q)
                                    |-> enable_cycle_q inside {[T + 3 : 2 * T + 6]})
`endif
  `SWL_ASSERT(OneRefusalRecorded, !(enable_decide && epoch_check_valid))
  `SWL_ASSERT(CheckStatusOnRefusal, !$stable(check_status_q) |-> $past(check_refusal))
`ifndef SYNTHESIS
  logic is_window;

  assign is_window = tenant_reg inside {OffWindowLo, OffWindowHi, OffWindowLog2};
`endif
  `SWL_ASSERT(ClearIsCommitted, stats_clear |-> commit)
  `SWL_ASSERT(WindowWriteIsCommitted, window_write && is_window |-> commit)
  `SWL_ASSERT(BankWriteIsCommitted, bank_write == (commit && is_bank))
  `SWL_ASSERT(MatrixWriteIsCommitted, matrix_write == (commit && is_matrix))
  `SWL_ASSERT(IrqFollowsStatus, irq_q == |(err_status_q & irq_mask_q))

endmodule
