// Unit testbench of swl_update

module tb_swl_update #(
  parameter int Build = 0,
  parameter int Seed = 1
);
  import swl_lpm_pkg::*;

  localparam cfg_t Cfg = build_cfg(build_e'(Build));
  localparam int T = Cfg.num_tenants;
  localparam int NB = Cfg.num_banks;
  localparam int U = Cfg.num_uctx;
  localparam int C = Cfg.num_ctx;
  localparam int Beats = Cfg.beats_per_bucket;
  localparam int DataW = Cfg.axi_data_w;
  localparam int StrbW = DataW / 8;
  localparam int BeatBytes = BucketBytes / Beats;
  localparam int LookupCtx = 16;
  localparam int HotBuckets = 3;
  localparam int KeysPerBucket = 7;
  localparam int SparesPerTenant = 6;
  localparam int TenantWords = Cfg.bank_words / T;
  localparam int RegionWords = TenantWords / 4;
  localparam int CycleLimit = 3000000;
  localparam int DrainLimit = 60000;
  localparam string Name = "update";

  typedef logic [BucketW-1:0] bucket_bits_t;
  typedef logic [BucketBytes-1:0] bucket_mask_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic cmd_valid;
  logic cmd_ready;
  update_cmd_t cmd_data;
  logic rsp_valid;
  logic rsp_ready;
  update_rsp_t rsp_data;
  tenant_cfg_t [T-1:0] tenant_cfg;
  bank_cfg_t [T-1:0][1:0] bank_cfg;
  logic rd_valid;
  logic rd_ready;
  update_read_t rd;
  logic data_valid;
  update_data_t data;
  logic fw_valid;
  logic fw_ready;
  filter_write_t fw;
  logic adm_valid;
  lookup_t adm;
  logic decision_valid;
  decision_t decision;
  logic epoch_req_valid;
  tenant_t epoch_req_tenant;
  logic epoch_rsp_valid;
  update_status_e epoch_rsp_status;
  logic awvalid;
  logic awready;
  uctx_t awid;
  addr_t awaddr;
  logic wvalid;
  logic wready;
  logic [DataW-1:0] wdata;
  logic [StrbW-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  uctx_t bid;
  logic [1:0] bresp;
  err_event_t update_err;

  swl_update #(.Cfg(Cfg)) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .s_update_tvalid_i(cmd_valid),
    .s_update_tready_o(cmd_ready),
    .s_update_tdata_i(cmd_data),
    .m_update_tvalid_o(rsp_valid),
    .m_update_tready_i(rsp_ready),
    .m_update_tdata_o(rsp_data),
    .tenant_cfg_i(tenant_cfg),
    .bank_cfg_i(bank_cfg),
    .upd_rd_valid_o(rd_valid),
    .upd_rd_ready_i(rd_ready),
    .upd_rd_o(rd),
    .upd_data_valid_i(data_valid),
    .upd_data_i(data),
    .fw_valid_o(fw_valid),
    .fw_ready_i(fw_ready),
    .fw_o(fw),
    .adm_valid_i(adm_valid),
    .adm_i(adm),
    .decision_valid_i(decision_valid),
    .decision_i(decision),
    .epoch_req_valid_o(epoch_req_valid),
    .epoch_req_tenant_o(epoch_req_tenant),
    .epoch_rsp_valid_i(epoch_rsp_valid),
    .epoch_rsp_status_i(epoch_rsp_status),
    .m_axi_awvalid_o(awvalid),
    .m_axi_awready_i(awready),
    .m_axi_awid_o(awid),
    .m_axi_awaddr_o(awaddr),
    .m_axi_wvalid_o(wvalid),
    .m_axi_wready_i(wready),
    .m_axi_wdata_o(wdata),
    .m_axi_wstrb_o(wstrb),
    .m_axi_wlast_o(wlast),
    .m_axi_bvalid_i(bvalid),
    .m_axi_bready_o(bready),
    .m_axi_bid_i(bid),
    .m_axi_bresp_i(bresp),
    .update_err_o(update_err)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"

  function automatic logic [63:0] rand64();
    return {rand32(), rand32()};
  endfunction

  // Bucket format, from the specification

  function automatic int entry_count(bit family);
    return family ? V6Entries : V4Entries;
  endfunction

  function automatic int entry_offset(bit family, int e);
    return HeaderBytes + e * (family ? V6EntryBytes : V4EntryBytes);
  endfunction

  function automatic int entry_bytes(bit family);
    return family ? V6EntryBytes : V4EntryBytes;
  endfunction

  function automatic int length_byte(bit family, int e);
    return entry_offset(family, e) + (family ? 16 : 4);
  endfunction

  function automatic int nexthop_byte(bit family, int e);
    return entry_offset(family, e) + (family ? 21 : 9);
  endfunction

  function automatic logic [7:0] get_byte(bucket_bits_t b, int n);
    return b[8*n+:8];
  endfunction

  function automatic bucket_header_t header_of(bucket_bits_t b);
    return bucket_header_t'(b[63:0]);
  endfunction

  function automatic len_t entry_length(bucket_bits_t b, bit family, int e);
    return get_byte(b, length_byte(family, e));
  endfunction

  function automatic bit entry_valid(bucket_bits_t b, int e);
    return header_of(b).entry_valid[e];
  endfunction

  function automatic bit entry_free(bucket_bits_t b, bit family, int e);
    return !entry_valid(b, e) && entry_length(b, family, e) == LenUnused;
  endfunction

  // Entry bits as stored, from the command fields
  function automatic logic [191:0] entry_bits(update_cmd_t c);
    logic [191:0] bits = '0;
    if (c.family) begin
      v6_entry_t e = '0;
      e.prefix = c.prefix;
      e.length = c.length;
      e.tenant = c.tenant;
      e.nexthop = c.nexthop;
      bits = e;
    end else begin
      v4_entry_t e = '0;
      e.prefix = c.prefix[127:96];
      e.length = c.length;
      e.tenant = c.tenant;
      e.nexthop = c.nexthop;
      bits[95:0] = e;
    end
    return bits;
  endfunction

  function automatic bit entry_matches(bucket_bits_t b, update_cmd_t c, int e);
    int off = entry_offset(c.family, e);
    if (!entry_valid(b, e)) return 1'b0;
    if (c.family) begin
      v6_entry_t s = v6_entry_t'(b[8*off+:192]);
      return s.tenant == c.tenant && s.length == c.length && s.prefix == c.prefix;
    end else begin
      v4_entry_t s = v4_entry_t'(b[8*off+:96]);
      return s.tenant == c.tenant && s.length == c.length && s.prefix == c.prefix[127:96];
    end
  endfunction

  function automatic bucket_bits_t with_entry(bucket_bits_t b, bit family, int e,
                                              logic [191:0] bits);
    int off = entry_offset(family, e);
    for (int n = 0; n < entry_bytes(family); n++) b[8*(off+n)+:8] = bits[8*n+:8];
    return b;
  endfunction

  // An empty bucket: header zero, every entry zero apart from length 255
  function automatic bucket_bits_t empty_bucket(bit family);
    bucket_bits_t b = '0;
    for (int e = 0; e < entry_count(family); e++) b[8*length_byte(family, e)+:8] = LenUnused;
    return b;
  endfunction

  // Expected writes and command records

  typedef enum int {
    WriteNextHop,
    WriteEntry,
    WriteSetValid,
    WriteSpare,
    WriteLink,
    WriteClear,
    WriteLength,
    WriteUnlink
  } write_kind_e;

  class Write;
    write_kind_e kind;
    bucket_idx_t bucket;
    bucket_mask_t mask;
    bucket_bits_t bits;
    update_step_e step;
    int entry;
  endclass

  class Cmd;
    int id;
    update_cmd_t c;
    int present_cycle = -1;
    int send_cycle;
    bit accepted;
    bit known;
    update_status_e status;
    update_step_e step;
    bit needs_reads;
    int uctx = -1;
    bit primary_requested;
    bit primary_served;
    bit overflow_expected;
    bit overflow_requested;
    bit overflow_served;
    bucket_idx_t overflow_bucket;
    bucket_bits_t primary;
    bucket_bits_t overflow;
    Write writes[$];
    Write done_writes[$];
    bit write_open;
    bit mem_done;
    int last_b_cycle = -1;
    int first_write_cycle = -1;
    bit fw_expected;
    bit fw_done;
    int fw_cycle = -1;
    int gap_cycle = -1;
    bit epoch_requested;
    bit epoch_answered;
    int epoch_cycle = -1;
    bit responded;
    int rsp_cycle = -1;
    bit read_error_primary;
    bit read_error_overflow;
    bit fence_checked;
    bit spare_back;
    bit refused_early;
  endclass

  // A write seen on AW and W, matched by order
  class AxiWrite;
    int id;
    addr_t addr;
    bit have_aw;
    int beats;
    bucket_mask_t mask;
    bucket_bits_t bits;
    Cmd owner;
    Write expected;
    int commit_due;
    int b_due;
    bit error;
    bit committed;
  endclass

  // Phase settings
  typedef struct {
    int rd_ready_pct;
    int rd_lat_min;
    int rd_lat_max;
    int rd_err_pct;
    int aw_ready_pct;
    int w_ready_pct;
    int b_lat_min;
    int b_lat_max;
    int b_err_pct;
    int fw_ready_pct;
    int rsp_ready_pct;
    int adm_pct;
    int dec_min;
    int dec_max;
    int cmd_pct;
    int spare_pct;
    int filter_pct;
    int bad_pct;
    int epoch_pct;
    int epoch_ok_pct;
  } phase_t;

  phase_t ph;

  // Command stream
  Cmd sent[$];
  Cmd unanswered[$];
  Cmd pending_send[$];
  Cmd by_uctx[int];
  int next_id;
  bit cmd_held;

  // Memory image and the state after every command sent
  bucket_bits_t mem[bucket_idx_t];
  bucket_bits_t shadow[bucket_idx_t];
  bit bucket_family[bucket_idx_t];

  // Chains per primary as key to next hop, updated at each response
  typedef struct {
    int tenant;
    int length;
    key_t prefix;
    bit family;
  } route_key_t;
  int unsigned model_nexthop[bucket_idx_t][string];
  bit chain_dirty[bucket_idx_t];

  // Generation pools per tenant and family
  bucket_idx_t hot[MaxTenants][2][HotBuckets];
  update_cmd_t keys[MaxTenants][2][HotBuckets][KeysPerBucket];
  bucket_idx_t spare_pool[MaxTenants][2][$];

  // Reads: requests waiting for data
  typedef struct {
    int due;
    int uctx;
    bucket_idx_t bucket;
  } read_ret_t;
  read_ret_t read_rets[$];

  // AXI write subordinate
  AxiWrite bursts[$];
  AxiWrite in_memory[$];
  AxiWrite b_wait[$];
  AxiWrite b_head;
  int aw_count;
  int w_count;

  // Lookups for the fence
  bit lk_busy[LookupCtx];
  int lk_tenant[LookupCtx];
  int lk_adm_cycle[LookupCtx];
  int lk_decide_at[LookupCtx];
  int lk_free_at[LookupCtx];
  int gap_due = -1;

  // Epoch switch responder
  bit epoch_pending;
  int epoch_due;
  int epoch_req_cycle;
  tenant_t epoch_req_seen;

  // Errors reported
  int err_pulses[$];
  int err_responses[$];

  // Measurements
  int responses;
  int writes_seen;
  int reads_seen;
  int filter_writes;
  int deletes_fenced;
  int cmd_stall_cycles;
  bit trace;

  // A drain that times out with no response at all ends the run: later
  // phases would only wait again
  bit hung;
  int responses_at_drain;
  bit reset_due;

  // Configuration: windows, tables, regions and spare pools. Tenants get
  // disjoint windows and a slice of TenantWords filter words each, cut into
  // one region per bank and family.
  function automatic addr_t window_base(int t);
    return addr_t'(t + 1) << 32;
  endfunction

  function automatic addr_t table_base(int t, int b, int f);
    return window_base(t) + (addr_t'(2 * b + f) << 16);
  endfunction

  task automatic configure();
    for (int t = 0; t < T; t++) begin
      tenant_cfg[t] = '0;
      tenant_cfg[t].enable = 1'b1;
      tenant_cfg[t].weight = 8'd1;
      tenant_cfg[t].window_base = window_base(t);
      tenant_cfg[t].window_mask = addr_t'((64'd1 << 30) - 1);
      for (int b = 0; b < 2; b++) begin
        bank_cfg[t][b] = '0;
        bank_cfg[t][b].budget = 1;
        for (int f = 0; f < 2; f++) begin
          family_cfg_t fc = '0;
          for (int s = 0; s < MaxBanks; s++) fc.lengths[s] = LenUnused;
          // Bank 1 of odd tenants has no IPv6 slot, so its table is free for spares
          if (!(b == 1 && f == 1 && t % 2 == 1)) begin
            fc.lengths[0] = f ? 8'd64 : 8'd24;
            fc.slot_valid[0] = 1'b1;
          end
          fc.table_base = table_base(t, b, f);
          fc.table_mask = bucket_idx_t'(1023);
          fc.region_base = word_t'(TenantWords * t + RegionWords * (2 * b + f));
          fc.region_mask = word_t'(RegionWords - 1);
          fc.salt = rand64();
          bank_cfg[t][b].family[f] = fc;
        end
      end
    end
  endtask

  function automatic bucket_idx_t table_bucket(int t, int b, int f, int index);
    return bucket_idx_t'((table_base(t, b, f) >> 6) + addr_t'(index));
  endfunction

  // Spares sit past the tables, inside the window
  function automatic bucket_idx_t spare_bucket(int t, int f, int i);
    return bucket_idx_t'(((window_base(t) + (addr_t'(1) << 20)) >> 6) + addr_t'(16 * i + f));
  endfunction

  function automatic key_t random_prefix(bit family, int length);
    key_t k = {rand64(), rand64()};
    if (!family) k[95:0] = '0;
    return k & prefix_mask(len_t'(length));
  endfunction

  function automatic void set_bucket(bucket_idx_t b, bucket_bits_t bits, bit family);
    mem[b] = bits;
    shadow[b] = bits;
    bucket_family[b] = family;
  endfunction

  function automatic void make_pools();
    for (int t = 0; t < T; t++) begin
      for (int f = 0; f < 2; f++) begin
        spare_pool[t][f].delete();
        for (int h = 0; h < HotBuckets; h++) begin
          hot[t][f][h] = table_bucket(t, 0, f, 17 * h + 3);
          set_bucket(hot[t][f][h], empty_bucket(f), f);
          if (model_nexthop.exists(hot[t][f][h])) model_nexthop.delete(hot[t][f][h]);
          for (int k = 0; k < KeysPerBucket; k++) begin
            update_cmd_t c = '0;
            c.tenant = tenant_t'(t);
            c.family = family_e'(f);
            c.length = len_t'(f ? urange(0, 128) : urange(0, 32));
            c.prefix = random_prefix(f, c.length);
            c.bucket = hot[t][f][h];
            keys[t][f][h][k] = c;
          end
        end
        for (int i = 0; i < SparesPerTenant; i++) begin
          spare_pool[t][f].push_back(spare_bucket(t, f, i));
          set_bucket(spare_bucket(t, f, i), empty_bucket(f), f);
        end
      end
    end
  endfunction

  // Checks made when a command starts

  function automatic bit in_window(int t, addr_t a);
    return (a & ~tenant_cfg[t].window_mask) == tenant_cfg[t].window_base;
  endfunction

  function automatic bit in_tables(int t, bucket_idx_t b);
    addr_t a = addr_t'(b) << 6;
    for (int k = 0; k < 2; k++) begin
      for (int f = 0; f < 2; f++) begin
        family_cfg_t fc = bank_cfg[t][k].family[f];
        longint unsigned size = (longint'(fc.table_mask) + 1) << 6;
        if ((fc.slot_valid[NB-1:0] != '0) && a >= fc.table_base &&
            longint'(a - fc.table_base) < size) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit covers(family_cfg_t fc, word_t w);
    return w >= fc.region_base && (w - fc.region_base) <= fc.region_mask;
  endfunction

  function automatic bit in_region(int t, int f, word_t w);
    for (int k = 0; k < 2; k++) if (covers(bank_cfg[t][k].family[f], w)) return 1'b1;
    return 1'b0;
  endfunction

  // Counting regions of the other tenants, both banks and families
  function automatic bit in_other_region(int t, word_t w);
    for (int u = 0; u < T; u++) begin
      if (u == t) continue;
      for (int k = 0; k < 2; k++) begin
        for (int f = 0; f < 2; f++) begin
          family_cfg_t fc = bank_cfg[u][k].family[f];
          if (fc.slot_valid[NB-1:0] != '0 && covers(fc, w)) return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic update_status_e intake_status(update_cmd_t c);
    bit bucket_op = c.op == OpAdd || c.op == OpDelete;
    if (!(c.op inside {OpAdd, OpDelete, OpFilterWrite, OpEpochSwitch}) || int'(c.tenant) >= T) begin
      return UpdErrOpcode;
    end
    if (bucket_op && !tenant_cfg[c.tenant].enable) return UpdErrWindow;
    if (bucket_op && int'(c.length) > (c.family ? 128 : 32)) return UpdErrConfig;
    if (bucket_op && !in_window(c.tenant, addr_t'(c.bucket) << 6)) return UpdErrWindow;
    if (c.op == OpAdd && c.spare_valid &&
        (!in_window(c.tenant, addr_t'(c.spare_bucket) << 6) || in_tables(c.tenant, c.spare_bucket))) begin
      return UpdErrSpare;
    end
    if ((c.op == OpFilterWrite || (bucket_op && c.filter_valid)) &&
        (int'(c.filter_bank) >= NB || !in_region(c.tenant, c.family, c.filter_word) ||
         in_other_region(c.tenant, c.filter_word))) begin
      return UpdErrFilterRegion;
    end
    return UpdOk;
  endfunction

  // Reference decision of an ADD or DELETE on the buckets read

  function automatic Write new_write(write_kind_e kind, bucket_idx_t b, update_step_e step, int e);
    Write w = new();
    w.kind = kind;
    w.bucket = b;
    w.mask = '0;
    w.bits = '0;
    w.step = step;
    w.entry = e;
    return w;
  endfunction

  function automatic void put_bytes(Write w, int first, int count, bucket_bits_t source);
    for (int n = first; n < first + count; n++) begin
      w.mask[n] = 1'b1;
      w.bits[8*n+:8] = source[8*n+:8];
    end
  endfunction

  // Fills status, step and the write list; the buckets are those served
  function automatic void decide(Cmd k, bucket_bits_t p, bit linked, bucket_bits_t o);
    update_cmd_t c = k.c;
    bucket_header_t ph = header_of(p);
    bucket_idx_t ob = ph.overflow_ptr;
    int n = entry_count(c.family);
    int where = -1;
    int slot = -1;
    bucket_bits_t image;
    Write w;

    k.writes.delete();
    for (int e = 0; e < n && where < 0; e++) if (entry_matches(p, c, e)) begin
      where = 0;
      slot = e;
    end
    for (int e = 0; e < n && where < 0 && linked; e++) if (entry_matches(o, c, e)) begin
      where = 1;
      slot = e;
    end

    if (c.op == OpAdd) begin
      logic [191:0] entry = entry_bits(c);
      int bytes = entry_bytes(c.family);
      if (where >= 0) begin
        // Next-hop rewrite in place
        image = with_entry('0, c.family, slot, entry);
        w = new_write(WriteNextHop, where ? ob : c.bucket, UpdStepEntryWrite, slot);
        put_bytes(w, nexthop_byte(c.family, slot), 3, image);
        k.writes.push_back(w);
      end else begin
        for (int e = 0; e < n && where < 0; e++) if (entry_free(p, c.family, e)) begin
          where = 0;
          slot = e;
        end
        for (int e = 0; e < n && where < 0 && linked; e++) if (entry_free(o, c.family, e)) begin
          where = 1;
          slot = e;
        end
        if (where >= 0) begin
          bucket_bits_t base = where ? o : p;
          image = with_entry('0, c.family, slot, entry);
          w = new_write(WriteEntry, where ? ob : c.bucket, UpdStepEntryWrite, slot);
          put_bytes(w, entry_offset(c.family, slot), bytes, image);
          k.writes.push_back(w);
          image = base;
          image[slot] = 1'b1;
          w = new_write(WriteSetValid, where ? ob : c.bucket, UpdStepHeaderWrite, slot);
          put_bytes(w, 0, 1, image);
          k.writes.push_back(w);
        end else if (!linked && c.spare_valid) begin
          bucket_header_t nh;
          image = with_entry(empty_bucket(c.family), c.family, 0, entry);
          image[0] = 1'b1;
          w = new_write(WriteSpare, c.spare_bucket, UpdStepSpareWrite, 0);
          put_bytes(w, 0, BucketBytes, image);
          k.writes.push_back(w);
          nh = ph;
          nh.overflow_valid = 1'b1;
          nh.overflow_ptr = c.spare_bucket;
          image = p;
          image[63:0] = nh;
          w = new_write(WriteLink, c.bucket, UpdStepHeaderWrite, 0);
          put_bytes(w, 0, 5, image);
          k.writes.push_back(w);
        end else begin
          k.status = UpdErrFull;
          k.step = UpdStepCheck;
        end
      end
    end else begin
      if (where < 0) begin
        k.status = UpdErrNotFound;
        k.step = UpdStepCheck;
      end else begin
        bucket_bits_t base = where ? o : p;
        bit left = 1'b0;
        image = base;
        image[slot] = 1'b0;
        w = new_write(WriteClear, where ? ob : c.bucket, UpdStepHeaderWrite, slot);
        put_bytes(w, 0, 1, image);
        k.writes.push_back(w);
        image = '0;
        image[8*length_byte(c.family, slot)+:8] = LenUnused;
        w = new_write(WriteLength, where ? ob : c.bucket, UpdStepLengthWrite, slot);
        put_bytes(w, length_byte(c.family, slot), 1, image);
        k.writes.push_back(w);
        for (int e = 0; e < n; e++) if (e != slot && entry_valid(o, e)) left = 1'b1;
        if (where == 1 && !left) begin
          image = p;
          image[4] = 1'b0;
          w = new_write(WriteUnlink, c.bucket, UpdStepHeaderWrite, 0);
          put_bytes(w, 0, 1, image);
          k.writes.push_back(w);
        end
      end
    end
  endfunction

  function automatic bucket_bits_t apply_write(bucket_bits_t b, bucket_mask_t mask,
                                               bucket_bits_t bits);
    for (int n = 0; n < BucketBytes; n++) if (mask[n]) b[8*n+:8] = bits[8*n+:8];
    return b;
  endfunction

  function automatic bucket_bits_t read_image(bucket_bits_t image[bucket_idx_t], bucket_idx_t b);
    if (image.exists(b)) return image[b];
    return '0;
  endfunction

  // Command generation

  // Runs the reference on the state after every command sent, so that
  // generated commands name keys and spares sensibly
  function automatic void predict(Cmd k, ref bit used_spare, ref bit unlinked,
                                  ref bucket_idx_t freed);
    bucket_bits_t p = read_image(shadow, k.c.bucket);
    bucket_header_t h = header_of(p);
    bucket_bits_t o = h.overflow_valid ? read_image(shadow, h.overflow_ptr) : '0;
    Cmd probe = new();
    probe.c = k.c;
    probe.status = UpdOk;
    used_spare = 1'b0;
    unlinked = 1'b0;
    decide(probe, p, h.overflow_valid, o);
    foreach (probe.writes[i]) begin
      Write w = probe.writes[i];
      shadow[w.bucket] = apply_write(read_image(shadow, w.bucket), w.mask, w.bits);
      if (w.kind == WriteSpare) used_spare = 1'b1;
      if (w.kind == WriteUnlink) begin
        unlinked = 1'b1;
        freed = h.overflow_ptr;
      end
    end
  endfunction

  function automatic Cmd make_cmd(update_cmd_t c);
    Cmd k = new();
    c.tag = tag_t'(rand32());
    k.c = c;
    k.id = next_id++;
    return k;
  endfunction

  function automatic void queue_cmd(Cmd k);
    pending_send.push_back(k);
  endfunction

  function automatic void add_filter(ref update_cmd_t c);
    int b = urange(0, 1);
    family_cfg_t fc = bank_cfg[c.tenant][b].family[c.family];
    c.filter_valid = 1'b1;
    c.filter_bank = slot_t'(urange(0, NB - 1));
    c.filter_word = fc.region_base | (word_t'(rand32()) & fc.region_mask);
    c.filter_data = rand64();
  endfunction

  // A random legal command, with a few illegal ones mixed in
  function automatic void random_cmd(bit allow_spares);
    int t = urange(0, T - 1);
    int f = urange(0, 1);
    int h = urange(0, HotBuckets - 1);
    update_cmd_t c = keys[t][f][h][urange(0, KeysPerBucket - 1)];
    Cmd k;
    bit used;
    bit unlinked;
    bucket_idx_t freed;
    int pick = urange(0, 99);

    c.nexthop = nexthop_t'(rand32());
    if (pick < ph.epoch_pct) begin
      c = '0;
      c.op = OpEpochSwitch;
      c.tenant = tenant_t'(t);
    end else if (pick < ph.epoch_pct + ph.bad_pct) begin
      c.op = OpAdd;
      case (urange(0, 3))
        0: c.op = update_op_e'(chance(50) ? 0 : urange(5, 15));
        1: c.length = len_t'(f ? urange(129, 255) : urange(33, 255));
        2: c.bucket = bucket_idx_t'(rand64());
        default: begin
          add_filter(c);
          c.filter_word = c.filter_word ^ word_t'(1024);
        end
      endcase
    end else if (pick < 60) begin
      c.op = OpAdd;
    end else if (pick < 92) begin
      c.op = OpDelete;
    end else begin
      c.op = OpFilterWrite;
      add_filter(c);
    end
    if ((c.op == OpAdd || c.op == OpDelete) && c.filter_valid == 1'b0 && chance(ph.filter_pct)) begin
      add_filter(c);
    end
    if (c.op == OpAdd && allow_spares && chance(ph.spare_pct) && spare_pool[t][f].size() > 0) begin
      c.spare_valid = 1'b1;
      c.spare_bucket = spare_pool[t][f].pop_front();
    end

    k = make_cmd(c);
    if (intake_status(k.c) == UpdOk && (c.op == OpAdd || c.op == OpDelete)) begin
      predict(k, used, unlinked, freed);
      if (unlinked) spare_pool[t][f].push_back(freed);
    end else begin
      used = 1'b0;
    end
    k.spare_back = c.spare_valid && !used;
    queue_cmd(k);
  endfunction

  // Accepted command: intake checks and what it waits for next
  function automatic void accept_cmd(Cmd k);
    update_status_e s = intake_status(k.c);
    k.accepted = 1'b1;
    k.send_cycle = cycle;
    if (trace) begin
      $display("[%0d] command %0d %s %s bucket %h spare %0b %h filter %0b", cycle, k.id, k.c.op.name(),
               key_text(k.c), k.c.bucket, k.c.spare_valid, k.c.spare_bucket, k.c.filter_valid);
    end
    k.status = UpdOk;
    k.step = UpdStepNone;
    sent.push_back(k);
    unanswered.push_back(k);
    if (s != UpdOk) begin
      k.known = 1'b1;
      k.status = s;
      k.step = UpdStepCheck;
      k.mem_done = 1'b1;
    end else if (k.c.op == OpAdd || k.c.op == OpDelete) begin
      k.needs_reads = 1'b1;
    end else if (k.c.op == OpFilterWrite) begin
      k.known = 1'b1;
      k.mem_done = 1'b1;
      k.fw_expected = 1'b1;
    end else begin
      k.mem_done = 1'b1;
    end
  endfunction

  // Commands in flight that hold a bucket: reads made, last write response not in
  function automatic Cmd holder_of(bucket_idx_t b, Cmd except);
    foreach (unanswered[i]) begin
      Cmd k = unanswered[i];
      if (k != except && k.primary_requested && !k.mem_done) begin
        if (k.c.bucket == b) return k;
        if (k.overflow_expected && k.overflow_bucket == b) return k;
        foreach (k.writes[j]) if (k.writes[j].bucket == b) return k;
      end
    end
    return null;
  endfunction

  // Started commands may read in any order; two on one bucket never overlap,
  // so the oldest command of the bucket that has not read yet is the one
  function automatic Cmd next_reader(update_read_t r);
    foreach (sent[i]) begin
      if (sent[i].needs_reads && !sent[i].primary_requested && sent[i].c.bucket == r.bucket &&
          sent[i].c.tenant == r.tenant) begin
        return sent[i];
      end
    end
    return null;
  endfunction

  function automatic void finish_reads(Cmd k);
    bucket_header_t h = header_of(k.primary);
    if (k.read_error_primary) begin
      k.status = UpdErrReadResp;
      k.step = UpdStepPrimaryRead;
    end else if (k.read_error_overflow) begin
      k.status = UpdErrReadResp;
      k.step = UpdStepOverflowRead;
    end else begin
      decide(k, k.primary, h.overflow_valid, k.overflow);
    end
    k.known = 1'b1;
    if (k.writes.size() == 0) k.mem_done = 1'b1;
    k.fw_expected = k.status == UpdOk && k.c.filter_valid;
  endfunction

  // Read request from the engine, as the probe scheduler sees it
  function automatic void read_request(update_read_t r);
    int u = int'(r.uctx);
    Cmd k;
    reads_seen++;
    if (by_uctx.exists(u) && by_uctx[u].overflow_expected && !by_uctx[u].overflow_requested) begin
      k = by_uctx[u];
      check(r.bucket == k.overflow_bucket && r.tenant == k.c.tenant, "overflow read of the linked bucket",
            $sformatf("command %0d: overflow read of bucket %h tenant %0d, linked bucket %h", k.id,
                      r.bucket, r.tenant, k.overflow_bucket));
      k.overflow_requested = 1'b1;
    end else begin
      check(!by_uctx.exists(u), "update context free when reused",
            $sformatf("read with context %0d, still held by command %0d", u,
                      by_uctx.exists(u) ? by_uctx[u].id : -1));
      k = next_reader(r);
      if (k == null) begin
        fail("read only for a command that needs one",
             $sformatf("read of bucket %h tenant %0d with context %0d, no command waits to read it",
                       r.bucket, r.tenant, u));
        return;
      end
      begin
        Cmd other = holder_of(k.c.bucket, k);
        check(other == null, "one command per bucket",
              $sformatf("command %0d reads bucket %h held by command %0d", k.id, k.c.bucket,
                        other == null ? -1 : other.id));
      end
      k.primary_requested = 1'b1;
      k.uctx = u;
      by_uctx[u] = k;
    end
    read_rets.push_back('{due: cycle + urange(ph.rd_lat_min, ph.rd_lat_max), uctx: u,
                          bucket: r.bucket});
  endfunction

  // Read data, as the read tracker returns it
  function automatic void read_return(read_ret_t r, ref update_data_t d);
    Cmd k = by_uctx.exists(r.uctx) ? by_uctx[r.uctx] : null;
    bit error = chance(ph.rd_err_pct);
    d.uctx = uctx_t'(r.uctx);
    d.error = error;
    d.data = error ? {8{rand64()}} : read_image(mem, r.bucket);
    if (k == null) return;
    if (!k.primary_served) begin
      k.primary_served = 1'b1;
      k.primary = d.data;
      k.read_error_primary = error;
      if (!error && header_of(d.data).overflow_valid) begin
        bucket_idx_t ob = header_of(d.data).overflow_ptr;
        if (in_window(k.c.tenant, addr_t'(ob) << 6)) begin
          k.overflow_expected = 1'b1;
          k.overflow_bucket = ob;
          return;
        end
        k.status = UpdErrWindow;
        k.step = UpdStepOverflowRead;
        k.known = 1'b1;
        k.mem_done = 1'b1;
        return;
      end
      finish_reads(k);
    end else begin
      k.overflow_served = 1'b1;
      k.overflow = d.data;
      k.read_error_overflow = error;
      finish_reads(k);
    end
    if (k.mem_done) release_uctx(k);
  endfunction

  function automatic void release_uctx(Cmd k);
    if (k.uctx >= 0 && by_uctx.exists(k.uctx) && by_uctx[k.uctx] == k) by_uctx.delete(k.uctx);
  endfunction

  // Commands earlier than k
  // With own_tenant set, only earlier commands of the same tenant count
  function automatic bit earlier_mem_done(Cmd k, bit own_tenant, ref string which);
    foreach (sent[i]) begin
      if (sent[i].id >= k.id) break;
      if (own_tenant && sent[i].c.tenant != k.c.tenant) continue;
      if (!sent[i].mem_done) begin
        which = $sformatf("command %0d", sent[i].id);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A spare ADD is refused when an earlier command of its tenant failed,
  // whatever the status, and had not responded before the first cycle in
  // which the ADD was presented. A response in that cycle has not.
  function automatic bit open_at_presentation(Cmd e, Cmd k);
    return !(e.responded && e.rsp_cycle < k.present_cycle);
  endfunction

  // An earlier spare ADD that has not responded and has written nothing fails
  // when the rule refuses it, so the earlier commands of the tenant are
  // walked in order, each marked failed by its status or by the rule.
  function automatic bit spare_refused(Cmd k, ref string which);
    Cmd prior[$];
    bit failed[$];
    foreach (sent[i]) begin
      Cmd e = sent[i];
      bit f;
      if (e.id >= k.id) break;
      if (e.c.tenant != k.c.tenant) continue;
      f = (e.status != UpdOk);
      if (!f && !e.responded && e.known && e.writes.size() > 0 && e.writes[0].kind == WriteSpare &&
          e.done_writes.size() == 0 && !e.write_open) begin
        foreach (prior[j]) if (failed[j] && open_at_presentation(prior[j], e)) f = 1'b1;
      end
      prior.push_back(e);
      failed.push_back(f);
    end
    foreach (prior[j]) begin
      if (failed[j] && open_at_presentation(prior[j], k)) begin
        which = $sformatf("command %0d (%s)", prior[j].id, prior[j].status.name());
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit same_tenant_before(Cmd e, Cmd k);
    return e.id < k.id && e.c.tenant == k.c.tenant;
  endfunction

  // An earlier ADD or DELETE holds back a later DELETE only when the two
  // routes nest, one covering the other. FILTER_WRITEs and EPOCH_SWITCHes
  // always do.
  function automatic bit route_nests(Cmd e, Cmd k);
    len_t shorter = (e.c.length < k.c.length) ? e.c.length : k.c.length;
    return e.c.family == k.c.family && ((e.c.prefix ^ k.c.prefix) & prefix_mask(shorter)) == '0;
  endfunction

  function automatic bit holds_delete(Cmd e, Cmd k);
    return !(e.c.op inside {OpAdd, OpDelete}) || route_nests(e, k);
  endfunction

  // Earliest cycle at which the DELETE's turn may lie. Only commands of its
  // own tenant count, because a lookup reads only its tenant's filters and
  // buckets.
  function automatic int turn_bound(Cmd k);
    int bound = 0;
    foreach (sent[i]) begin
      Cmd e = sent[i];
      if (e.id >= k.id) break;
      if (!same_tenant_before(e, k)) continue;
      if (!holds_delete(e, k)) continue;
      if (e.last_b_cycle + 1 > bound) bound = e.last_b_cycle + 1;
      if (e.c.op == OpDelete) continue;
      if (e.fw_expected && e.gap_cycle < 0) bound = cycle + 1;
      else if (e.fw_expected && e.gap_cycle + 1 > bound) bound = e.gap_cycle + 1;
    end
    return bound;
  endfunction

  // The first burst still missing its address or its data
  function automatic AxiWrite burst_for(bit address);
    AxiWrite x;
    foreach (bursts[i]) begin
      if (address ? !bursts[i].have_aw : bursts[i].beats < Beats) return bursts[i];
    end
    x = new();
    x.mask = '0;
    x.bits = '0;
    bursts.push_back(x);
    return x;
  endfunction

  // Ordering rules checked when the address is accepted, before the write can land
  function automatic void address_accepted(AxiWrite x);
    Cmd k = by_uctx.exists(x.id) ? by_uctx[x.id] : null;
    string which;
    if (k == null || !k.known || k.writes.size() == 0) return;
    if (k.writes[0].kind == WriteSpare) begin
      // Only the spare's own tenant can write its window
      check(earlier_mem_done(k, 1'b1, which), "spare written after every earlier write response of its tenant",
            $sformatf("command %0d writes spare %h while %s has writes to come", k.id,
                      k.c.spare_bucket, which));
      check(!spare_refused(k, which), "no spare written after a failure of its tenant",
            $sformatf("command %0d writes spare %h after %s failed and had not responded when it was first presented",
                      k.id, k.c.spare_bucket, which));
    end
    if (k.writes[0].kind == WriteClear && !k.fence_checked) begin
      k.fence_checked = 1'b1;
      check_fence(k);
    end
  endfunction

  // A write complete on AW and W: check it against the command's next write
  function automatic void write_complete(AxiWrite x);
    Cmd k = by_uctx.exists(x.id) ? by_uctx[x.id] : null;
    Write w;
    string which;
    writes_seen++;
    x.committed = 1'b0;
    x.commit_due = cycle + urange(0, ph.b_lat_max / 2 + 1);
    x.b_due = x.commit_due + urange(ph.b_lat_min, ph.b_lat_max);
    x.error = chance(ph.b_err_pct);
    in_memory.push_back(x);
    if (k == null || !k.known || k.writes.size() == 0) begin
      fail("write only for a command that decided one",
           $sformatf("write of %h with ID %0d, no command expects a write", x.addr, x.id));
      return;
    end
    x.owner = k;
    check(!k.write_open, "one write outstanding per context",
          $sformatf("command %0d writes before the response of its previous write", k.id));
    k.write_open = 1'b1;
    w = k.writes.pop_front();
    x.expected = w;
    k.done_writes.push_back(w);
    check(x.addr == addr_t'(w.bucket) << 6, "write address",
          $sformatf("command %0d %s: address %h, expected %h", k.id, w.kind.name(), x.addr,
                    addr_t'(w.bucket) << 6));
    check(x.mask == w.mask, "write strobes",
          $sformatf("command %0d %s: strobes %h, expected %h", k.id, w.kind.name(), x.mask, w.mask));
    begin
      bit same = 1'b1;
      for (int n = 0; n < BucketBytes; n++) begin
        if (w.mask[n] && x.bits[8*n+:8] !== w.bits[8*n+:8]) same = 1'b0;
      end
      check(same, "write data",
            $sformatf("command %0d %s at %h: data %h, expected %h (strobes %h)", k.id, w.kind.name(),
                      x.addr, x.bits, w.bits, w.mask));
    end

    // Publishing order
    if (k.first_write_cycle < 0) k.first_write_cycle = cycle;
    if (w.kind == WriteSetValid) begin
      bit entry_acked = 1'b0;
      foreach (k.done_writes[i]) begin
        if (k.done_writes[i].kind == WriteEntry && k.done_writes[i] != w) entry_acked = 1'b1;
      end
      check(entry_acked, "valid bit set only after the entry write response",
            $sformatf("command %0d sets the valid bit of entry %0d first", k.id, w.entry));
    end
    if (w.kind == WriteLink) begin
      check(k.done_writes.size() >= 2 && k.done_writes[0].kind == WriteSpare,
            "link only after the spare write response",
            $sformatf("command %0d links spare %h before it was written", k.id, k.c.spare_bucket));
    end
  endfunction

  // Ordering faults are collected first, so that the checker can be tried
  // on made-up histories as well as on the engine
  typedef struct {
    string name;
    string detail;
  } problem_t;

  function automatic void report(string name, problem_t problems[$]);
    if (problems.size() == 0) check(1'b1, name, "");
    foreach (problems[i]) fail(problems[i].name, problems[i].detail);
  endfunction

  // DELETE fence: earlier FILTER_WRITEs and EPOCH_SWITCHes of the tenant and
  // earlier ADDs of a nesting route done and their filter words written, an
  // earlier DELETE of a nesting route done, earlier lookups of the tenant
  // decided
  function automatic void fence_problems(Cmd k, ref problem_t problems[$]);
    int bound = turn_bound(k);
    problems.delete();
    foreach (sent[i]) begin
      Cmd e = sent[i];
      if (e.id >= k.id) break;
      if (!same_tenant_before(e, k)) continue;
      if (!holds_delete(e, k)) continue;
      if (!e.mem_done) begin
        problems.push_back('{"DELETE after its turn",
            $sformatf("command %0d clears a valid bit while command %0d of tenant %0d has writes to come",
                      k.id, e.id, k.c.tenant)});
      end else if (e.c.op != OpDelete && e.fw_expected && !e.fw_done) begin
        problems.push_back('{"DELETE after its turn",
            $sformatf("command %0d clears a valid bit before the filter word of command %0d of tenant %0d",
                      k.id, e.id, k.c.tenant)});
      end
    end
    for (int l = 0; l < LookupCtx; l++) begin
      if (lk_busy[l] && lk_tenant[l] == int'(k.c.tenant) && lk_adm_cycle[l] < bound) begin
        problems.push_back('{"no DELETE write while an earlier lookup is undecided",
            $sformatf("command %0d writes; lookup context %0d of tenant %0d admitted in cycle %0d, turn no earlier than %0d, undecided",
                      k.id, l, k.c.tenant, lk_adm_cycle[l], bound)});
      end
    end
  endfunction

  function automatic void check_fence(Cmd k);
    problem_t problems[$];
    deletes_fenced++;
    fence_problems(k, problems);
    report("DELETE after its turn", problems);
  endfunction

  // Write response delivered to the engine
  function automatic void write_response(AxiWrite x);
    Cmd k = x.owner;
    if (k == null) return;
    k.write_open = 1'b0;
    if (x.error) begin
      k.status = UpdErrWriteResp;
      k.step = x.expected.step;
      k.writes.delete();
      k.fw_expected = 1'b0;
    end
    if (k.writes.size() == 0) begin
      k.mem_done = 1'b1;
      k.last_b_cycle = cycle;
      release_uctx(k);
    end
  endfunction

  // Words of different tenants may pass each other, so a filter write is
  // matched by its contents among the commands that wait for one
  function automatic Cmd filter_owner(filter_write_t f);
    Cmd first = null;
    foreach (sent[i]) begin
      Cmd k = sent[i];
      if (!k.fw_expected || k.fw_done) continue;
      if (f.bank == k.c.filter_bank && f.word == k.c.filter_word && f.data == k.c.filter_data) begin
        return k;
      end
      if (first == null) first = k;
    end
    return first;
  endfunction

  // Filter word after the bucket writes of its command and of every earlier
  // command of the tenant, and after the earlier filter words of the tenant
  function automatic void filter_problems(Cmd k, ref problem_t problems[$]);
    problems.delete();
    if (!k.known || !k.mem_done) begin
      problems.push_back('{"filter word after the write responses of its tenant",
          $sformatf("command %0d writes its filter word while its own writes are open", k.id)});
    end
    foreach (sent[i]) begin
      Cmd e = sent[i];
      if (e.id >= k.id) break;
      if (!same_tenant_before(e, k)) continue;
      if (!e.mem_done) begin
        problems.push_back('{"filter word after the write responses of its tenant",
            $sformatf("command %0d writes its filter word while command %0d of tenant %0d has writes to come",
                      k.id, e.id, k.c.tenant)});
      end else if (e.fw_expected && !e.fw_done) begin
        problems.push_back('{"filter words of a tenant in command order",
            $sformatf("command %0d writes its filter word before that of command %0d of tenant %0d",
                      k.id, e.id, k.c.tenant)});
      end
    end
  endfunction

  // Filter write handshake
  function automatic void filter_write(filter_write_t f);
    Cmd k = filter_owner(f);
    problem_t problems[$];
    filter_writes++;
    if (k == null) begin
      fail("filter write only for a command that succeeded",
           $sformatf("filter write bank %0d word %0d, none expected", f.bank, f.word));
      return;
    end
    filter_problems(k, problems);
    report("filter word after the write responses of its tenant", problems);
    check(f.bank == k.c.filter_bank && f.word == k.c.filter_word && f.data == k.c.filter_data,
          "filter write content",
          $sformatf("command %0d: bank %0d word %0d data %h, expected %0d %0d %h", k.id, f.bank,
                    f.word, f.data, k.c.filter_bank, k.c.filter_word, k.c.filter_data));
    k.fw_done = 1'b1;
    k.fw_cycle = cycle;
    gap_due = cycle + 2;
  endfunction

  function automatic string key_text(update_cmd_t c);
    return $sformatf("%0d/%0d/%0d/%h", c.tenant, c.family, c.length, c.prefix);
  endfunction

  // Chains in memory, keys to next hops
  function automatic void chain_of(bucket_idx_t p, bit family, ref int unsigned found[string]);
    bucket_bits_t b = read_image(mem, p);
    found.delete();
    for (int pass = 0; pass < 2; pass++) begin
      for (int e = 0; e < entry_count(family); e++) begin
        if (entry_valid(b, e)) begin
          int off = entry_offset(family, e);
          update_cmd_t c = '0;
          if (family) begin
            v6_entry_t s = v6_entry_t'(b[8*off+:192]);
            c.prefix = s.prefix;
            c.length = s.length;
            c.tenant = s.tenant;
            c.family = family_e'(1);
            found[key_text(c)] = int'(s.nexthop);
          end else begin
            v4_entry_t s = v4_entry_t'(b[8*off+:96]);
            c.prefix = {s.prefix, 96'b0};
            c.length = s.length;
            c.tenant = s.tenant;
            c.family = family_e'(0);
            found[key_text(c)] = int'(s.nexthop);
          end
        end
      end
      if (pass == 0) begin
        if (!header_of(b).overflow_valid) break;
        b = read_image(mem, header_of(b).overflow_ptr);
      end
    end
  endfunction

  function automatic bit same_chain(int unsigned a[string], int unsigned b[string]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[key]) if (!b.exists(key) || b[key] != a[key]) return 1'b0;
    return 1'b1;
  endfunction

  // After a response, the primary's chain against the simple model
  function automatic void check_chain(Cmd k);
    int unsigned found[string];
    string key = key_text(k.c);
    if (!(k.c.op inside {OpAdd, OpDelete}) || !k.needs_reads) return;
    if (!model_nexthop.exists(k.c.bucket)) begin
      int unsigned empty[string];
      model_nexthop[k.c.bucket] = empty;
    end
    if (k.status == UpdOk) begin
      if (k.c.op == OpAdd) model_nexthop[k.c.bucket][key] = int'(k.c.nexthop);
      else model_nexthop[k.c.bucket].delete(key);
    end
    // A failed write leaves the chain partly changed: take it from memory
    // once no other command on the bucket is open
    if (k.status == UpdErrWriteResp) chain_dirty[k.c.bucket] = 1'b1;
    foreach (unanswered[i]) if (unanswered[i] != k && unanswered[i].c.bucket == k.c.bucket) return;
    chain_of(k.c.bucket, k.c.family, found);
    if (chain_dirty.exists(k.c.bucket)) begin
      model_nexthop[k.c.bucket] = found;
      chain_dirty.delete(k.c.bucket);
      return;
    end
    check(same_chain(found, model_nexthop[k.c.bucket]), "bucket chain matches the command history",
          $sformatf("after command %0d on bucket %h: memory holds %p, expected %p", k.id,
                    k.c.bucket, found, model_nexthop[k.c.bucket]));
  endfunction

  // A spare ADD that the spare refusal will refuse, known once every earlier
  // command of its tenant has had its last write response: it writes
  // nothing and leaves its context before its response, which then checks
  // the status. Commands are taken in order, so an earlier refusal counts.
  function automatic void predict_refusals();
    string which;
    foreach (unanswered[i]) begin
      Cmd k = unanswered[i];
      if (!k.known || k.status != UpdOk || k.writes.size() == 0 || k.writes[0].kind != WriteSpare ||
          k.done_writes.size() > 0 || k.write_open) begin
        continue;
      end
      if (!earlier_mem_done(k, 1'b1, which) || !spare_refused(k, which)) continue;
      k.status = UpdErrSpare;
      k.step = UpdStepSpareWrite;
      k.writes.delete();
      k.mem_done = 1'b1;
      k.fw_expected = 1'b0;
      k.spare_back = k.c.spare_valid;
      k.refused_early = 1'b1;
      release_uctx(k);
    end
  endfunction

  // Response handshake
  function automatic void response(update_rsp_t r);
    Cmd k;
    responses++;
    if (unanswered.size() == 0) begin
      fail("response only for a command", $sformatf("response tag %h with no command open", r.tag));
      return;
    end
    k = unanswered.pop_front();
    k.responded = 1'b1;
    k.rsp_cycle = cycle;
    // A spare ADD refused at its turn makes no write
    if (r.status == UpdErrSpare && r.step == UpdStepSpareWrite && k.known && k.status == UpdOk &&
        k.writes.size() > 0 && k.writes[0].kind == WriteSpare && k.done_writes.size() == 0) begin
      string which;
      check(spare_refused(k, which), "spare ADD refused only after a failure of its tenant",
            $sformatf("command %0d refused with no failure of tenant %0d open when it was first presented",
                      k.id, k.c.tenant));
      k.status = UpdErrSpare;
      k.step = UpdStepSpareWrite;
      k.writes.delete();
      k.mem_done = 1'b1;
      k.fw_expected = 1'b0;
      k.spare_back = k.c.spare_valid;
    end
    if (k.refused_early) begin
      check(r.status == UpdErrSpare && r.step == UpdStepSpareWrite, "spare ADD refused after a failure of its tenant",
            $sformatf("command %0d: response %s %s, expected UpdErrSpare at the spare write", k.id,
                      r.status.name(), r.step.name()));
    end
    check(k.known && k.mem_done, "response after the command's last write response",
          $sformatf("command %0d answered before it finished (known %0b, writes done %0b)", k.id,
                    k.known, k.mem_done));
    check(!k.fw_expected || k.fw_done, "response after the filter word",
          $sformatf("command %0d answered before its filter write", k.id));
    if (k.c.op == OpEpochSwitch && k.status == UpdOk && int'(k.c.tenant) < T) begin
      check(k.epoch_answered, "switch answered by the register file first",
            $sformatf("command %0d answered before the switch response", k.id));
    end
    check(r.tag == k.c.tag && r.tenant == k.c.tenant && r.status == k.status && r.step == k.step
          && r.reserved == '0, "response in order with status and step",
          $sformatf("command %0d (%s %s): response tag %h tenant %0d %s %s, expected tag %h tenant %0d %s %s",
                    k.id, k.c.op.name(), key_text(k.c), r.tag, r.tenant, r.status.name(),
                    r.step.name(), k.c.tag, k.c.tenant, k.status.name(), k.step.name()));
    if (k.status != UpdOk) err_responses.push_back(int'(k.c.tenant));
    if (k.spare_back) spare_pool[k.c.tenant][k.c.family].push_back(k.c.spare_bucket);
    check_chain(k);
    release_uctx(k);
  endfunction

  // Drive: inputs of this cycle
  task automatic drive();
    int pick;

    // Command stream, held until ready
    if (!cmd_held) begin
      cmd_valid = 1'b0;
      cmd_data = update_cmd_t'({12{rand32()}});
      if (pending_send.size() > 0 && chance(ph.cmd_pct)) begin
        cmd_valid = 1'b1;
        cmd_data = pending_send[0].c;
        if (pending_send[0].present_cycle < 0) pending_send[0].present_cycle = cycle;
      end
    end

    rsp_ready = chance(ph.rsp_ready_pct);
    rd_ready = chance(ph.rd_ready_pct);
    fw_ready = chance(ph.fw_ready_pct);
    awready = chance(ph.aw_ready_pct);
    wready = chance(ph.w_ready_pct);

    // Read data, one a cycle, in any order once due
    data_valid = 1'b0;
    data = '0;
    pick = -1;
    foreach (read_rets[i]) begin
      if (read_rets[i].due <= cycle && (pick < 0 || chance(30))) pick = i;
    end
    if (pick >= 0) begin
      read_ret_t r = read_rets[pick];
      update_data_t d;
      read_rets.delete(pick);
      read_return(r, d);
      data_valid = 1'b1;
      data = d;
    end

    // Writes land in memory, then their responses leave in any order
    foreach (in_memory[i]) begin
      AxiWrite x = in_memory[i];
      if (!x.committed && x.commit_due <= cycle) begin
        x.committed = 1'b1;
        if (!x.error) begin
          bucket_idx_t b = bucket_idx_t'(x.addr >> 6);
          mem[b] = apply_write(read_image(mem, b), x.mask, x.bits);
        end
        b_wait.push_back(x);
      end
    end
    for (int i = in_memory.size() - 1; i >= 0; i--) if (in_memory[i].committed) in_memory.delete(i);
    if (b_head == null) begin
      pick = -1;
      foreach (b_wait[i]) begin
        if (b_wait[i].b_due <= cycle && (pick < 0 || chance(40))) pick = i;
      end
      if (pick >= 0) begin
        b_head = b_wait[pick];
        b_wait.delete(pick);
      end
    end
    bvalid = b_head != null;
    bid = (b_head != null) ? uctx_t'(b_head.id) : uctx_t'(rand32());
    bresp = (b_head != null && b_head.error) ? 2'b10 : 2'b00;

    // Lookups admitted and decided; a gap follows every filter write
    adm_valid = 1'b0;
    adm = '0;
    decision_valid = 1'b0;
    decision = '0;
    for (int l = 0; l < LookupCtx; l++) begin
      if (lk_busy[l] && lk_decide_at[l] <= cycle) begin
        decision_valid = 1'b1;
        decision.ctx = ctx_t'(l * (C / LookupCtx));
        decision.status = StatusHit;
        lk_busy[l] = 1'b0;
        lk_free_at[l] = cycle + urange(3, 12);
        break;
      end
    end
    if (cycle != gap_due && chance(ph.adm_pct)) begin
      pick = -1;
      // A context returns to admission only after its result has left
      for (int l = 0; l < LookupCtx; l++) begin
        if (!lk_busy[l] && lk_free_at[l] <= cycle && (pick < 0 || chance(30))) pick = l;
      end
      if (pick >= 0) begin
        lk_busy[pick] = 1'b1;
        lk_tenant[pick] = urange(0, T - 1);
        lk_adm_cycle[pick] = cycle;
        lk_decide_at[pick] = cycle + urange(ph.dec_min, ph.dec_max);
        adm_valid = 1'b1;
        adm.ctx = ctx_t'(pick * (C / LookupCtx));
        adm.tenant = tenant_t'(lk_tenant[pick]);
        adm.enabled = 1'b1;
        adm.key = {rand64(), rand64()};
      end
    end

    // Epoch switch answered after a delay
    epoch_rsp_valid = 1'b0;
    epoch_rsp_status = UpdOk;
    if (epoch_pending && epoch_due <= cycle) begin
      Cmd k = null;
      foreach (unanswered[i]) begin
        if (unanswered[i].c.op == OpEpochSwitch && unanswered[i].epoch_requested &&
            !unanswered[i].epoch_answered) begin
          k = unanswered[i];
          break;
        end
      end
      epoch_rsp_valid = 1'b1;
      pick = urange(0, 99);
      epoch_rsp_status = (pick < ph.epoch_ok_pct) ? UpdOk :
                         (pick < (ph.epoch_ok_pct + 100) / 2) ? UpdErrDrainBusy : UpdErrConfig;
      epoch_pending = 1'b0;
      if (k != null) begin
        k.epoch_answered = 1'b1;
        k.epoch_cycle = cycle;
        k.status = epoch_rsp_status;
        k.step = (epoch_rsp_status == UpdOk) ? UpdStepNone : UpdStepSwitch;
        k.known = 1'b1;
      end
    end
  endtask

  // Sample: handshakes of this cycle
  task automatic sample();
    string which;

    predict_refusals();

    if (trace) begin
      $display("[%0d] cmd %0b/%0b rsp %0b/%0b rd %0b/%0b uctx %0d bucket %h data %0b uctx %0d | aw %0b/%0b id %0d %h w %0b/%0b b %0b id %0d | fw %0b/%0b epoch %0b",
               cycle, cmd_valid, cmd_ready, rsp_valid, rsp_ready, rd_valid, rd_ready, rd.uctx,
               rd.bucket, data_valid, data.uctx, awvalid, awready, awid, awaddr, wvalid, wready,
               bvalid, bid, fw_valid, fw_ready, epoch_req_valid);
    end

    // Command handshake
    if (cmd_valid && cmd_ready) begin
      Cmd k = pending_send.pop_front();
      accept_cmd(k);
      cmd_held = 1'b0;
    end else begin
      cmd_held = cmd_valid;
      if (cmd_valid) cmd_stall_cycles++;
    end

    // Write response first: a context freed by it may be reused in this cycle
    if (bvalid) check(bready === 1'b1, "BREADY high after reset", "BREADY low");
    if (bvalid && bready) begin
      write_response(b_head);
      b_head = null;
    end

    if (rd_valid && rd_ready) read_request(rd);

    // AW and W pair up in order: the n-th address with the n-th data burst
    if (awvalid && awready) begin
      AxiWrite x = burst_for(1'b1);
      x.have_aw = 1'b1;
      x.id = int'(awid);
      x.addr = awaddr;
      check(awaddr[5:0] == '0, "write address bucket aligned", $sformatf("AWADDR %h", awaddr));
      address_accepted(x);
    end
    if (wvalid && wready) begin
      AxiWrite x = burst_for(1'b0);
      for (int n = 0; n < StrbW; n++) begin
        x.mask[x.beats * BeatBytes + n] = wstrb[n];
        x.bits[8*(x.beats * BeatBytes + n)+:8] = wdata[8*n+:8];
      end
      x.beats++;
      check(wlast == (x.beats == Beats), "WLAST on the last beat",
            $sformatf("beat %0d of %0d with WLAST %0b", x.beats, Beats, wlast));
    end
    while (bursts.size() > 0 && bursts[0].have_aw && bursts[0].beats == Beats) begin
      write_complete(bursts.pop_front());
    end

    if (fw_valid && fw_ready) filter_write(fw);

    // Epoch switch request, held until the response and dropped after it
    if (epoch_req_valid && !epoch_rsp_valid) begin
      Cmd k = null;
      foreach (unanswered[i]) begin
        if (unanswered[i].c.op == OpEpochSwitch && !unanswered[i].epoch_answered) begin
          k = unanswered[i];
          break;
        end
      end
      if (k == null || !k.accepted) begin
        fail("switch request only for an EPOCH_SWITCH",
             $sformatf("switch request for tenant %0d with none open", epoch_req_tenant));
      end else if (!k.epoch_requested) begin
        k.epoch_requested = 1'b1;
        epoch_req_cycle = cycle;
        epoch_req_seen = epoch_req_tenant;
        epoch_pending = 1'b1;
        epoch_due = cycle + urange(1, 12);
        check(epoch_req_tenant == k.c.tenant, "switch request names the tenant",
              $sformatf("command %0d: request for tenant %0d, expected %0d", k.id,
                        epoch_req_tenant, k.c.tenant));
        check(earlier_mem_done(k, 1'b0, which), "switch at its retirement turn",
              $sformatf("command %0d requests the switch while %s has writes to come", k.id, which));
        foreach (sent[i]) begin
          if (sent[i].id >= k.id) break;
          if (sent[i].fw_expected && !sent[i].fw_done) begin
            fail("switch at its retirement turn",
                 $sformatf("command %0d requests the switch before the filter word of command %0d",
                           k.id, sent[i].id));
          end
        end
      end else begin
        check(epoch_req_tenant == epoch_req_seen, "switch request held steady",
              "switch request changed before the response");
      end
    end
    if (update_err.valid) err_pulses.push_back(int'(update_err.tenant));

    // First cycle without an admission after each filter write
    if (!adm_valid) begin
      foreach (sent[i]) begin
        if (sent[i].fw_done && sent[i].gap_cycle < 0 && cycle > sent[i].fw_cycle) begin
          sent[i].gap_cycle = cycle;
        end
      end
    end

    // Response handshake
    if (rsp_valid && rsp_ready) response(rsp_data);
  endtask

  // Wait until every command has its response
  task automatic drain(string label);
    int start = cycle;
    bit stuck;
    if (hung) begin
      pending_send.delete();
      return;
    end
    while ((pending_send.size() > 0 || unanswered.size() > 0) && cycle - start < DrainLimit) step();
    stuck = pending_send.size() > 0 || unanswered.size() > 0;
    // An engine that took nothing since the last drain ends the run
    hung = stuck && responses == responses_at_drain;
    responses_at_drain = responses;
    check(pending_send.size() == 0 && unanswered.size() == 0, "every command answered",
          $sformatf("%s: %0d commands not accepted, %0d without response after %0d cycles", label,
                    pending_send.size(), unanswered.size(), DrainLimit));
    if (unanswered.size() > 0) begin
      Cmd k = unanswered[0];
      $display("  oldest open: command %0d %s %s known %0b reads %0b/%0b writes left %0d open %0b fw %0b/%0b",
               k.id, k.c.op.name(), key_text(k.c), k.known, k.primary_requested, k.primary_served,
               k.writes.size(), k.write_open, k.fw_expected, k.fw_done);
    end
    // The next phase starts from a reset, so that one fault does not hide the rest
    if (stuck) reset_due = 1'b1;
    repeat (50) step();
    check(!rsp_valid && !rd_valid && !awvalid && !wvalid && !fw_valid && !epoch_req_valid,
          "engine idle after the drain", $sformatf("%s: a valid output is high", label));
    pending_send.delete();
    unanswered.delete();
    sent.delete();
    by_uctx.delete();
  endtask

  // Run until the oldest command has made a number of writes
  task automatic wait_writes(int count);
    int start = cycle;
    while (!hung && (pending_send.size() > 0 ||
                     (unanswered.size() > 0 && unanswered[0].done_writes.size() < count))) begin
      step();
      if (cycle - start >= DrainLimit) begin
        fail("every command answered", $sformatf("command stuck before write %0d", count));
        hung = 1'b1;
      end
    end
  endtask

  // Send one command and wait for all answers
  task automatic send_wait(update_cmd_t c, string label);
    queue_cmd(make_cmd(c));
    drain(label);
  endtask

  // A directed command whose intake status is known beforehand
  task automatic send_expect(update_cmd_t c, update_status_e status, string label);
    update_status_e reference = intake_status(c);
    check(reference == status, "directed command set up as intended",
          $sformatf("%s: reference status %s, meant %s", label, reference.name(), status.name()));
    send_wait(c, label);
  endtask

  // +phase=NAME[+NAME...] runs the phases named
  function automatic bit phase_on(string name);
    string list;
    int start = 0;
    if (!$value$plusargs("phase=%s", list)) return 1'b1;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == "+") begin
        if (list.substr(start, i - 1) == name) return 1'b1;
        start = i + 1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit same_list(int a[$], int b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic finish();
    string name = Name;
    void'($value$plusargs("name=%s", name));
    check(same_list(err_pulses, err_responses), "one error pulse per failed command",
          $sformatf("error pulses for tenants %p, failed commands of tenants %p", err_pulses,
                    err_responses));
    $display("responses %0d, reads %0d, writes %0d, filter writes %0d, fenced DELETEs %0d, command stall cycles %0d",
             responses, reads_seen, writes_seen, filter_writes, deletes_fenced, cmd_stall_cycles);
    close_checks(name);
  endtask

  function automatic phase_t quiet_phase();
    return '{rd_ready_pct: 100, rd_lat_min: 4, rd_lat_max: 20, rd_err_pct: 0, aw_ready_pct: 100,
             w_ready_pct: 100, b_lat_min: 2, b_lat_max: 10, b_err_pct: 0, fw_ready_pct: 100,
             rsp_ready_pct: 100, adm_pct: 0, dec_min: 1, dec_max: 10, cmd_pct: 100,
             spare_pct: 0, filter_pct: 0, bad_pct: 0, epoch_pct: 0, epoch_ok_pct: 100};
  endfunction

  function automatic update_cmd_t key_cmd(int t, int f, int h, int k, update_op_e op);
    update_cmd_t c = keys[t][f][h][k];
    c.op = op;
    c.nexthop = nexthop_t'(rand32());
    return c;
  endfunction

  // Directed: insert, rewrite, fill, spare, overflow insert and delete, unlink
  task automatic directed_basic();
    for (int f = 0; f < 2; f++) begin
      int n = entry_count(f);
      update_cmd_t c;
      for (int k = 0; k < n; k++) send_wait(key_cmd(0, f, 0, k, OpAdd), "fill");
      send_wait(key_cmd(0, f, 0, 0, OpAdd), "next hop");
      c = key_cmd(0, f, 0, n, OpAdd);
      send_wait(c, "full");
      c.spare_valid = 1'b1;
      c.spare_bucket = spare_bucket(0, f, 0);
      add_filter(c);
      send_wait(c, "spare");
      send_wait(key_cmd(0, f, 0, n + 1, OpAdd), "overflow insert");
      send_wait(key_cmd(0, f, 0, n + 1, OpAdd), "overflow next hop");
      send_wait(key_cmd(0, f, 0, n, OpDelete), "overflow delete");
      send_wait(key_cmd(0, f, 0, n, OpDelete), "not found");
      c = key_cmd(0, f, 0, n + 1, OpDelete);
      add_filter(c);
      send_wait(c, "unlink");
      send_wait(key_cmd(0, f, 0, 1, OpDelete), "primary delete");
      send_wait(key_cmd(0, f, 0, 1, OpAdd), "reuse deleted entry");
      for (int k = 0; k < n; k++) send_wait(key_cmd(0, f, 0, k, OpDelete), "empty");
    end
    for (int f = 0; f < 2; f++) set_bucket(spare_bucket(0, f, 0), empty_bucket(f), f);
  endtask

  // Directed: every check, one command each
  task automatic directed_checks();
    update_cmd_t base = key_cmd(1 % T, 0, 1, 0, OpAdd);
    update_cmd_t c;
    int t = 1 % T;

    c = base;
    c.op = update_op_e'(0);
    send_wait(c, "opcode 0");
    c.op = update_op_e'(5);
    send_wait(c, "opcode 5");
    c.op = update_op_e'(15);
    send_wait(c, "opcode 15");
    if (T < MaxTenants) begin
      c = base;
      c.tenant = tenant_t'(T);
      send_wait(c, "tenant");
      c.op = OpEpochSwitch;
      send_wait(c, "switch tenant");
    end
    c = base;
    c.length = 8'd33;
    send_wait(c, "IPv4 length");
    c = key_cmd(t, 1, 1, 0, OpDelete);
    c.length = 8'd129;
    send_wait(c, "IPv6 length");
    c = base;
    c.bucket = bucket_idx_t'(window_base((t + 1) % T) >> 6);
    if (T == 1) c.bucket = '1;
    send_wait(c, "window");
    c = base;
    c.length = 8'd40;
    c.bucket = '1;
    send_wait(c, "config before window");
    c = base;
    c.spare_valid = 1'b1;
    c.spare_bucket = '1;
    send_wait(c, "spare outside window");
    for (int b = 0; b < 2; b++) begin
      for (int f = 0; f < 2; f++) begin
        c = base;
        c.spare_valid = 1'b1;
        c.spare_bucket = table_bucket(t, b, f, 900);
        send_wait(c, "spare inside a table");
      end
    end
    c = base;
    c.op = OpFilterWrite;
    add_filter(c);
    c.filter_word = bank_cfg[t][0].family[1].region_base + 5;
    send_expect(c, UpdErrFilterRegion, "filter in the other family's region");
    c.filter_word = bank_cfg[(t + 1) % T][0].family[0].region_base + 5;
    send_expect(c, UpdErrFilterRegion, "filter in another tenant's region");
    c.filter_word = bank_cfg[t][1].family[0].region_base + 5;
    send_wait(c, "filter in the shadow region");
    if (NB < MaxBanks) begin
      c.filter_bank = slot_t'(NB);
      send_wait(c, "filter bank");
    end
    c = base;
    add_filter(c);
    c.filter_word = 12'd1023;
    c.spare_valid = 1'b1;
    c.spare_bucket = '1;
    send_wait(c, "spare before filter region");
    c = base;
    c.op = OpDelete;
    add_filter(c);
    c.filter_bank = slot_t'(NB - 1);
    send_wait(c, "DELETE with a filter word");
    directed_isolation(t);
  endtask

  // Directed: a filter word inside the tenant's own region that another
  // tenant's region also covers, and commands of a disabled tenant
  task automatic directed_isolation(int t);
    int other = (t + 1) % T;
    family_cfg_t saved = bank_cfg[other][1].family[1];
    update_cmd_t c;

    if (T == 1) return;

    // The other tenant's shadow IPv6 region laid over our active IPv4 one
    bank_cfg[other][1].family[1].region_base = bank_cfg[t][0].family[0].region_base;
    bank_cfg[other][1].family[1].region_mask = bank_cfg[t][0].family[0].region_mask;
    bank_cfg[other][1].family[1].slot_valid = '0;
    bank_cfg[other][1].family[1].slot_valid[0] = 1'b1;
    c = key_cmd(t, 0, 1, 0, OpFilterWrite);
    add_filter(c);
    c.filter_word = bank_cfg[t][0].family[0].region_base + 9;
    send_expect(c, UpdErrFilterRegion, "filter in a counting region of another tenant");
    c.op = OpAdd;
    send_expect(c, UpdErrFilterRegion, "ADD with a filter word in another tenant's region");

    // Without a valid slot that region no longer counts
    bank_cfg[other][1].family[1].slot_valid = '0;
    c.op = OpFilterWrite;
    send_expect(c, UpdOk, "filter over an unused region of another tenant");
    bank_cfg[other][1].family[1] = saved;

    // Only ADD and DELETE need the tenant enabled
    tenant_cfg[t].enable = 1'b0;
    send_expect(key_cmd(t, 0, 1, 0, OpAdd), UpdErrWindow, "ADD of a disabled tenant");
    c = key_cmd(t, 1, 1, 0, OpDelete);
    c.length = 8'd129;
    send_expect(c, UpdErrWindow, "disabled tenant before length");
    c = key_cmd(t, 0, 1, 0, OpAdd);
    c.op = update_op_e'(0);
    send_expect(c, UpdErrOpcode, "opcode before disabled tenant");
    c = key_cmd(t, 0, 1, 0, OpFilterWrite);
    add_filter(c);
    send_expect(c, UpdOk, "filter word of a disabled tenant");
    c = '0;
    c.op = OpEpochSwitch;
    c.tenant = tenant_t'(t);
    send_wait(c, "switch of a disabled tenant");
    tenant_cfg[t].enable = 1'b1;
  endtask

  // Directed: entries with a clear valid bit but a length other than 255 are not free
  task automatic directed_free_length();
    int t = 2 % T;
    for (int f = 0; f < 2; f++) begin
      bucket_idx_t b = hot[t][f][2];
      bucket_bits_t image = empty_bucket(f);
      update_cmd_t c = key_cmd(t, f, 2, 0, OpAdd);
      update_cmd_t present = key_cmd(t, f, 2, 1, OpAdd);
      // Entry 0 valid, the others zero
      image = with_entry(image, f, 0, entry_bits(present));
      image[0] = 1'b1;
      for (int e = 1; e < entry_count(f); e++) image[8*length_byte(f, e)+:8] = 8'd0;
      set_bucket(b, image, f);
      if (model_nexthop.exists(b)) model_nexthop.delete(b);
      model_nexthop[b][key_text(present)] = int'(present.nexthop);
      send_wait(c, "zero entry not free");
      image[8*length_byte(f, entry_count(f) - 1)+:8] = LenUnused;
      set_bucket(b, image, f);
      send_wait(c, "length 255 free");
      set_bucket(b, empty_bucket(f), f);
      if (model_nexthop.exists(b)) model_nexthop.delete(b);
    end
  endtask

  // Directed: overflow pointer outside the window, read errors, write errors at each step
  task automatic directed_errors();
    int t = 3 % T;
    int f = 0;
    bucket_idx_t b = hot[t][f][1];
    bucket_bits_t image = empty_bucket(f);
    bucket_header_t h = '0;
    update_cmd_t c;

    h.overflow_valid = 1'b1;
    h.overflow_ptr = '1;
    image[63:0] = h;
    set_bucket(b, image, f);
    if (model_nexthop.exists(b)) model_nexthop.delete(b);
    send_wait(key_cmd(t, f, 1, 0, OpAdd), "overflow outside window");
    set_bucket(b, empty_bucket(f), f);

    ph.rd_err_pct = 100;
    send_wait(key_cmd(t, f, 1, 0, OpAdd), "primary read error");
    ph.rd_err_pct = 0;

    // A write error at each step of an ADD and a DELETE
    for (int s = 0; s < 3; s++) begin
      c = key_cmd(t, f, 1, 0, OpAdd);
      add_filter(c);
      queue_cmd(make_cmd(c));
      ph.b_err_pct = 0;
      wait_writes(s);
      ph.b_err_pct = 100;
      drain("write error");
      ph.b_err_pct = 0;
      chain_resync(b, f);
    end
    send_wait(key_cmd(t, f, 1, 0, OpAdd), "add after errors");
    for (int s = 0; s < 2; s++) begin
      c = key_cmd(t, f, 1, 0, OpDelete);
      queue_cmd(make_cmd(c));
      ph.b_err_pct = 0;
      wait_writes(s);
      ph.b_err_pct = 100;
      drain("delete write error");
      ph.b_err_pct = 0;
      chain_resync(b, f);
    end
    set_bucket(b, empty_bucket(f), f);
    if (model_nexthop.exists(b)) model_nexthop.delete(b);
  endtask

  function automatic void chain_resync(bucket_idx_t b, bit f);
    int unsigned found[string];
    chain_of(b, f, found);
    model_nexthop[b] = found;
    shadow = mem;
  endfunction

  // Directed: a DELETE empties an overflow bucket, the next ADD takes it as a spare
  task automatic directed_spare_reuse();
    int t = 0;
    int f = 1;
    int n = entry_count(f);
    update_cmd_t c;
    phase_t saved = ph;
    for (int k = 0; k < n; k++) send_wait(key_cmd(t, f, 1, k, OpAdd), "fill first");
    for (int k = 0; k < n; k++) send_wait(key_cmd(t, f, 2, k, OpAdd), "fill second");
    c = key_cmd(t, f, 1, n, OpAdd);
    c.spare_valid = 1'b1;
    c.spare_bucket = spare_bucket(t, f, 5);
    send_wait(c, "link");
    ph.b_lat_min = 150;
    ph.b_lat_max = 250;
    queue_cmd(make_cmd(key_cmd(t, f, 1, n, OpDelete)));
    c = key_cmd(t, f, 2, n, OpAdd);
    c.spare_valid = 1'b1;
    c.spare_bucket = spare_bucket(t, f, 5);
    queue_cmd(make_cmd(c));
    drain("spare reuse");
    ph = saved;
    for (int k = 0; k <= n; k++) queue_cmd(make_cmd(key_cmd(t, f, 2, k, OpDelete)));
    for (int k = 0; k < n; k++) queue_cmd(make_cmd(key_cmd(t, f, 1, k, OpDelete)));
    drain("spare reuse cleanup");
    set_bucket(spare_bucket(t, f, 5), empty_bucket(f), f);
    shadow = mem;
  endtask

  // Directed: back-to-back commands on one bucket
  task automatic directed_same_bucket();
    for (int r = 0; r < 4; r++) begin
      queue_cmd(make_cmd(key_cmd(0, 0, 2, 0, OpAdd)));
      queue_cmd(make_cmd(key_cmd(0, 0, 2, 0, OpAdd)));
      queue_cmd(make_cmd(key_cmd(0, 0, 2, 1, OpAdd)));
      queue_cmd(make_cmd(key_cmd(0, 0, 2, 0, OpDelete)));
      queue_cmd(make_cmd(key_cmd(0, 0, 2, 1, OpDelete)));
    end
    drain("same bucket");
  endtask

  // Directed: a slow head and many fast commands behind it
  task automatic directed_slow_head();
    phase_t saved = ph;
    ph.rd_lat_min = 1;
    ph.rd_lat_max = 4;
    queue_cmd(make_cmd(key_cmd(1 % T, 0, 0, 0, OpAdd)));
    // The first read is held long by its own latency
    ph.rd_lat_min = 2000;
    ph.rd_lat_max = 2000;
    wait_writes(0);
    while (!hung && read_rets.size() == 0 && unanswered.size() > 0) step();
    ph.rd_lat_min = 1;
    ph.rd_lat_max = 4;
    for (int i = 0; i < 3 * U; i++) begin
      update_cmd_t c = key_cmd(i % T, 1, i % HotBuckets, 0, OpAdd);
      if (i % 5 == 0) begin
        c.op = OpFilterWrite;
        add_filter(c);
      end
      if (i % 7 == 0) c.op = update_op_e'(9);
      queue_cmd(make_cmd(c));
    end
    drain("slow head");
    ph = saved;
    make_pools_model_sync();
  endtask

  // Directed: a DELETE is not held by a slow command of another tenant
  task automatic directed_tenant_pass();
    phase_t saved = ph;
    int slow_tenant = 1 % T;
    int tenant = 2 % T;
    int start;
    update_cmd_t c;
    Cmd slow;
    Cmd victim;

    send_wait(key_cmd(tenant, 0, 1, 0, OpAdd), "entry to delete");
    ph.rd_lat_min = 2000;
    ph.rd_lat_max = 2000;
    slow = make_cmd(key_cmd(slow_tenant, 0, 1, 0, OpAdd));
    queue_cmd(slow);
    start = cycle;
    while (!hung && !slow.primary_requested && cycle - start < DrainLimit) step();
    ph.rd_lat_min = 1;
    ph.rd_lat_max = 4;
    c = key_cmd(tenant, 0, 1, 0, OpDelete);
    add_filter(c);
    victim = make_cmd(c);
    queue_cmd(victim);
    while (!hung && victim.first_write_cycle < 0 && !slow.primary_served &&
           cycle - start < DrainLimit) begin
      step();
    end
    check(victim.first_write_cycle >= 0 && !slow.primary_served, "DELETE not held by another tenant",
          $sformatf("command %0d of tenant %0d made no write while command %0d of tenant %0d waited for its read",
                    victim.id, tenant, slow.id, slow_tenant));
    drain("tenant pass");
    ph = saved;
  endtask

  // The ordering checks on made-up histories: a fault of the tenant's own
  // commands or lookups is flagged, traffic of another tenant is not
  function automatic Cmd history_cmd(int id, int tenant, update_op_e op);
    Cmd k = new();
    k.id = id;
    k.c = '0;
    k.c.op = op;
    k.c.tenant = tenant_t'(tenant);
    k.accepted = 1'b1;
    k.known = 1'b1;
    k.needs_reads = 1'b1;
    k.mem_done = 1'b1;
    k.last_b_cycle = 100 + id;
    return k;
  endfunction

  function automatic bit flagged(problem_t problems[$], string name);
    foreach (problems[i]) if (problems[i].name == name) return 1'b1;
    return 1'b0;
  endfunction

  task automatic checker_phase();
    string turn = "DELETE after its turn";
    string undecided = "no DELETE write while an earlier lookup is undecided";
    string writes_first = "filter word after the write responses of its tenant";
    string in_order = "filter words of a tenant in command order";
    int own = 0;
    int other = 1;
    Cmd earlier;
    Cmd foreign;
    Cmd later;
    problem_t problems[$];

    cycle = 1000;

    // DELETE behind its tenant's open writes, then its filter word
    earlier = history_cmd(1, own, OpAdd);
    earlier.mem_done = 1'b0;
    earlier.last_b_cycle = -1;
    later = history_cmd(2, own, OpDelete);
    sent = '{earlier, later};
    fence_problems(later, problems);
    check(flagged(problems, turn), "checker flags a DELETE before its tenant's writes",
          "no fault for a DELETE while an earlier command of its tenant has writes to come");
    earlier.mem_done = 1'b1;
    earlier.last_b_cycle = 900;
    earlier.fw_expected = 1'b1;
    fence_problems(later, problems);
    check(flagged(problems, turn), "checker flags a DELETE before its tenant's filter word",
          "no fault for a DELETE ahead of an earlier filter word of its tenant");

    // Lookup admitted before the empty cycle after that filter word
    earlier.fw_done = 1'b1;
    earlier.fw_cycle = 950;
    earlier.gap_cycle = 952;
    lk_busy[0] = 1'b1;
    lk_tenant[0] = own;
    lk_adm_cycle[0] = 951;
    fence_problems(later, problems);
    check(flagged(problems, undecided), "checker flags a DELETE before an earlier lookup",
          "no fault for a DELETE while a lookup of its tenant from before the turn is undecided");
    lk_adm_cycle[0] = 953;
    fence_problems(later, problems);
    check(problems.size() == 0, "checker lets a DELETE pass later lookups",
          $sformatf("faults for a lookup admitted after the turn: %p", problems));

    // Another tenant's open command and lookup hold nothing
    foreign = history_cmd(0, other, OpAdd);
    foreign.mem_done = 1'b0;
    foreign.last_b_cycle = -1;
    foreign.fw_expected = 1'b1;
    lk_busy[1] = 1'b1;
    lk_tenant[1] = other;
    lk_adm_cycle[1] = 10;
    sent = '{foreign, earlier, later};
    fence_problems(later, problems);
    check(problems.size() == 0, "checker lets a DELETE pass another tenant",
          $sformatf("faults from another tenant's traffic: %p", problems));

    // An earlier DELETE or ADD with open writes holds a DELETE only when the
    // routes nest
    earlier.c.op = OpDelete;
    earlier.mem_done = 1'b0;
    earlier.c.length = 16;
    later.c.length = 24;
    later.c.prefix = earlier.c.prefix | (key_t'(1) << (KeyW - 20));
    fence_problems(later, problems);
    check(flagged(problems, turn), "checker flags a DELETE ahead of a covering DELETE",
          "no fault for a DELETE while an earlier DELETE of a covering route has writes to come");
    earlier.c.length = 24;
    later.c.length = 16;
    later.c.prefix = earlier.c.prefix;
    fence_problems(later, problems);
    check(flagged(problems, turn), "checker flags a DELETE ahead of a covered DELETE",
          "no fault for a DELETE while an earlier DELETE of a covered route has writes to come");
    earlier.c.length = 16;
    later.c.length = 24;
    later.c.prefix = earlier.c.prefix | (key_t'(1) << (KeyW - 10));
    fence_problems(later, problems);
    check(problems.size() == 0, "checker lets a DELETE pass another DELETE",
          $sformatf("faults from an earlier DELETE of a route apart: %p", problems));
    earlier.c.op = OpAdd;
    earlier.mem_done = 1'b1;
    earlier.fw_done = 1'b0;
    fence_problems(later, problems);
    check(problems.size() == 0, "checker lets a DELETE pass an ADD of a route apart",
          $sformatf("faults from an earlier ADD of a route apart: %p", problems));
    later.c.prefix = earlier.c.prefix;
    fence_problems(later, problems);
    check(flagged(problems, turn), "checker flags a DELETE ahead of a nesting ADD's filter word",
          "no fault for a DELETE ahead of the filter word of an earlier ADD of a covering route");
    earlier.fw_done = 1'b1;

    // Filter words: tenant order and bucket writes first
    earlier.fw_done = 1'b0;
    later.c.op = OpAdd;
    later.fw_expected = 1'b1;
    filter_problems(later, problems);
    check(flagged(problems, in_order), "checker flags filter words out of order",
          "no fault for a filter word ahead of an earlier one of its tenant");
    earlier.fw_expected = 1'b0;
    earlier.mem_done = 1'b0;
    filter_problems(later, problems);
    check(flagged(problems, writes_first), "checker flags a filter word before its tenant's writes",
          "no fault for a filter word while an earlier command of its tenant has writes to come");
    earlier.c.tenant = tenant_t'(other);
    filter_problems(later, problems);
    check(problems.size() == 0, "checker lets a filter word pass another tenant",
          $sformatf("faults from another tenant's commands: %p", problems));

    sent.delete();
    for (int l = 0; l < LookupCtx; l++) lk_busy[l] = 1'b0;
    cycle = 0;
  endtask

  // The generator's view and the spare pools from the memory after a drain
  function automatic void resync();
    bit linked[bucket_idx_t];
    shadow = mem;
    for (int t = 0; t < T; t++) begin
      for (int f = 0; f < 2; f++) begin
        for (int h = 0; h < HotBuckets; h++) begin
          bucket_header_t hd = header_of(read_image(mem, hot[t][f][h]));
          if (hd.overflow_valid) linked[hd.overflow_ptr] = 1'b1;
        end
      end
    end
    for (int t = 0; t < T; t++) begin
      for (int f = 0; f < 2; f++) begin
        spare_pool[t][f].delete();
        for (int i = 0; i < SparesPerTenant; i++) begin
          if (!linked.exists(spare_bucket(t, f, i))) begin
            set_bucket(spare_bucket(t, f, i), empty_bucket(f), f);
            spare_pool[t][f].push_back(spare_bucket(t, f, i));
          end
        end
      end
    end
  endfunction

  function automatic void make_pools_model_sync();
    for (int t = 0; t < T; t++) begin
      for (int f = 0; f < 2; f++) begin
        for (int h = 0; h < HotBuckets; h++) begin
          if (!model_nexthop.exists(hot[t][f][h])) begin
            int unsigned empty[string];
            model_nexthop[hot[t][f][h]] = empty;
          end
        end
      end
    end
    chain_dirty.delete();
    foreach (model_nexthop[b]) begin
      int unsigned found[string];
      chain_of(b, bucket_family.exists(b) ? bucket_family[b] : 1'b0, found);
      model_nexthop[b] = found;
    end
    shadow = mem;
  endfunction

  // Reset of the engine and its partners: every port idle in reset, and the
  // tables taken as the memory holds them
  task automatic reset_engine(string label);
    running = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    cmd_valid = 1'b1;
    data_valid = 1'b0;
    bvalid = 1'b0;
    adm_valid = 1'b0;
    decision_valid = 1'b0;
    epoch_rsp_valid = 1'b0;
    rd_ready = 1'b1;
    fw_ready = 1'b1;
    awready = 1'b1;
    wready = 1'b1;
    rsp_ready = 1'b1;
    repeat (4) begin
      @(negedge clk);
      #1;
      check(!cmd_ready && !rsp_valid && !rd_valid && !fw_valid && !awvalid && !wvalid &&
            !epoch_req_valid && !update_err.valid && !bready, "outputs low in reset",
            $sformatf("a ready or valid output is high during %s", label));
    end

    // The memory and the partners are reset too
    check(same_list(err_pulses, err_responses), "one error pulse per failed command",
          $sformatf("before the reset: pulses for %p, failed commands of %p", err_pulses,
                    err_responses));
    err_pulses.delete();
    err_responses.delete();
    pending_send.delete();
    unanswered.delete();
    sent.delete();
    by_uctx.delete();
    read_rets.delete();
    bursts.delete();
    in_memory.delete();
    b_wait.delete();
    b_head = null;
    cmd_held = 1'b0;
    epoch_pending = 1'b0;
    gap_due = -1;
    for (int l = 0; l < LookupCtx; l++) lk_busy[l] = 1'b0;
    make_pools_model_sync();
    resync();
  endtask

  // Reset in mid-traffic: every port idle in reset, a command offered in the
  // first cycle after it, and the tables as the memory holds them
  task automatic reset_phase();
    int start = cycle;
    if (hung) return;
    resync();
    while (cycle - start < 4000) begin
      if (pending_send.size() < 4) random_cmd(1'b0);
      step();
    end
    reset_engine("a reset in mid-traffic");

    // A command waits at the port from the first cycle after the reset
    random_cmd(1'b0);
    ph.cmd_pct = 100;
    rst_n = 1'b1;
    running = 1'b1;
    drain("after reset");
    ph.cmd_pct = 80;
    random_run(10000, 1'b1, "reset");
  endtask

  // Random traffic for a number of cycles, then a drain
  task automatic random_run(int cycles, bit spares, string label);
    int start = cycle;
    if (hung) return;
    resync();
    while (cycle - start < cycles) begin
      if (pending_send.size() < 4) random_cmd(spares);
      step();
    end
    drain(label);
  endtask

  // Reset after a phase that left commands stuck
  task automatic recover();
    phase_t saved = ph;
    reset_engine("the reset after a stuck drain");
    rst_n = 1'b1;
    running = 1'b1;
    reset_due = 1'b0;
    repeat (10) step();
    ph = saved;
  endtask

  initial begin
    int seed;
    phase_t p;
    string directed[$] = '{"basic", "checks", "free_length", "errors", "spare_reuse",
                           "same_bucket", "slow_head", "tenant_pass"};

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    trace = $test$plusargs("trace");
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());

    cmd_valid = 1'b0;
    cmd_data = '0;
    rsp_ready = 1'b0;
    rd_ready = 1'b0;
    data_valid = 1'b0;
    data = '0;
    fw_ready = 1'b0;
    adm_valid = 1'b0;
    adm = '0;
    decision_valid = 1'b0;
    decision = '0;
    epoch_rsp_valid = 1'b0;
    epoch_rsp_status = UpdOk;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    configure();
    make_pools();
    ph = quiet_phase();
    if (phase_on("checker")) checker_phase();

    // Reset
    repeat (5) @(negedge clk);
    check(!cmd_ready && !rsp_valid && !rd_valid && !fw_valid && !awvalid && !wvalid &&
          !epoch_req_valid && !update_err.valid && !bready, "outputs low in reset",
          "a ready or valid output is high during reset");
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    running = 1'b1;

    foreach (directed[i]) begin
      if (!phase_on(directed[i]) || hung) continue;
      if (reset_due) recover();
      case (directed[i])
        "basic": directed_basic();
        "checks": directed_checks();
        "free_length": directed_free_length();
        "errors": directed_errors();
        "spare_reuse": directed_spare_reuse();
        "same_bucket": directed_same_bucket();
        "slow_head": directed_slow_head();
        default: directed_tenant_pass();
      endcase
    end

    // Random commands with lookups, backpressure everywhere and the fence
    p = '{rd_ready_pct: 70, rd_lat_min: 10, rd_lat_max: 300, rd_err_pct: 0, aw_ready_pct: 70,
          w_ready_pct: 70, b_lat_min: 5, b_lat_max: 300, b_err_pct: 0, fw_ready_pct: 60,
          rsp_ready_pct: 70, adm_pct: 60, dec_min: 1, dec_max: 800, cmd_pct: 80, spare_pct: 60,
          filter_pct: 50, bad_pct: 3, epoch_pct: 1, epoch_ok_pct: 70};
    if (phase_on("random")) begin
      if (reset_due) recover();
      ph = p;
      random_run(60000, 1'b1, "random");
    end

    // Short latencies, so commands meet on buckets more often
    if (phase_on("dense")) begin
      if (reset_due) recover();
      ph = p;
      ph.rd_lat_max = 20;
      ph.b_lat_max = 20;
      ph.dec_max = 60;
      ph.cmd_pct = 100;
      random_run(40000, 1'b1, "dense");
    end

    // Read and write errors at random; no spares, since errors leave the
    // generator's view behind
    if (phase_on("random_errors")) begin
      if (reset_due) recover();
      ph = p;
      ph.rd_err_pct = 3;
      ph.b_err_pct = 3;
      random_run(30000, 1'b0, "random errors");
    end

    if (phase_on("reset")) begin
      if (reset_due) recover();
      ph = p;
      reset_phase();
    end

    finish();
  end

endmodule
