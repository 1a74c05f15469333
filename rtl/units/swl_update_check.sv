// Intake checks of one update command against its tenant's configuration,
// and the filter word against the counting regions of every tenant, one hit
// bit per tenant for the start stage to register
module swl_update_check
  import swl_lpm_pkg::*;
#(
    parameter  cfg_t        Cfg = CfgLarge,
    localparam int unsigned T   = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,

    input logic cmd_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Tag, next hop and filter data need no check
    input update_cmd_t cmd_i,
    // Only windows, regions and tables are checked
    input tenant_cfg_t [T-1:0] tenant_cfg_i,
    input bank_cfg_t [T-1:0][1:0] bank_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output update_status_e status_o,
    output logic filter_o,
    output logic [T-1:0] other_hit_o
);

  `include "swl_assert.svh"

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned TenantIdxW = $clog2(T);
  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned V4MaxLen = 32;
  localparam int unsigned V6MaxLen = 128;

  logic [TenantIdxW-1:0] tenant;
  /* verilator lint_off UNUSEDSIGNAL */
  tenant_cfg_t live;
  /* verilator lint_on UNUSEDSIGNAL */
  logic op_ok;
  logic tenant_ok;
  logic is_add;
  logic writes_bucket;
  logic length_ok;
  logic bucket_ok;
  logic spare_ok;
  logic filter_ok;
  addr_t bucket_addr;
  addr_t spare_addr;
  logic [1:0] own_region;
  logic [1:0][1:0] in_table;

  function automatic logic in_window(addr_t addr, addr_t base, addr_t mask);
    return (addr & ~mask) == base;
  endfunction

  // A region covers 2^log2 words from its base, aligned or not
  function automatic logic in_region(word_t word, word_t base, word_t mask);
    word_t offset;
    offset = word - base;
    return (word >= base) && ((offset & ~mask) == '0);
  endfunction

  assign tenant = cmd_i.tenant[TenantIdxW-1:0];
  assign live = tenant_cfg_i[tenant];

  assign op_ok = cmd_i.op inside {OpAdd, OpDelete, OpFilterWrite, OpEpochSwitch};
  assign tenant_ok = (32'(cmd_i.tenant) < T);
  assign is_add = (cmd_i.op == OpAdd);
  assign writes_bucket = (cmd_i.op == OpAdd) || (cmd_i.op == OpDelete);
  assign filter_o = (cmd_i.op == OpFilterWrite) || (writes_bucket && cmd_i.filter_valid);

  assign length_ok = (cmd_i.family == FamilyV4) ? (32'(cmd_i.length) <= V4MaxLen) :
      (32'(cmd_i.length) <= V6MaxLen);

  // Buckets: the primary inside the window, a spare inside it and outside
  // every table that a bank uses
  assign bucket_addr = {cmd_i.bucket, BucketShift'(0)};
  assign spare_addr = {cmd_i.spare_bucket, BucketShift'(0)};
  assign bucket_ok = in_window(bucket_addr, live.window_base, live.window_mask);

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    /* verilator lint_off UNUSEDSIGNAL */
    family_cfg_t region_cfg;
    /* verilator lint_on UNUSEDSIGNAL */

    assign region_cfg = bank_cfg_i[tenant][b].family[cmd_i.family];
    assign own_region[b] = in_region(
        cmd_i.filter_word, region_cfg.region_base, region_cfg.region_mask
    );

    for (genvar f = 0; f < 2; f++) begin : gen_family
      /* verilator lint_off UNUSEDSIGNAL */
      family_cfg_t table_cfg;
      /* verilator lint_on UNUSEDSIGNAL */

      assign table_cfg = bank_cfg_i[tenant][b].family[f];
      assign in_table[b][f] = (table_cfg.slot_valid != '0) && in_window(
          spare_addr, table_cfg.table_base, {table_cfg.table_mask, {BucketShift{1'b1}}}
      );
    end
  end

  assign spare_ok = !cmd_i.spare_valid || (in_window(
      spare_addr, live.window_base, live.window_mask
  ) && (in_table == '0));

  // Filter word: a bank and word that exist, inside the region of either bank
  assign filter_ok = (32'(cmd_i.filter_bank) < NB) &&
      (32'(cmd_i.filter_word) < Cfg.bank_words) && (own_region != '0);

  // Filter word in a counting region of another tenant, either bank and family
  for (genvar u = 0; u < T; u++) begin : gen_other
    logic [1:0][1:0] hit;

    for (genvar b = 0; b < 2; b++) begin : gen_other_bank
      for (genvar f = 0; f < 2; f++) begin : gen_other_family
        /* verilator lint_off UNUSEDSIGNAL */
        family_cfg_t other_cfg;
        /* verilator lint_on UNUSEDSIGNAL */
        logic counts;
        logic covered;

        assign other_cfg = bank_cfg_i[u][b].family[f];
        assign counts = (other_cfg.slot_valid != '0);
        assign covered = in_region(cmd_i.filter_word, other_cfg.region_base, other_cfg.region_mask);
        assign hit[b][f] = counts && covered;
      end
    end

    assign other_hit_o[u] = (tenant != TenantIdxW'(u)) && (hit != '0);
  end

  always_comb begin
    status_o = UpdOk;
    if (!op_ok || !tenant_ok) begin
      status_o = UpdErrOpcode;
    end else if (writes_bucket && !live.enable) begin
      status_o = UpdErrWindow;
    end else if (writes_bucket && !length_ok) begin
      status_o = UpdErrConfig;
    end else if (writes_bucket && !bucket_ok) begin
      status_o = UpdErrWindow;
    end else if (is_add && !spare_ok) begin
      status_o = UpdErrSpare;
    end else if (filter_o && !filter_ok) begin
      status_o = UpdErrFilterRegion;
    end
  end

  `SWL_ASSERT_KNOWN(StatusKnown, cmd_valid_i ? status_o : UpdOk)
  `SWL_ASSERT_KNOWN(OtherHitKnown, cmd_valid_i ? other_hit_o : '0)
  `SWL_ASSERT(OwnTenantNoHit, cmd_valid_i && tenant_ok |-> !other_hit_o[tenant])

endmodule
