// Read mux of the register file, from the captured access.
module swl_regs_read
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned DataW = 32,
    localparam int unsigned WindowBaseW = AddrW - $clog2(BucketBytes),
    localparam int unsigned WindowLog2W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    input reg_decode_t dec_i,

    // Global registers and matrix
    input logic engine_enable_i,
    input logic idle_i,
    input logic [NumErr-1:0] err_status_i,
    input logic [NumErr-1:0] irq_mask_i,
    input tenant_t err_tenant_i,
    input weight_t update_weight_i,
    input logic [T-1:0] drain_busy_i,
    input quota_t shared_in_use_i,
    input logic [DataW-1:0] check_status_i,
    input matrix_t matrix_i,

    // Tenant registers and banks
    input logic [T-1:0] tenant_enable_i,
    input logic [T-1:0] active_bank_i,
    input weight_t [T-1:0] weight_i,
    input quota_t [T-1:0] guarantee_i,
    input quota_t [T-1:0] shared_max_i,
    input logic [T-1:0][WindowBaseW-1:0] window_base_i,
    input logic [T-1:0][WindowLog2W-1:0] window_log2_i,
    input quota_t [T-1:0] guarantee_charged_i,
    input logic [T-1:0][1:0] bank_busy_i,
    input logic [T-1:0][1:0][DataW-1:0] bank_word_i,

    input logic [DataW-1:0] stats_word_i,

    output logic [DataW-1:0] read_word_o
);

  `include "swl_assert.svh"

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned RowW = $clog2(MatrixRows);
  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned GlobalShift = 6;
  localparam int unsigned HalfBit = 2;
  localparam int unsigned TenantShift = $clog2(TenantStride);
  // Release 1.0, major number in the upper nibble
  localparam logic [7:0] Version = 8'h10;
  localparam bit SmallBuild = (Cfg == CfgSmall);

  typedef logic [GlobalShift-1:0] global_offset_t;
  typedef logic [TenantShift-1:0] tenant_offset_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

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

  // TENANT_CTRL and TENANT_STATUS bits
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlBankBit = 1;
  localparam int unsigned StatusDrainBit = 2;

  // The access stage's decode register, all but the read-only flag
  /* verilator lint_off UNUSEDSIGNAL */
  reg_decode_t dec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  global_offset_t global_offset;
  tenant_offset_t tenant_reg;
  tenant_idx_t tenant;

  assign dec_q = dec_i;
  assign global_offset = dec_q.addr[GlobalShift-1:0];
  assign tenant_reg = dec_q.addr[TenantShift-1:0];
  assign tenant = tenant_idx_t'(dec_q.tenant);

  logic [DataW-1:0] global_word;
  logic [DataW-1:0] tenant_word;
  logic [HashW-1:0] matrix_row;
  logic [DataW-1:0] read_word;

  always_comb begin
    global_word = '0;
    unique case (global_offset)
      OffId: begin
        global_word[7:0] = 8'(T);
        global_word[15:8] = 8'(NB);
        global_word[16] = SmallBuild;
        global_word[31:24] = Version;
      end
      OffCtrl: global_word[0] = engine_enable_i;
      OffStatus: global_word[1:0] = {engine_enable_i, idle_i};
      OffErrStatus: global_word[NumErr-1:0] = err_status_i;
      OffIrqMask: global_word[NumErr-1:0] = irq_mask_i;
      OffErrTenant: global_word[TenantW-1:0] = err_tenant_i;
      OffUpdateWeight: global_word[WeightW-1:0] = update_weight_i;
      OffDrainBusy: global_word[T-1:0] = drain_busy_i;
      OffSharedInUse: global_word[QuotaW-1:0] = shared_in_use_i;
      OffCheckStatus: global_word = check_status_i;
      default: ;
    endcase
  end

  always_comb begin
    tenant_word = '0;
    unique case (tenant_reg)
      OffTenantCtrl: begin
        tenant_word[CtrlEnableBit] = tenant_enable_i[tenant];
        tenant_word[CtrlBankBit]   = active_bank_i[tenant];
      end
      OffWeight: tenant_word[WeightW-1:0] = weight_i[tenant];
      OffGuarantee: tenant_word[QuotaW-1:0] = guarantee_i[tenant];
      OffSharedMax: tenant_word[QuotaW-1:0] = shared_max_i[tenant];
      OffWindowLo: tenant_word[31:BucketShift] = window_base_i[tenant][31-BucketShift:0];
      OffWindowHi: tenant_word[AddrW-33:0] = window_base_i[tenant][WindowBaseW-1:32-BucketShift];
      OffWindowLog2: tenant_word[WindowLog2W-1:0] = window_log2_i[tenant];
      OffCharged: tenant_word[QuotaW-1:0] = guarantee_charged_i[tenant];
      OffTenantStatus: tenant_word[StatusDrainBit:0] = {drain_busy_i[tenant], bank_busy_i[tenant]};
      default: ;
    endcase
  end

  // An AND-OR over the rows rather than an index, so that row numbers past
  // the matrix read as zero. The rows are exclusive, and an OR can be built as
  // a tree where a chain of ifs keeps its priority order.
  always_comb begin
    matrix_row = '0;
    for (int unsigned r = 0; r < MatrixRows; r++) begin
      matrix_row |= (dec_q.row == RowW'(r)) ? matrix_i[r] : '0;
    end
  end

  always_comb begin
    unique case (dec_q.area)
      AreaGlobal: read_word = global_word;
      AreaMatrix: read_word = dec_q.addr[HalfBit] ? matrix_row[HashW-1:32] : matrix_row[31:0];
      AreaStats: read_word = stats_word_i;
      AreaTenant: read_word = tenant_word;
      AreaBank: read_word = bank_word_i[tenant][dec_q.bank];
      default: read_word = '0;
    endcase
  end

  assign read_word_o = read_word;

  `SWL_ASSERT(UnmappedReadsZero, (dec_q.area == AreaNone) |-> (read_word == '0))

endmodule
