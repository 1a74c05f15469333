// APB register file of the flow table. It holds the global and tenant
// configuration, the four hash matrices, error status and interrupt, and the
// statistics counters in swl_flow_regs_stats. Every access takes one wait
// state: we decode the address in the setup cycle, check and commit a write
// or pick the read word in the first access cycle, and answer from flops in
// the second. No access is answered before the block is ready.
module swl_flow_regs
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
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
    output flow_tenant_cfg_t [T-1:0] tenant_cfg_o,
    output weight_t lookup_weight_o,
    output weight_t cmd_weight_o,
    output matrices_t matrices_o,
    output logic sweep_enable_o,
    output interval_t sweep_interval_o,
    output logic matrix_write_o,
    input quota_t [T-1:0] in_use_i,
    input logic [QuotaW:0] shared_in_use_i,
    input entry_count_t [T-1:0] entries_i,
    input logic table_empty_i,
    input logic cmd_idle_i,
    input credit_count_t [T-1:0] credits_i,
    input logic [T-1:0] credit_stall_i,
    input flow_stat_t stat_i,
    input logic [FlowErrCauses-1:0] err_event_i,
    input tenant_t [FlowErrCauses-1:0] err_tenant_i,
    output logic irq_o
);

  `include "swl_assert.svh"

  localparam int unsigned D = Cfg.way_depth;
  localparam int unsigned B = Cfg.result_entries;
  localparam int unsigned IdxW = $clog2(D);
  localparam int unsigned DataW = 32;
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned RowW = $clog2(HashInW);
  localparam int unsigned TenantCounters = 8;
  localparam int unsigned GlobalCounters = 2 + DepthBins;
  localparam int unsigned Counters = T * TenantCounters + GlobalCounters;
  localparam int unsigned CounterIdxW = $clog2(Counters);
  localparam int unsigned QuotaSumW = QuotaW + $clog2(T + 1);
  localparam int unsigned TotalW = 16;
  localparam int unsigned GroupSize = 4;
  localparam int unsigned Groups = (T + GroupSize - 1) / GroupSize;

  // Global register offsets
  localparam logic [7:0] OffId = 8'h00;
  localparam logic [7:0] OffCtrl = 8'h04;
  localparam logic [7:0] OffStatus = 8'h08;
  localparam logic [7:0] OffErrStatus = 8'h0C;
  localparam logic [7:0] OffIrqMask = 8'h10;
  localparam logic [7:0] OffErrTenant = 8'h14;
  localparam logic [7:0] OffSweepInterval = 8'h18;
  localparam logic [7:0] OffWeights = 8'h1C;
  localparam logic [7:0] OffSharedInUse = 8'h20;
  localparam logic [7:0] OffEntries = 8'h24;
  localparam logic [7:0] OffCounters = 8'h40;
  localparam logic [7:0] OffGlobalStatClear = 8'hC0;

  // Tenant register offsets, at 0x0400 + 0x20 t
  localparam logic [15:0] TenantBase = 16'h0400;
  localparam logic [4:0] OffTenantCtrl = 5'h00;
  localparam logic [4:0] OffEntryLimit = 5'h04;
  localparam logic [4:0] OffAgeLimit = 5'h08;
  localparam logic [4:0] OffQuota = 5'h0C;
  localparam logic [4:0] OffTenantEntries = 5'h10;
  localparam logic [4:0] OffCredits = 5'h14;

  // Matrix rows at 0x1000 + 0x800 w + 4 i, statistics at 0x8000 + 0x80 t
  localparam logic [15:0] MatrixBase = 16'h1000;
  localparam logic [15:0] MatrixEnd = 16'h3000;
  localparam logic [15:0] StatsBase = 16'h8000;
  localparam logic [6:0] OffStatClear = 7'h40;

  // Reset values
  localparam interval_t SweepIntervalReset = 16'd64;
  localparam weight_t LookupWeightReset = 8'd15;
  localparam weight_t CmdWeightReset = 8'd1;
  localparam limit_t EntryLimitReset = limit_t'(Ways * D);
  localparam quota_t GuaranteedReset = quota_t'(B / T);
  localparam quota_t SharedReset = quota_t'(B);

  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [IdxW-1:0] row_t;

  typedef enum logic [2:0] {
    AreaNone,
    AreaGlobal,
    AreaCounter,
    AreaTenant,
    AreaMatrix,
    AreaStatClear
  } area_e;

  typedef struct packed {
    area_e area;
    logic read_only;
    logic [7:0] offset;
    tenant_idx_t tenant;
    way_t way;
    logic [RowW-1:0] row;
  } decode_t;

  // Setup cycle: decode

  logic [15:0] matrix_offset;
  logic [15:0] counter_offset;
  logic [3:0] tenant_field;
  logic [3:0] stats_tenant_field;
  logic [6:0] stats_offset;
  decode_t dec_d;
  logic [CounterIdxW-1:0] counter_d;
  logic high_d;

  assign matrix_offset = paddr_i - MatrixBase;
  assign counter_offset = paddr_i - 16'(OffCounters);
  assign tenant_field = paddr_i[8:5];
  assign stats_tenant_field = paddr_i[10:7];
  assign stats_offset = paddr_i[6:0];

  always_comb begin
    dec_d = '0;
    counter_d = '0;
    high_d = paddr_i[2];
    dec_d.offset = paddr_i[7:0];
    dec_d.way = matrix_offset[12:11];
    dec_d.row = matrix_offset[10:2];
    if (paddr_i[1:0] == 2'b00) begin
      if (paddr_i[15:8] == '0) begin
        if (paddr_i[7:0] <= OffEntries) begin
          dec_d.area = AreaGlobal;
          dec_d.read_only = (paddr_i[7:0] inside {OffId, OffStatus, OffErrTenant, OffSharedInUse,
                                                  OffEntries});
        end else if (paddr_i[7:0] >= OffCounters && 32'(counter_offset) < GlobalCounters * 8) begin
          dec_d.area = AreaCounter;
          dec_d.read_only = 1'b1;
          counter_d = CounterIdxW'(T * TenantCounters) + CounterIdxW'(counter_offset[6:3]);
        end else if (paddr_i[7:0] == OffGlobalStatClear) begin
          dec_d.area = AreaGlobal;
        end
      end else if (paddr_i[15:9] == TenantBase[15:9]) begin
        if (32'(tenant_field) < T && paddr_i[4:0] <= OffCredits) begin
          dec_d.area = AreaTenant;
          dec_d.tenant = tenant_idx_t'(tenant_field);
          dec_d.offset = 8'(paddr_i[4:0]);
          dec_d.read_only = (paddr_i[4:0] inside {OffTenantEntries, OffCredits});
        end
      end else if (paddr_i >= MatrixBase && paddr_i < MatrixEnd) begin
        if (32'(matrix_offset[10:2]) < HashInW) begin
          dec_d.area = AreaMatrix;
        end
      end else if (paddr_i[15:11] == StatsBase[15:11]) begin
        if (32'(stats_tenant_field) < T) begin
          dec_d.tenant = tenant_idx_t'(stats_tenant_field);
          if (stats_offset < OffStatClear) begin
            dec_d.area = AreaCounter;
            dec_d.read_only = 1'b1;
            counter_d = CounterIdxW'(32'(stats_tenant_field) * TenantCounters) +
                CounterIdxW'(stats_offset[5:3]);
          end else if (stats_offset == OffStatClear) begin
            dec_d.area = AreaStatClear;
          end
        end
      end
    end
  end

  // The request is captured in its setup cycle, or in the first access cycle
  // when the setup cycle fell into reset, so such an access still ends.
  decode_t dec_q;
  logic write_q;
  logic strobe_full_q;
  logic [DataW-1:0] wdata_q;
  logic decoded_q;
  logic pready_q;
  logic capture;
  logic access_first;

  assign capture = psel_i && !decoded_q && !pready_q;
  assign access_first = psel_i && penable_i && decoded_q && ready_i;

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

  // Register state

  logic sweep_enable_q;
  logic [FlowErrCauses-1:0] err_status_q;
  logic [FlowErrCauses-1:0] irq_mask_q;
  tenant_t err_tenant_q;
  interval_t sweep_interval_q;
  weight_t lookup_weight_q;
  weight_t cmd_weight_q;
  logic irq_q;

  logic [T-1:0] tenant_enable_q;
  limit_t [T-1:0] entry_limit_q;
  age_t [T-1:0] age_limit_q;
  quota_t [T-1:0] guaranteed_q;
  quota_t [T-1:0] shared_q;

  row_t [Ways-1:0][HashInW-1:0] matrix_q;

  // Access

  logic is_global;
  logic is_tenant;
  logic is_matrix;
  logic [4:0] tenant_offset;
  tenant_idx_t tenant;

  assign is_global = (dec_q.area == AreaGlobal);
  assign is_tenant = (dec_q.area == AreaTenant);
  assign is_matrix = (dec_q.area == AreaMatrix);
  assign tenant_offset = dec_q.offset[4:0];
  assign tenant = dec_q.tenant;

  // Quota check: the sum of max(GUARANTEED, in_use) with the new value

  quota_t new_guaranteed;
  logic [QuotaSumW-1:0] quota_sum;
  logic quota_refused;

  assign new_guaranteed = wdata_q[QuotaW-1:0];

  always_comb begin
    quota_sum = '0;
    for (int unsigned t = 0; t < T; t++) begin
      quota_t granted;
      granted = (tenant == tenant_idx_t'(t)) ? new_guaranteed : guaranteed_q[t];
      quota_sum += QuotaSumW'((granted > in_use_i[t]) ? granted : in_use_i[t]);
    end
  end

  assign quota_refused = (tenant_offset == OffQuota) && (32'(quota_sum) > B);

  // Refusals and commit. Each area takes an enable of its own with only its
  // own refusal, which keeps the quota sum and the datapath state of the
  // matrix check off the paths into the other registers and counters.

  logic matrix_refused;
  logic access_error;
  logic write_allowed;
  logic global_write;
  logic tenant_write;
  logic matrix_write;
  logic clear_write;

  assign matrix_refused = (|tenant_enable_q) || !table_empty_i || !cmd_idle_i;
  assign access_error = (dec_q.area == AreaNone) || (write_q && (!strobe_full_q ||
                        dec_q.read_only || (is_matrix && matrix_refused) ||
                        (is_tenant && quota_refused)));

  assign write_allowed = access_first && write_q && strobe_full_q && !dec_q.read_only;
  assign global_write = write_allowed && is_global;
  assign tenant_write = write_allowed && is_tenant && !quota_refused;
  assign matrix_write = write_allowed && is_matrix && !matrix_refused;
  assign clear_write = write_allowed && (dec_q.area == AreaStatClear);
  assign matrix_write_o = matrix_write;

  // Answer

  logic pslverr_q;
  logic [DataW-1:0] prdata_q;
  logic [DataW-1:0] read_word;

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
      pready_q  <= access_first;
      pslverr_q <= access_first && access_error;
      prdata_q  <= (access_first && !write_q && !access_error) ? read_word : '0;
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o  = prdata_q;

  // Entries held in all, summed over two cycles

  logic [Groups-1:0][TotalW-1:0] entries_group_d;
  logic [Groups-1:0][TotalW-1:0] entries_group_q;
  logic [TotalW-1:0] entries_total_d;
  logic [TotalW-1:0] entries_total_q;

  always_comb begin
    entries_group_d = '0;
    for (int unsigned t = 0; t < T; t++) begin
      entries_group_d[t/GroupSize] += TotalW'(entries_i[t]);
    end
    entries_total_d = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      entries_total_d += entries_group_q[g];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entries_group_q <= '0;
      entries_total_q <= '0;
    end else begin
      entries_group_q <= entries_group_d;
      entries_total_q <= entries_total_d;
    end
  end

  // Read word

  logic [DataW-1:0] global_word;
  logic [DataW-1:0] tenant_word;
  logic [DataW-1:0] counter_word;
  row_t [ Ways-1:0] matrix_rows;

  always_comb begin
    global_word = '0;
    unique case (dec_q.offset)
      OffId: begin
        global_word[7:0]   = 8'(T);
        global_word[15:8]  = 8'(IdxW);
        global_word[17:16] = Build;
        global_word[27:24] = FlowReleaseMinor;
        global_word[31:28] = FlowReleaseMajor;
      end
      OffCtrl: global_word[0] = sweep_enable_q;
      OffStatus: global_word[2:0] = {table_empty_i, cmd_idle_i, ready_i};
      OffErrStatus: global_word[FlowErrCauses-1:0] = err_status_q;
      OffIrqMask: global_word[FlowErrCauses-1:0] = irq_mask_q;
      OffErrTenant: global_word[TenantW-1:0] = err_tenant_q;
      OffSweepInterval: global_word[IntervalW-1:0] = sweep_interval_q;
      OffWeights: global_word[15:0] = {cmd_weight_q, lookup_weight_q};
      OffSharedInUse: global_word[QuotaW:0] = shared_in_use_i;
      OffEntries: global_word[TotalW-1:0] = entries_total_q;
      default: ;
    endcase
  end

  always_comb begin
    tenant_word = '0;
    unique case (tenant_offset)
      OffTenantCtrl: tenant_word[0] = tenant_enable_q[tenant];
      OffEntryLimit: tenant_word[LimitW-1:0] = entry_limit_q[tenant];
      OffAgeLimit: tenant_word[AgeW-1:0] = age_limit_q[tenant];
      OffQuota: begin
        tenant_word[QuotaW-1:0] = guaranteed_q[tenant];
        tenant_word[16+:QuotaW] = shared_q[tenant];
      end
      OffTenantEntries: tenant_word[EntryCountW-1:0] = entries_i[tenant];
      OffCredits: tenant_word[CreditCountW-1:0] = credits_i[tenant];
      default: ;
    endcase
  end

  // An AND-OR over the rows, shared by the four ways, keeps the row compare
  // out of a 1,296-way index
  always_comb begin
    matrix_rows = '0;
    for (int unsigned r = 0; r < HashInW; r++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        matrix_rows[w] |= (dec_q.row == RowW'(r)) ? matrix_q[w][r] : '0;
      end
    end
  end

  always_comb begin
    unique case (dec_q.area)
      AreaGlobal: read_word = global_word;
      AreaCounter: read_word = counter_word;
      AreaTenant: read_word = tenant_word;
      AreaMatrix: read_word = DataW'(matrix_rows[dec_q.way]);
      default: read_word = '0;
    endcase
  end

  // Global registers

  logic [FlowErrCauses-1:0] err_clear;
  logic [FlowErrCauses-1:0] err_status_d;
  logic [FlowErrCauses-1:0] irq_mask_d;
  tenant_t err_tenant_d;

  // Of several causes in one cycle, the lowest bit names the tenant
  always_comb begin
    err_tenant_d = err_tenant_q;
    for (int i = FlowErrCauses - 1; i >= 0; i--) begin
      if (err_event_i[i]) begin
        err_tenant_d = err_tenant_i[i];
      end
    end
  end

  // A cause that arrives with its clear stays set
  assign err_clear = (global_write && dec_q.offset == OffErrStatus) ?
      wdata_q[FlowErrCauses-1:0] : '0;
  assign err_status_d = (err_status_q & ~err_clear) | err_event_i;
  assign irq_mask_d = (global_write && dec_q.offset == OffIrqMask) ?
      wdata_q[FlowErrCauses-1:0] : irq_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_enable_q <= 1'b0;
      err_status_q <= '0;
      irq_mask_q <= '0;
      err_tenant_q <= '0;
      sweep_interval_q <= SweepIntervalReset;
      lookup_weight_q <= LookupWeightReset;
      cmd_weight_q <= CmdWeightReset;
    end else begin
      err_status_q <= err_status_d;
      irq_mask_q   <= irq_mask_d;
      err_tenant_q <= err_tenant_d;
      if (global_write) begin
        unique case (dec_q.offset)
          OffCtrl: sweep_enable_q <= wdata_q[0];
          OffSweepInterval: sweep_interval_q <= wdata_q[IntervalW-1:0];
          OffWeights: begin
            lookup_weight_q <= wdata_q[7:0];
            cmd_weight_q <= wdata_q[15:8];
          end
          default: ;
        endcase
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

  assign irq_o = irq_q;
  assign sweep_enable_o = sweep_enable_q;
  assign sweep_interval_o = (sweep_interval_q < interval_t'(MinSweepInterval)) ?
      interval_t'(MinSweepInterval) : sweep_interval_q;
  assign lookup_weight_o = (lookup_weight_q == '0) ? weight_t'(1) : lookup_weight_q;
  assign cmd_weight_o = (cmd_weight_q == '0) ? weight_t'(1) : cmd_weight_q;

  // Tenant registers

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tenant_enable_q <= '0;
      for (int unsigned t = 0; t < T; t++) begin
        entry_limit_q[t] <= EntryLimitReset;
        age_limit_q[t] <= '0;
        guaranteed_q[t] <= GuaranteedReset;
        shared_q[t] <= SharedReset;
      end
    end else if (tenant_write) begin
      unique case (tenant_offset)
        OffTenantCtrl: tenant_enable_q[tenant] <= wdata_q[0];
        OffEntryLimit: entry_limit_q[tenant] <= wdata_q[LimitW-1:0];
        OffAgeLimit: age_limit_q[tenant] <= wdata_q[AgeW-1:0];
        OffQuota: begin
          guaranteed_q[tenant] <= wdata_q[QuotaW-1:0];
          shared_q[tenant] <= wdata_q[16+:QuotaW];
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      tenant_cfg_o[t].enable = tenant_enable_q[t];
      tenant_cfg_o[t].entry_limit = entry_limit_q[t];
      tenant_cfg_o[t].age_limit = age_limit_q[t];
      tenant_cfg_o[t].quota_guaranteed = guaranteed_q[t];
      tenant_cfg_o[t].quota_shared = shared_q[t];
    end
  end

  // Matrices

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        for (int unsigned r = 0; r < HashInW; r++) begin
          matrix_q[w][r] <= '0;
        end
      end
    end else if (matrix_write) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        for (int unsigned r = 0; r < HashInW; r++) begin
          if (dec_q.way == way_t'(w) && dec_q.row == RowW'(r)) begin
            matrix_q[w][r] <= wdata_q[IdxW-1:0];
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      for (int unsigned r = 0; r < HashInW; r++) begin
        matrices_o[w][r] = index_t'(matrix_q[w][r]);
      end
    end
  end

  // Statistics

  logic counter_setup;
  logic counter_access;
  logic stat_clear_tenant;
  logic stat_clear_global;

  assign counter_setup = capture && (dec_d.area == AreaCounter);
  assign counter_access = access_first && !write_q && (dec_q.area == AreaCounter);
  assign stat_clear_tenant = clear_write && wdata_q[0];
  assign stat_clear_global = global_write && (dec_q.offset == OffGlobalStatClear) && wdata_q[0];

  swl_flow_regs_stats #(
      .Build(Build)
  ) u_stats (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .stat_i(stat_i),
      .credit_stall_i(credit_stall_i),
      .read_setup_i(counter_setup),
      .read_counter_i(counter_d),
      .read_high_i(high_d),
      .read_access_i(counter_access),
      .read_data_o(counter_word),
      .clear_tenant_valid_i(stat_clear_tenant),
      .clear_tenant_i(tenant_t'(tenant)),
      .clear_global_i(stat_clear_global)
  );

  // APB protection bits, write bits outside every field, and offset bits
  // that the range checks cover
  logic unused_inputs;

  assign unused_inputs = ^{pprot_i, wdata_q[31:25], matrix_offset[15:13], matrix_offset[1:0]};

  // Assertions

  `SWL_ASSERT_KNOWN(SelKnown, psel_i)
  `SWL_ASSERT_KNOWN(AccessKnown, psel_i ? {penable_i, pwrite_i, paddr_i} : '0)
  `SWL_ASSERT(NoAnswerBeforeReady, !ready_i |=> !pready_o)
  `SWL_ASSERT(OneWaitState,
              psel_i && !penable_i && ready_i && !pready_o ##1 psel_i && penable_i |=> pready_o)
  `SWL_ASSERT(AnswerIsOnePulse, pready_o |=> !pready_o)
  `SWL_ASSERT(ErrorOnlyWithReady, pslverr_o |-> pready_o)
  `SWL_ASSERT(MatrixWriteAllowed,
              matrix_write_o |-> tenant_enable_q == '0 && table_empty_i && cmd_idle_i)
  `SWL_ASSERT(
      CommitMatchesAnswer,
      access_first && write_q |-> (global_write || tenant_write || matrix_write || clear_write) == !access_error)
  `SWL_ASSERT(NoDataOnWrite, pready_o && $past(write_q) |-> prdata_o == '0)

  // Idle answer and interrupt from the first edge in reset, checked in reset too
  `SWL_ASSERT(ResetIdlesAnswer, !rst_ni |=> !pready_o && !pslverr_o && (prdata_o == '0), clk_i,
              1'b1)
  `SWL_ASSERT(ResetClearsIrq, !rst_ni |=> !irq_o, clk_i, 1'b1)

endmodule
