// Shared parameters, formats and inter-unit records of the flow table
package swl_flow_pkg;

  // Builds
  typedef enum logic [1:0] {
    FlowLarge = 2'd0,
    FlowSmall = 2'd1,
    FlowReduced = 2'd2
  } flow_build_e;

  typedef struct packed {
    int unsigned num_tenants;
    int unsigned way_depth;
    int unsigned result_entries;
  } flow_cfg_t;

  localparam flow_cfg_t FlowCfgLarge = '{num_tenants: 16, way_depth: 4096, result_entries: 256};

  localparam flow_cfg_t FlowCfgSmall = '{num_tenants: 4, way_depth: 1024, result_entries: 64};

  // Layout build: every unit at the smallest sizes that keep a way in one row
  // of RAM macros (six per way)
  localparam flow_cfg_t FlowCfgReduced = '{num_tenants: 2, way_depth: 256, result_entries: 32};

  function automatic flow_cfg_t flow_cfg(flow_build_e build);
    case (build)
      FlowSmall: return FlowCfgSmall;
      FlowReduced: return FlowCfgReduced;
      default: return FlowCfgLarge;
    endcase
  endfunction

  // Field widths, sized for the large build; the small build leaves upper bits zero
  localparam int unsigned Ways = 4;
  localparam int unsigned WayW = 2;
  localparam int unsigned MaxTenants = 16;
  localparam int unsigned TenantW = 4;
  localparam int unsigned MaxDepth = 4096;
  localparam int unsigned IndexW = 12;
  localparam int unsigned KeyW = 320;
  localparam int unsigned ActionW = 48;
  localparam int unsigned TagW = 16;
  localparam int unsigned HashInW = TenantW + KeyW;
  localparam int unsigned EntryW = 384;
  localparam int unsigned SeqW = 32;
  localparam int unsigned WriteSeqW = 16;
  localparam int unsigned MaxMoves = 5;
  localparam int unsigned MovesW = 3;
  localparam int unsigned AgeW = 4;
  localparam int unsigned CreditW = 8;
  localparam int unsigned CreditCountW = 16;
  localparam int unsigned WeightW = 8;
  localparam int unsigned QuotaW = 9;
  localparam int unsigned LimitW = 16;
  localparam int unsigned EntryCountW = 15;
  localparam int unsigned IntervalW = 16;
  localparam int unsigned PassTagW = 12;
  localparam int unsigned StatW = 48;
  localparam int unsigned ApbAddrW = 16;

  // Queue sizes
  localparam int unsigned IngressDepth = 4;
  localparam int unsigned CmdQueueDepth = 8;
  localparam int unsigned SearchEntries = 512;
  localparam int unsigned MinSweepInterval = 4;

  // Search depth histogram: bins for 0 to 5 moves, then FULL
  localparam int unsigned DepthBins = MaxMoves + 2;
  localparam int unsigned DepthBinW = 3;

  typedef logic [WayW-1:0] way_t;
  typedef logic [TenantW-1:0] tenant_t;
  typedef logic [IndexW-1:0] index_t;
  typedef logic [KeyW-1:0] key_t;
  typedef logic [ActionW-1:0] action_t;
  typedef logic [TagW-1:0] tag_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [WriteSeqW-1:0] write_seq_t;
  typedef logic [MovesW-1:0] moves_t;
  typedef logic [AgeW-1:0] age_t;
  typedef logic [WeightW-1:0] weight_t;
  typedef logic [QuotaW-1:0] quota_t;
  typedef logic [LimitW-1:0] limit_t;
  typedef logic [EntryCountW-1:0] entry_count_t;
  typedef logic [IntervalW-1:0] interval_t;
  typedef logic [PassTagW-1:0] pass_tag_t;
  typedef logic [CreditCountW-1:0] credit_count_t;

  // Hash matrices: one row of index bits per bit of {tenant, key}, per way
  typedef logic [HashInW-1:0][IndexW-1:0] matrix_t;
  typedef matrix_t [Ways-1:0] matrices_t;

  // Lookup request, TDATA of the lookup stream
  typedef struct packed {
    logic [3:0] reserved;
    tenant_t tenant;
    tag_t tag;
    key_t key;
  } flow_lookup_req_t;

  typedef enum logic [1:0] {
    LookupHit = 2'd0,
    LookupMiss = 2'd1,
    LookupDisabled = 2'd2
  } lookup_status_e;

  // Lookup result, TDATA of the result stream
  typedef struct packed {
    logic [1:0] reserved;
    action_t action;
    lookup_status_e status;
    tenant_t tenant;
    tag_t tag;
  } flow_result_t;

  typedef enum logic [1:0] {
    OpInsert = 2'd0,
    OpUpdate = 2'd1,
    OpDelete = 2'd2,
    OpBad = 2'd3
  } cmd_op_e;

  // Command, TDATA of the command stream
  typedef struct packed {
    logic [1:0] reserved;
    cmd_op_e opcode;
    tenant_t tenant;
    tag_t tag;
    action_t action;
    key_t key;
  } flow_cmd_t;

  typedef enum logic [2:0] {
    CmdOk = 3'd0,
    CmdExists = 3'd1,
    CmdNotFound = 3'd2,
    CmdFull = 3'd3,
    CmdQuota = 3'd4,
    CmdDisabled = 3'd5,
    CmdBadOpcode = 3'd6
  } cmd_status_e;

  // Command response, TDATA of the response stream
  typedef struct packed {
    seq_t seq;
    moves_t moves;
    index_t index;
    way_t way;
    cmd_status_e status;
    tenant_t tenant;
    tag_t tag;
  } flow_rsp_t;

  // Aged-out entry, TDATA of the event stream
  typedef struct packed {
    logic [5:0] reserved;
    seq_t seq;
    index_t index;
    way_t way;
    tenant_t tenant;
    action_t action;
    key_t key;
  } flow_event_t;

  // One slot of a way RAM
  typedef struct packed {
    logic [EntryW-KeyW-ActionW-TenantW-2:0] zero;
    logic valid;
    tenant_t tenant;
    action_t action;
    key_t key;
  } flow_entry_t;

  // One age entry, per slot of each way
  typedef struct packed {
    logic valid;
    tenant_t tenant;
    logic hit;
    age_t age;
    logic parity;
  } age_entry_t;

  localparam int unsigned AgeEntryW = $bits(age_entry_t);

  // Pipeline slots, from admission through hashing to the table
  typedef enum logic [1:0] {
    SlotLookup = 2'd0,
    SlotPassKey = 2'd1,
    SlotPassLoc = 2'd2,
    SlotWrite = 2'd3
  } slot_kind_e;

  // Age RAM operation carried by a write slot, and the hit mark of a lookup
  typedef enum logic [1:0] {
    AgeMark = 2'd0,
    AgeFresh = 2'd1,
    AgeCopy = 2'd2,
    AgeClear = 2'd3
  } age_op_e;

  // A lookup uses tenant, tag and key (disabled skips the RAM read). A pass
  // by key uses tenant and key, a pass by location way and index. A write
  // puts {write_valid, tenant, action, key} into way and index, and its age
  // operation copies the age entry from src_way and src_index.
  typedef struct packed {
    slot_kind_e kind;
    logic disabled;
    tenant_t tenant;
    tag_t tag;
    key_t key;
    action_t action;
    pass_tag_t pass_tag;
    way_t way;
    index_t index;
    logic write_valid;
    age_op_e age_op;
    way_t src_way;
    index_t src_index;
  } pipe_slot_t;

  // A slot with its four candidate indices
  typedef struct packed {
    pipe_slot_t slot;
    index_t [Ways-1:0] index;
  } hashed_slot_t;

  // Lookup result from the table to completion
  typedef struct packed {
    tenant_t tenant;
    tag_t tag;
    lookup_status_e status;
    action_t action;
  } table_result_t;

  // Pass result from the table to the command engine. A pass by key gives
  // the four candidates, a pass by location reads every way at its index.
  typedef struct packed {
    pass_tag_t pass_tag;
    slot_kind_e kind;
    tenant_t tenant;
    key_t key;
    index_t [Ways-1:0] index;
    flow_entry_t [Ways-1:0] entry;
    logic [Ways-1:0] match;
  } pass_result_t;

  // Age RAM request from the table, in pipeline order: hit marks of lookups
  // and the age operations of writes
  typedef struct packed {
    age_op_e op;
    way_t way;
    index_t index;
    tenant_t tenant;
    way_t src_way;
    index_t src_index;
  } age_req_t;

  // Removal request from the sweeper. write_seq counts the age operations of
  // writes applied before the sweeper read the entry.
  typedef struct packed {
    way_t way;
    index_t index;
    tenant_t tenant;
    write_seq_t write_seq;
  } removal_t;

  // Live tenant configuration
  typedef struct packed {
    logic enable;
    limit_t entry_limit;
    age_t age_limit;
    quota_t quota_guaranteed;
    quota_t quota_shared;
  } flow_tenant_cfg_t;

  // Statistic events, at most one of each kind per cycle
  typedef struct packed {
    logic lookup;
    tenant_t lookup_tenant;
    logic hit;
    logic miss;
    tenant_t result_tenant;
    logic insert;
    logic insert_fail;
    logic delete_done;
    logic aged;
    tenant_t cmd_tenant;
    logic move;
    logic pass;
    logic depth_valid;
    logic [DepthBinW-1:0] depth;
  } flow_stat_t;

  // Error causes, bit positions of ERR_STATUS
  localparam int unsigned FlowErrCreditOverflow = 0;
  localparam int unsigned FlowErrBadTenant = 1;
  localparam int unsigned FlowErrFull = 2;
  localparam int unsigned FlowErrCauses = 3;

  // Release number in the ID register
  localparam logic [3:0] FlowReleaseMajor = 4'd1;
  localparam logic [3:0] FlowReleaseMinor = 4'd0;

  // H3 of {tenant, key}: XOR of the rows whose input bit is set
  function automatic index_t h3(matrix_t matrix, tenant_t tenant, key_t key);
    logic [HashInW-1:0] x;
    index_t h;
    x = {tenant, key};
    h = '0;
    for (int unsigned i = 0; i < HashInW; i++) begin
      if (x[i]) begin
        h ^= matrix[i];
      end
    end
    return h;
  endfunction

endpackage
