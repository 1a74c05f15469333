// Shared parameters, formats and inter-unit records of Swellendam-LPM
package swl_lpm_pkg;

  // Builds
  typedef enum logic [1:0] {
    BuildLarge = 2'd0,
    BuildSmall = 2'd1,
    BuildReduced = 2'd2
  } build_e;

  typedef struct packed {
    int unsigned num_tenants;
    int unsigned num_banks;
    int unsigned bank_words;
    int unsigned num_ctx;
    int unsigned num_reads;
    int unsigned axi_data_w;
    int unsigned beats_per_bucket;
    int unsigned num_uctx;
    int unsigned budget_max;
  } cfg_t;

  localparam cfg_t CfgLarge = '{
      num_tenants: 16,
      num_banks: 32,
      bank_words: 4096,
      num_ctx: 512,
      num_reads: 512,
      axi_data_w: 512,
      beats_per_bucket: 1,
      num_uctx: 32,
      budget_max: 32
  };

  localparam cfg_t CfgSmall = '{
      num_tenants: 4,
      num_banks: 16,
      bank_words: 1024,
      num_ctx: 256,
      num_reads: 256,
      axi_data_w: 256,
      beats_per_bucket: 2,
      num_uctx: 16,
      budget_max: 16
  };

  // Layout build: every unit and both kinds of memory macro. Eight banks fill
  // one word of slot lengths, sixteen update contexts make the two groups of
  // the update arbiter, and 128 contexts and reads fill a register file macro.
  // The budget is NB, as in the other builds, so a round leaves in one cycle.
  localparam cfg_t CfgReduced = '{
      num_tenants: 2,
      num_banks: 8,
      bank_words: 256,
      num_ctx: 128,
      num_reads: 128,
      axi_data_w: 256,
      beats_per_bucket: 2,
      num_uctx: 16,
      budget_max: 8
  };

  function automatic cfg_t build_cfg(build_e build);
    case (build)
      BuildSmall: return CfgSmall;
      BuildReduced: return CfgReduced;
      default: return CfgLarge;
    endcase
  endfunction

  // Field widths, sized for the large build; the small build leaves upper bits zero
  localparam int unsigned MaxTenants = 16;
  localparam int unsigned MaxBanks = 32;
  localparam int unsigned MaxCtx = 512;
  localparam int unsigned MaxReads = 512;
  localparam int unsigned MaxUctx = 32;

  localparam int unsigned TenantW = 4;
  localparam int unsigned CtxW = 9;
  localparam int unsigned RslotW = 9;
  localparam int unsigned SlotW = 5;
  localparam int unsigned UctxW = 5;
  localparam int unsigned WordW = 12;
  localparam int unsigned BitPosW = 6;
  localparam int unsigned NumBitTests = 3;
  localparam int unsigned LenW = 8;
  localparam int unsigned KeyW = 128;
  localparam int unsigned TagW = 16;
  localparam int unsigned NextHopW = 24;
  localparam int unsigned HashW = 64;
  localparam int unsigned AddrW = 40;
  localparam int unsigned BucketIdxW = 34;
  localparam int unsigned BucketBytes = 64;
  localparam int unsigned BucketW = 512;
  localparam int unsigned BudgetW = 6;
  localparam int unsigned WeightW = 8;
  localparam int unsigned CreditW = 8;
  localparam int unsigned CreditCountW = 16;
  localparam int unsigned QuotaW = 10;
  localparam int unsigned MatrixRows = KeyW + LenW + 1;
  localparam int unsigned FilterW = 64;

  // Slot length code of an unused slot, also the length code of a deleted entry
  localparam logic [LenW-1:0] LenUnused = 8'hFF;

  typedef logic [TenantW-1:0] tenant_t;
  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [RslotW-1:0] rslot_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [UctxW-1:0] uctx_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [BitPosW-1:0] bitpos_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [KeyW-1:0] key_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [NextHopW-1:0] nexthop_t;
  typedef logic [HashW-1:0] hash_t;
  typedef logic [AddrW-1:0] addr_t;
  typedef logic [BucketIdxW-1:0] bucket_idx_t;
  typedef logic [MaxBanks-1:0] slot_vec_t;
  typedef logic [BudgetW-1:0] budget_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef logic [QuotaW-1:0] quota_t;
  typedef logic [FilterW-1:0] filter_word_t;

  typedef enum logic {
    FamilyV4 = 1'b0,
    FamilyV6 = 1'b1
  } family_e;

  typedef enum logic [1:0] {
    StatusHit = 2'd0,
    StatusDefault = 2'd1,
    StatusMiss = 2'd2,
    StatusError = 2'd3
  } status_e;

  // Port formats

  // Lookup request TDATA, 160 bits
  typedef struct packed {
    logic [10:0] reserved;
    family_e family;
    tenant_t tenant;
    tag_t tag;
    key_t key;
  } lookup_req_t;

  // Lookup result TDATA, 64 bits
  typedef struct packed {
    logic [8:0] reserved;
    nexthop_t nexthop;
    len_t length;
    status_e status;
    family_e family;
    tenant_t tenant;
    tag_t tag;
  } result_t;

  typedef enum logic [3:0] {
    OpAdd = 4'd1,
    OpDelete = 4'd2,
    OpFilterWrite = 4'd3,
    OpEpochSwitch = 4'd4
  } update_op_e;

  // Update command TDATA, 384 bits
  typedef struct packed {
    logic [47:0] reserved;
    logic filter_valid;
    slot_t filter_bank;
    word_t filter_word;
    filter_word_t filter_data;
    logic spare_valid;
    bucket_idx_t spare_bucket;
    bucket_idx_t bucket;
    nexthop_t nexthop;
    len_t length;
    key_t prefix;
    family_e family;
    tenant_t tenant;
    tag_t tag;
    update_op_e op;
  } update_cmd_t;

  typedef enum logic [3:0] {
    UpdOk = 4'd0,
    UpdErrWindow = 4'd1,
    UpdErrFilterRegion = 4'd2,
    UpdErrSpare = 4'd3,
    UpdErrFull = 4'd4,
    UpdErrNotFound = 4'd5,
    UpdErrDrainBusy = 4'd6,
    UpdErrConfig = 4'd7,
    UpdErrOpcode = 4'd8,
    UpdErrReadResp = 4'd9,
    UpdErrWriteResp = 4'd10
  } update_status_e;

  // Step of a command at which it failed, UpdStepNone when it did not
  typedef enum logic [3:0] {
    UpdStepNone = 4'd0,
    UpdStepCheck = 4'd1,
    UpdStepPrimaryRead = 4'd2,
    UpdStepOverflowRead = 4'd3,
    UpdStepSpareWrite = 4'd4,
    UpdStepEntryWrite = 4'd5,
    UpdStepHeaderWrite = 4'd6,
    UpdStepLengthWrite = 4'd7,
    UpdStepSwitch = 4'd8
  } update_step_e;

  // Update response TDATA, 32 bits
  typedef struct packed {
    logic [3:0] reserved;
    update_step_e step;
    update_status_e status;
    tenant_t tenant;
    tag_t tag;
  } update_rsp_t;

  // Bucket layout
  localparam int unsigned HeaderBytes = 8;
  localparam int unsigned V4EntryBytes = 12;
  localparam int unsigned V6EntryBytes = 24;
  localparam int unsigned V4Entries = 4;
  localparam int unsigned V6Entries = 2;

  // Header, bytes 0 to 7, little-endian
  typedef struct packed {
    logic [24:0] reserved;
    bucket_idx_t overflow_ptr;
    logic overflow_valid;
    logic [3:0] entry_valid;
  } bucket_header_t;

  // IPv4 entry, 12 bytes: prefix in bits 31:0, little-endian
  typedef struct packed {
    nexthop_t nexthop;
    logic [27:0] reserved;
    tenant_t tenant;
    len_t length;
    logic [31:0] prefix;
  } v4_entry_t;

  // IPv6 entry, 24 bytes
  typedef struct packed {
    nexthop_t nexthop;
    logic [27:0] reserved;
    tenant_t tenant;
    len_t length;
    key_t prefix;
  } v6_entry_t;

  // Register-side configuration

  typedef struct packed {
    logic [MaxBanks-1:0][LenW-1:0] lengths;
    slot_vec_t slot_valid;
    word_t region_base;
    word_t region_mask;
    addr_t table_base;
    bucket_idx_t table_mask;
    hash_t salt;
    logic default_valid;
    nexthop_t default_nexthop;
  } family_cfg_t;

  typedef struct packed {
    budget_t budget;
    family_cfg_t [1:0] family;
  } bank_cfg_t;

  typedef struct packed {
    logic enable;
    logic active_bank;
    weight_t weight;
    quota_t guarantee;
    quota_t shared_max;
    addr_t window_base;
    addr_t window_mask;
  } tenant_cfg_t;

  typedef logic [MatrixRows-1:0][HashW-1:0] matrix_t;

  // Inter-unit records

  // Admitted lookup, broadcast by admission
  typedef struct packed {
    ctx_t ctx;
    tenant_t tenant;
    family_e family;
    logic bank;
    logic enabled;
    tag_t tag;
    key_t key;
  } lookup_t;

  typedef struct packed {
    logic valid;
    word_t word;
    logic [NumBitTests-1:0][BitPosW-1:0] bit_pos;
  } filter_probe_t;

  // Hash to Bloom
  typedef struct packed {
    ctx_t ctx;
    tenant_t tenant;
    family_e family;
    logic bank;
    logic enabled;
    filter_probe_t [MaxBanks-1:0] probe;
  } hashed_t;

  // Bloom to priority select; bit 0 is the longest slot
  typedef struct packed {
    ctx_t ctx;
    tenant_t tenant;
    family_e family;
    logic bank;
    logic enabled;
    slot_vec_t cand;
  } cand_t;

  // Filter write into one bank word
  typedef struct packed {
    slot_t bank;
    word_t word;
    filter_word_t data;
  } filter_write_t;

  // Priority select to probe scheduler: one round of primaries
  typedef struct packed {
    ctx_t ctx;
    tenant_t tenant;
    family_e family;
    logic bank;
    slot_vec_t slots;
  } round_req_t;

  // Probe scheduler to priority select, one per AR
  typedef struct packed {
    ctx_t ctx;
    tenant_t tenant;
    slot_t slot;
    logic overflow;
  } issue_t;

  // Read tracker slot table entry, written at primary issue
  typedef struct packed {
    logic is_update;
    uctx_t uctx;
    ctx_t ctx;
    tenant_t tenant;
    family_e family;
    slot_t slot;
    len_t length;
    key_t masked_key;
  } rslot_entry_t;

  // Read tracker to probe scheduler: overflow hop that reuses its slot
  typedef struct packed {
    rslot_t rslot;
    tenant_t tenant;
    bucket_idx_t bucket;
  } overflow_req_t;

  typedef enum logic [1:0] {
    OutcomeMiss  = 2'd0,
    OutcomeHit   = 2'd1,
    OutcomeError = 2'd2
  } outcome_e;

  // Read tracker to priority select: final outcome of one candidate
  typedef struct packed {
    ctx_t ctx;
    tenant_t tenant;
    slot_t slot;
    outcome_e kind;
    len_t length;
    nexthop_t nexthop;
  } outcome_t;

  // Update engine read request and returned bucket
  typedef struct packed {
    uctx_t uctx;
    tenant_t tenant;
    bucket_idx_t bucket;
  } update_read_t;

  typedef struct packed {
    uctx_t uctx;
    logic error;
    logic [BucketW-1:0] data;
  } update_data_t;

  // Statistics increment of one tenant
  typedef struct packed {
    logic valid;
    tenant_t tenant;
    logic [1:0] count;
  } stat_event_t;

  // Priority select to completion
  typedef struct packed {
    ctx_t ctx;
    status_e status;
    len_t length;
    nexthop_t nexthop;
  } decision_t;

  // Error causes, bit positions of ERR_STATUS
  localparam int unsigned ErrCreditOverflow = 0;
  localparam int unsigned ErrReadResp = 1;
  localparam int unsigned ErrOverflowWindow = 2;
  localparam int unsigned ErrDrainDone = 3;
  localparam int unsigned ErrUpdate = 4;
  localparam int unsigned ErrBadTenant = 5;
  localparam int unsigned NumErr = 6;

  // CHECK_STATUS bits: the configuration checks of one bank, then the checks
  // between banks and between tenants
  localparam int unsigned CheckWindow = 0;
  localparam int unsigned CheckLengths = 1;
  localparam int unsigned CheckRegion = 2;
  localparam int unsigned CheckTable = 3;
  localparam int unsigned CheckFamilyOverlap = 4;
  localparam int unsigned CheckBudget = 5;
  localparam int unsigned CheckShadowLengths = 6;
  localparam int unsigned CheckCrossFamily = 7;
  localparam int unsigned CheckTenantRegion = 8;
  localparam int unsigned CheckTenantWindow = 9;
  localparam int unsigned NumBankChecks = 6;
  localparam int unsigned NumChecks = 10;
  localparam int unsigned CheckTenantLsb = 16;
  localparam int unsigned CheckOtherLsb = 24;
  localparam int unsigned CheckSwitchBit = 31;

  typedef logic [NumBankChecks-1:0] bank_fail_t;
  typedef logic [NumChecks-1:0] check_fail_t;

  // One error cause with the tenant it concerns
  typedef struct packed {
    logic valid;
    tenant_t tenant;
  } err_event_t;

  // Per-context flag vectors are decoded by rows of 32 columns, so each
  // context number bit loads a few comparators only
  localparam int unsigned CtxColumnW = 5;
  localparam int unsigned CtxColumns = 1 << CtxColumnW;
  localparam int unsigned CtxRows = MaxCtx / CtxColumns;
  localparam int unsigned CtxRowW = $clog2(CtxRows);

  // One flag out of MaxCtx, read as an AND-OR over a row and column decode
  // of the context number. A mux tree would load each index bit with
  // hundreds of cells. Flags above the build's context count read as zero.
  function automatic logic ctx_flag_read(logic [MaxCtx-1:0] flags, ctx_t index);
    logic [CtxColumns-1:0] column;
    logic [CtxRows-1:0] row_hit;
    for (int unsigned c = 0; c < CtxColumns; c++) begin
      column[c] = (index[CtxColumnW-1:0] == CtxColumnW'(c));
    end
    for (int unsigned r = 0; r < CtxRows; r++) begin
      row_hit[r] = ((flags[r*CtxColumns+:CtxColumns] & column) != '0) &&
          (index[CtxW-1:CtxColumnW] == CtxRowW'(r));
    end
    return row_hit != '0;
  endfunction

  // H3 input: key masked to the length, then the length, then the family
  localparam int unsigned HashInW = KeyW + LenW + 1;

  function automatic key_t prefix_mask(len_t length);
    key_t mask;
    for (int unsigned i = 0; i < KeyW; i++) begin
      mask[KeyW-1-i] = (i < length);
    end
    return mask;
  endfunction

  function automatic logic [HashInW-1:0] hash_input(key_t masked_key, len_t length,
                                                    family_e family);
    return {masked_key, length, family};
  endfunction

  function automatic hash_t h3(matrix_t matrix, logic [HashInW-1:0] x);
    hash_t hash;
    hash = '0;
    for (int unsigned i = 0; i < HashInW; i++) begin
      if (x[i]) begin
        hash ^= matrix[i];
      end
    end
    return hash;
  endfunction

  // Register map, byte addresses
  localparam int unsigned ApbAddrW = 16;
  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegCtrl = 16'h0004;
  localparam logic [ApbAddrW-1:0] RegStatus = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 16'h000C;
  localparam logic [ApbAddrW-1:0] RegIrqMask = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegErrTenant = 16'h0014;
  localparam logic [ApbAddrW-1:0] RegUpdateWeight = 16'h0018;
  localparam logic [ApbAddrW-1:0] RegDrainBusy = 16'h001C;
  localparam logic [ApbAddrW-1:0] RegSharedInUse = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegCheckStatus = 16'h0024;
  localparam logic [ApbAddrW-1:0] RegMatrixBase = 16'h0400;

  // Live per-tenant registers at RegTenantBase + t * TenantStride
  localparam logic [ApbAddrW-1:0] RegTenantBase = 16'h1000;
  localparam int unsigned TenantStride = 'h40;
  localparam int unsigned TenantCtrlOffset = 'h00;
  localparam int unsigned TenantWeightOffset = 'h04;
  localparam int unsigned TenantGuaranteeOffset = 'h08;
  localparam int unsigned TenantSharedMaxOffset = 'h0C;
  localparam int unsigned TenantWindowLoOffset = 'h10;
  localparam int unsigned TenantWindowHiOffset = 'h14;
  localparam int unsigned TenantWindowLog2Offset = 'h18;
  localparam int unsigned TenantChargedOffset = 'h1C;
  localparam int unsigned TenantStatusOffset = 'h20;

  // Configuration banks at RegBankBase + t * BankTenantStride + b * BankStride,
  // family blocks at f * FamilyStride inside a bank
  localparam logic [ApbAddrW-1:0] RegBankBase = 16'h4000;
  localparam int unsigned BankTenantStride = 'h400;
  localparam int unsigned BankStride = 'h200;
  localparam int unsigned FamilyStride = 'h80;
  localparam int unsigned FamLengthsOffset = 'h00;
  localparam int unsigned FamRegionOffset = 'h20;
  localparam int unsigned FamTableLoOffset = 'h24;
  localparam int unsigned FamTableHiOffset = 'h28;
  localparam int unsigned FamTableLog2Offset = 'h2C;
  localparam int unsigned FamSaltLoOffset = 'h30;
  localparam int unsigned FamSaltHiOffset = 'h34;
  localparam int unsigned FamDefaultOffset = 'h38;
  localparam int unsigned BankBudgetOffset = 'h100;

  // Statistics at RegStatsBase + t * StatsStride, each counter a LO word
  // (bits 31:0) and a HI word (bits 47:32) four bytes above it
  localparam logic [ApbAddrW-1:0] RegStatsBase = 16'h8000;
  localparam int unsigned StatsStride = 'h40;
  localparam int unsigned StatW = 48;
  localparam int unsigned StatLookupsOffset = 'h00;
  localparam int unsigned StatReadsOffset = 'h08;
  localparam int unsigned StatFpReadsOffset = 'h10;
  localparam int unsigned StatAdmStallOffset = 'h18;
  localparam int unsigned StatCreditStallOffset = 'h20;
  localparam int unsigned StatClearOffset = 'h28;

  // Register file access, decoded in the APB setup cycle
  typedef enum logic [2:0] {
    AreaNone,
    AreaGlobal,
    AreaMatrix,
    AreaTenant,
    AreaBank,
    AreaStats
  } reg_area_e;

  typedef struct packed {
    reg_area_e area;
    logic read_only;
    tenant_t tenant;
    logic bank;
    logic [$clog2(MatrixRows)-1:0] row;
    logic [ApbAddrW-1:0] addr;
  } reg_decode_t;

endpackage
