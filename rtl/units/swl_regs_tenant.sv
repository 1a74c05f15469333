// Live tenant registers and both configuration banks of every tenant, with
// the configuration checks of the addressed tenant's active bank.
module swl_regs_tenant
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

    // Captured access, of which the writes read area, tenant, bank and offset
    /* verilator lint_off UNUSEDSIGNAL */
    input reg_decode_t dec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [DataW-1:0] wdata_i,
    input logic tenant_write_i,
    input logic guarantee_write_i,
    input logic window_write_i,
    input logic bank_write_i,
    input logic enable_request_i,

    // Enabling writes and epoch switches
    input logic enable_commit_i,
    input logic flip_valid_i,
    input logic [TenantIdxW-1:0] flip_tenant_i,

    // Live registers
    output logic [T-1:0] tenant_enable_o,
    output logic [T-1:0] active_bank_o,
    output weight_t [T-1:0] weight_o,
    output quota_t [T-1:0] guarantee_o,
    output quota_t [T-1:0] shared_max_o,
    output logic [T-1:0][WindowBaseW-1:0] window_base_o,
    output logic [T-1:0][WindowLog2W-1:0] window_log2_o,
    output addr_t [T-1:0] window_mask_o,

    // Banks
    output bank_cfg_t [T-1:0][1:0] bank_cfg_o,
    output logic [T-1:0][1:0][1:0][RegionLog2W-1:0] region_log2_o,
    output logic [T-1:0][1:0][1:0][TableLog2W-1:0] table_log2_o,
    output logic [T-1:0][1:0][DataW-1:0] bank_word_o,
    output logic [T-1:0][1:0] family_overlap_o,

    // Checks of the addressed tenant's active bank
    output bank_fail_t bank_fail_o
);

  `include "swl_assert.svh"

  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned TenantShift = $clog2(TenantStride);
  localparam int unsigned BankShift = $clog2(BankStride);

  typedef logic [TenantShift-1:0] tenant_offset_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  localparam tenant_offset_t OffTenantCtrl = tenant_offset_t'(TenantCtrlOffset);
  localparam tenant_offset_t OffWeight = tenant_offset_t'(TenantWeightOffset);
  localparam tenant_offset_t OffSharedMax = tenant_offset_t'(TenantSharedMaxOffset);
  localparam tenant_offset_t OffWindowLo = tenant_offset_t'(TenantWindowLoOffset);
  localparam tenant_offset_t OffWindowHi = tenant_offset_t'(TenantWindowHiOffset);
  localparam tenant_offset_t OffWindowLog2 = tenant_offset_t'(TenantWindowLog2Offset);

  // TENANT_CTRL bits
  localparam int unsigned CtrlEnableBit = 0;
  localparam int unsigned CtrlBankBit = 1;

  function automatic addr_t window_mask(logic [WindowLog2W-1:0] log2);
    addr_t mask;
    for (int unsigned i = 0; i < AddrW; i++) begin
      mask[i] = (i < 32'(log2));
    end
    return mask;
  endfunction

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
  logic [T-1:0][1:0] family_overlap;

  tenant_offset_t tenant_reg;
  tenant_idx_t tenant;

  assign tenant_reg = dec_i.addr[TenantShift-1:0];
  assign tenant = tenant_idx_t'(dec_i.tenant);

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
      if (tenant_write_i) begin
        unique case (tenant_reg)
          OffTenantCtrl: begin
            if (!enable_request_i) begin
              tenant_enable_q[tenant] <= wdata_i[CtrlEnableBit];
              active_bank_q[tenant]   <= wdata_i[CtrlBankBit];
            end
          end
          OffWeight: weight_q[tenant] <= wdata_i[WeightW-1:0];
          OffSharedMax: shared_max_q[tenant] <= wdata_i[QuotaW-1:0];
          default: ;
        endcase
      end
      if (guarantee_write_i) begin
        guarantee_q[tenant] <= wdata_i[QuotaW-1:0];
      end
      if (window_write_i) begin
        unique case (tenant_reg)
          OffWindowLo: window_base_q[tenant][31-BucketShift:0] <= wdata_i[31:BucketShift];
          OffWindowHi: begin
            window_base_q[tenant][WindowBaseW-1:32-BucketShift] <= wdata_i[AddrW-33:0];
          end
          OffWindowLog2: begin
            window_log2_q[tenant] <= wdata_i[WindowLog2W-1:0];
            window_mask_q[tenant] <= window_mask(wdata_i[WindowLog2W-1:0]);
          end
          default: ;
        endcase
      end
      if (enable_commit_i) begin
        tenant_enable_q[tenant] <= 1'b1;
      end
      if (flip_valid_i) begin
        active_bank_q[flip_tenant_i] <= !active_bank_q[flip_tenant_i];
      end
    end
  end

  // Configuration banks

  for (genvar t = 0; t < T; t++) begin : gen_tenant
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      logic write;

      assign write = bank_write_i && (tenant == tenant_idx_t'(t)) && (dec_i.bank == b);

      swl_regs_bank #(
          .Cfg(Cfg)
      ) u_bank (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .wr_valid_i(write),
          .offset_i(dec_i.addr[BankShift-1:0]),
          .wr_data_i(wdata_i),
          .rd_data_o(bank_word_o[t][b]),
          .cfg_o(bank_cfg[t][b]),
          .region_log2_o(region_log2[t][b]),
          .table_log2_o(table_log2[t][b]),
          .family_overlap_o(family_overlap[t][b])
      );
    end
  end

  // Configuration checks on the active bank of the addressed tenant

  logic check_bank;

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
      .fail_o(bank_fail_o)
  );

  assign tenant_enable_o = tenant_enable_q;
  assign active_bank_o = active_bank_q;
  assign weight_o = weight_q;
  assign guarantee_o = guarantee_q;
  assign shared_max_o = shared_max_q;
  assign window_base_o = window_base_q;
  assign window_log2_o = window_log2_q;
  assign window_mask_o = window_mask_q;
  assign bank_cfg_o = bank_cfg;
  assign region_log2_o = region_log2;
  assign table_log2_o = table_log2;
  assign family_overlap_o = family_overlap;

  for (genvar t = 0; t < T; t++) begin : gen_tenant_check
    `SWL_ASSERT(WindowMaskDerived, window_mask_q[t] == window_mask(window_log2_q[t]))
  end

endmodule
