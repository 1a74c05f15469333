// APB access of the register file: decode in the setup cycle, the write
// refusals, and the answer from flops. Every access but one takes one wait
// state: the address is decoded in the setup cycle, a write is checked and
// commits in the first access cycle, and the answer leaves in the second. An
// enabling TENANT_CTRL write is answered when the sequencer decides it.
module swl_regs_access
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1,
    localparam int unsigned DataW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [ApbAddrW-1:0] paddr_i,
    input logic [DataW-1:0] pwdata_i,
    input logic [3:0] pstrb_i,
    output logic [DataW-1:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,

    // Decode of the setup cycle, for the statistics read
    output logic capture_o,
    output reg_decode_t setup_dec_o,
    output logic [2:0] setup_counter_o,

    // Captured access
    output reg_decode_t dec_o,
    output logic write_o,
    output logic strobe_full_o,
    output logic [DataW-1:0] wdata_o,
    output logic access_first_o,

    // Writes that land
    output logic commit_o,
    output logic global_write_o,
    output logic tenant_write_o,
    output logic guarantee_write_o,
    output logic window_write_o,
    output logic bank_write_o,
    output logic matrix_write_o,

    // State the refusals look at
    input logic engine_enable_i,
    input logic idle_i,
    input quota_t [T-1:0] guarantee_i,
    input quota_t [T-1:0] guarantee_charged_i,
    input quota_t shared_in_use_i,
    input logic [T-1:0] tenant_enable_i,
    input logic [T-1:0] active_bank_i,
    input logic [T-1:0][1:0] bank_busy_i,
    input logic [T-1:0] cmd_in_flight_i,
    input logic [T-1:0] drain_busy_i,

    // Enabling writes, held and answered by the sequencer
    input logic enable_hold_i,
    input logic enable_request_i,
    input logic enable_decide_i,
    input logic enable_refused_i,

    input logic [DataW-1:0] read_word_i
);

  `include "swl_assert.svh"

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned RowW = $clog2(MatrixRows);
  localparam int unsigned SumW = QuotaW + $clog2(T + 2);

  // Address layout
  localparam int unsigned RowShift = 3;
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

  typedef logic [TenantShift-1:0] tenant_offset_t;
  typedef logic [FamilyShift-1:0] fam_offset_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [StatsShift-1:0] stats_offset_t;

  localparam tenant_offset_t OffTenantCtrl = tenant_offset_t'(TenantCtrlOffset);
  localparam tenant_offset_t OffGuarantee = tenant_offset_t'(TenantGuaranteeOffset);
  localparam tenant_offset_t OffWindowLo = tenant_offset_t'(TenantWindowLoOffset);
  localparam tenant_offset_t OffWindowHi = tenant_offset_t'(TenantWindowHiOffset);
  localparam tenant_offset_t OffWindowLog2 = tenant_offset_t'(TenantWindowLog2Offset);
  localparam stats_offset_t OffStatClear = stats_offset_t'(StatClearOffset);

  // TENANT_CTRL bits
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlBankBit = 1;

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
  reg_decode_t dec_d;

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
        dec_d.tenant = tenant_t'(tenant_offset[TenantShift+:TenantIdxW]);
        dec_d.read_only = (32'(tenant_offset[TenantShift-1:0]) inside {TenantChargedOffset,
                                                                      TenantStatusOffset});
      end else if (paddr_i >= RegBankBase && 32'(bank_offset) < BankAreaBytes &&
                   bank_reg_mapped) begin
        dec_d.area   = AreaBank;
        dec_d.tenant = tenant_t'(bank_offset[BankTenantShift+:TenantIdxW]);
        dec_d.bank   = bank_offset[BankShift];
      end else if (paddr_i >= RegStatsBase && 32'(stats_offset) < StatsAreaBytes &&
                   (is_counter || in_stats == OffStatClear)) begin
        dec_d.area = AreaStats;
        dec_d.tenant = tenant_t'(stats_offset[StatsShift+:TenantIdxW]);
        dec_d.read_only = is_counter;
      end
    end
  end

  reg_decode_t dec_q;
  logic write_q;
  logic strobe_full_q;
  logic [DataW-1:0] wdata_q;
  logic [T-1:0] tenant_select_q;

  // The request is captured in its setup cycle, or in the first cycle after
  // reset when its setup cycle fell into reset, so such an access still ends
  // normally, one cycle later.
  logic capture;
  logic decoded_q;
  logic access_first;
  logic pready_q;

  assign capture = psel_i && !decoded_q && !pready_q && !enable_hold_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_q <= '0;
      write_q <= 1'b0;
      strobe_full_q <= 1'b0;
      wdata_q <= '0;
      tenant_select_q <= '0;
      decoded_q <= 1'b0;
    end else begin
      if (capture) begin
        dec_q <= dec_d;
        write_q <= pwrite_i;
        strobe_full_q <= (pstrb_i == 4'b1111);
        wdata_q <= pwdata_i;
        for (int unsigned t = 0; t < T; t++) begin
          tenant_select_q[t] <= (dec_d.tenant == tenant_t'(t));
        end
      end
      decoded_q <= capture || (decoded_q && !access_first);
    end
  end

  // Access selects

  tenant_offset_t tenant_reg;
  tenant_idx_t tenant;
  logic is_global;
  logic is_matrix;
  logic is_tenant;
  logic is_bank;

  assign tenant_reg = dec_q.addr[TenantShift-1:0];
  assign tenant = tenant_idx_t'(dec_q.tenant);
  assign is_global = (dec_q.area == AreaGlobal);
  assign is_matrix = (dec_q.area == AreaMatrix);
  assign is_tenant = (dec_q.area == AreaTenant);
  assign is_bank = (dec_q.area == AreaBank);

  // Guarantee raise: the sum of max(guarantee, charged) with the new value.
  // The tenant comes from a one-hot select registered with the decode, so the
  // sum starts from flops and not from a decoder of the tenant field, which
  // fans out over the whole register file.

  quota_t new_quota;
  quota_t [T-1:0] granted;
  quota_t [T-1:0] held;
  logic [SumW-1:0] quota_sum;
  logic [T-1:0] raise;
  logic guarantee_raise;

  assign new_quota = wdata_q[QuotaW-1:0];

  always_comb begin
    quota_sum = SumW'(shared_in_use_i);
    for (int unsigned t = 0; t < T; t++) begin
      raise[t] = tenant_select_q[t] && (new_quota > guarantee_i[t]);
      granted[t] = tenant_select_q[t] ? new_quota : guarantee_i[t];
      held[t] = (granted[t] > guarantee_charged_i[t]) ? granted[t] : guarantee_charged_i[t];
      quota_sum += SumW'(held[t]);
    end
  end

  assign guarantee_raise = |raise;

  // Write refusals

  logic new_enable;
  logic new_bank;
  logic ctrl_refused;
  logic window_refused;
  logic guarantee_refused;
  logic other_refused;
  logic tenant_refused;
  logic bank_refused;
  logic matrix_refused;
  logic access_error;

  assign new_enable = wdata_q[CtrlEnableBit];
  assign new_bank = wdata_q[CtrlBankBit];
  assign ctrl_refused = (new_bank != active_bank_i[tenant]) &&
                        (tenant_enable_i[tenant] || new_enable);
  assign window_refused = tenant_enable_i[tenant] || (|bank_busy_i[tenant]) ||
                          cmd_in_flight_i[tenant];

  assign guarantee_refused = guarantee_raise && (32'(quota_sum) > Cfg.num_ctx);

  // The refusals of every tenant register but GUARANTEE
  always_comb begin
    unique case (tenant_reg)
      OffTenantCtrl: other_refused = ctrl_refused;
      OffWindowLo, OffWindowHi, OffWindowLog2: other_refused = window_refused;
      default: other_refused = 1'b0;
    endcase
  end

  assign tenant_refused = other_refused || ((tenant_reg == OffGuarantee) && guarantee_refused);

  assign bank_refused = bank_busy_i[tenant][dec_q.bank] || drain_busy_i[tenant] ||
                        (tenant_enable_i[tenant] && (active_bank_i[tenant] == dec_q.bank));
  assign matrix_refused = engine_enable_i || !idle_i;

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

  // A write lands in the cycle in which it was checked, so nothing can change
  // between the two. Each area takes a write enable of its own, and only the
  // GUARANTEE write carries the guarantee sum. Each equals commit for its
  // area and registers.
  logic write_full;

  assign access_first = psel_i && penable_i && decoded_q;
  assign write_full = access_first && write_q && strobe_full_q;
  assign commit_o = access_first && write_q && !access_error;
  assign global_write_o = write_full && is_global && !dec_q.read_only;
  assign tenant_write_o = write_full && is_tenant && !dec_q.read_only && !other_refused;
  assign guarantee_write_o = write_full && is_tenant && (tenant_reg == OffGuarantee) &&
                             !guarantee_refused;
  assign window_write_o = write_full && is_tenant && !window_refused;
  assign bank_write_o = write_full && is_bank && !bank_refused;
  assign matrix_write_o = write_full && is_matrix && !matrix_refused;

  // Handshake: an enabling write is answered in its decision cycle instead

  logic answer;
  logic pslverr_q;
  logic [DataW-1:0] prdata_q;

  assign answer = (access_first && !enable_request_i) || enable_decide_i;

  // The answer flops have no asynchronous clear, because the APB requester
  // need not be reset with the block and may sample the port at any edge. The
  // internal reset clears them at their D pins instead. A reset that falls
  // inside the setup window of an edge can leave them to resolve late, with
  // the rest of the cycle to settle before the requester samples.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q <= answer;
      pslverr_q <= (access_first && !enable_request_i && access_error) ||
                   (enable_decide_i && enable_refused_i);
      prdata_q <= (access_first && !write_q && (dec_q.area != AreaNone)) ? read_word_i : '0;
    end
  end

  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = prdata_q;

  assign capture_o = capture;
  assign setup_dec_o = dec_d;
  assign setup_counter_o = counter;
  assign dec_o = dec_q;
  assign write_o = write_q;
  assign strobe_full_o = strobe_full_q;
  assign wdata_o = wdata_q;
  assign access_first_o = access_first;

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
  `SWL_ASSERT(SecondAccessReady, access_first && !enable_request_i |=> pready_o)
  `SWL_ASSERT(ReadDataOnlyWithReady, !pready_o |-> prdata_o == '0)
  `SWL_ASSERT(DecodedTenantInRange, dec_q.tenant == tenant_t'(tenant))
  `SWL_ASSERT(TenantSelectMatches, decoded_q |-> tenant_select_q == (T'(1) << tenant))

  // The enables without the guarantee sum agree with the full check
  `SWL_ASSERT(GlobalWriteIsCommitted, global_write_o == (commit_o && is_global))
  `SWL_ASSERT(TenantWriteIsCommitted, tenant_write_o && (tenant_reg != OffGuarantee) |-> commit_o)
  `SWL_ASSERT(GuaranteeWriteIsCommitted,
              guarantee_write_o == (commit_o && is_tenant && (tenant_reg == OffGuarantee)))
  `SWL_ASSERT_KNOWN(ReadyKnown, pready_o)
  `SWL_ASSERT_KNOWN(ResponseKnown, pready_o ? {pslverr_o, prdata_o} : '0)

  // Idle answer from the first edge in reset, checked in reset too
  `SWL_ASSERT(ResetIdlesAnswer, !rst_ni |=> !pready_o && !pslverr_o && (prdata_o == '0), clk_i,
              1'b1)

endmodule
