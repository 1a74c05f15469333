// Update contexts. Each ADD or DELETE runs on its own context from start to
// its last write response. It first waits for the earlier contexts that hold
// its primary bucket, and a DELETE also for the earlier commands of its tenant
// whose route nests with its own. It then reads the primary bucket and any
// linked overflow bucket, decides its writes from the returned data, and
// issues them one at a time, each after the previous write's response. A
// DELETE and a spare-bucket ADD wait in the context for their turn before the
// first write, and a refused spare ADD leaves from there.
module swl_update_ctx
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter int unsigned RingW = 6,
    parameter int unsigned SeqW = 7,
    parameter int unsigned FailW = 8,
    localparam int unsigned Depth = 1 << RingW,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned U = Cfg.num_uctx
) (
    input logic clk_i,
    input logic rst_ni,

    input tenant_cfg_t [T-1:0] tenant_cfg_i,

    // Start of a command on the lowest free context
    output logic free_valid_o,
    input logic start_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Status, tag and filter fields stay in the retirement queue
    input update_cmd_t start_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [RingW-1:0] start_ring_i,
    input logic [SeqW-1:0] start_seq_i,
    input logic [FailW-1:0] start_failed_i,
    input logic [U-1:0] start_lock_i,
    input logic [Depth-1:0] start_nest_i,

    // Retirement entries passing their filter step in this cycle
    input logic [Depth-1:0] filter_pass_i,

    // Contexts that hold a primary bucket, and contexts freed this cycle
    input bucket_idx_t lock_bucket_i,
    output logic [U-1:0] lock_o,
    output logic [U-1:0] release_o,

    // Bucket reads and returned data
    output logic upd_rd_valid_o,
    input logic upd_rd_ready_i,
    output update_read_t upd_rd_o,
    input logic upd_data_valid_i,
    input update_data_t upd_data_i,

    // Bucket writes and their responses
    output logic wr_valid_o,
    input logic wr_ready_i,
    output uctx_t wr_uctx_o,
    output addr_t wr_addr_o,
    output logic [BucketW-1:0] wr_data_o,
    output logic [BucketBytes-1:0] wr_strb_o,
    input logic b_valid_i,
    input uctx_t b_uctx_i,
    input logic [1:0] b_resp_i,

    // Commands finished, to the retirement queue
    output logic [2:0] done_valid_o,
    output logic [2:0][RingW-1:0] done_ring_o,
    output update_status_e [2:0] done_status_o,
    output update_step_e [2:0] done_step_o,

    // DELETEs and spare-bucket ADDs waiting for their turn, turns given and
    // spare ADDs refused
    output logic [U-1:0] turn_waiting_o,
    output logic [U-1:0] turn_delete_o,
    output tenant_t [U-1:0] turn_tenant_o,
    output logic [U-1:0][SeqW-1:0] turn_seq_o,
    output logic [U-1:0][FailW-1:0] turn_failed_o,
    output logic [U-1:0] turn_nest_clear_o,
    input logic [U-1:0] turn_go_i,
    input logic [U-1:0] turn_refuse_i
);

  `include "swl_assert.svh"

  localparam int unsigned UIdxW = $clog2(U);
  localparam int unsigned TenantIdxW = $clog2(T);
  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned EntryImageW = V6EntryBytes * 8;
  localparam int unsigned HeaderW = HeaderBytes * 8;
  localparam int unsigned RespErrBit = 1;
  localparam int unsigned V4LengthByte = 4;
  localparam int unsigned V6LengthByte = 16;

  typedef logic [UIdxW-1:0] uidx_t;
  typedef logic [RingW-1:0] ring_idx_t;
  typedef logic [V4Entries-1:0] entry_vec_t;
  typedef logic [1:0] entry_idx_t;

  typedef enum logic [3:0] {
    CtxIdle         = 4'd0,
    CtxPrimaryReq   = 4'd1,
    CtxPrimaryWait  = 4'd2,
    CtxOverflowReq  = 4'd3,
    CtxOverflowWait = 4'd4,
    CtxTurn         = 4'd5,
    CtxWriteReq     = 4'd6,
    CtxWriteWait    = 4'd7,
    CtxLockWait     = 4'd8,
    CtxRefused      = 4'd9
  } ctx_state_e;

  // Bucket writes, in the order a context issues them
  typedef enum logic [2:0] {
    WrEntry      = 3'd0,
    WrNextHop    = 3'd1,
    WrValidSet   = 3'd2,
    WrSpare      = 3'd3,
    WrLink       = 3'd4,
    WrValidClear = 3'd5,
    WrLength     = 3'd6,
    WrUnlink     = 3'd7
  } write_kind_e;

  // Command of an update context, written at start
  typedef struct packed {
    logic is_delete;
    tenant_t tenant;
    family_e family;
    key_t prefix;
    len_t length;
    nexthop_t nexthop;
    bucket_idx_t bucket;
    logic spare_valid;
    bucket_idx_t spare_bucket;
    ring_idx_t ring;
    // Push count, and failed responses seen at first presentation, for a spare
    // ADD's turn
    logic [SeqW-1:0] seq;
    logic [FailW-1:0] failed;
  } cmd_rec_t;

  // Progress of an update context
  typedef struct packed {
    ctx_state_e state;
    write_kind_e kind;
    logic target_overflow;
    entry_idx_t slot;
    logic unlink;
    logic primary_match;
    entry_idx_t primary_match_slot;
    logic primary_free;
    entry_idx_t primary_free_slot;
    logic [7:0] primary_hdr;
    logic [7:0] overflow_hdr;
    bucket_idx_t overflow_ptr;
  } ctx_rec_t;

  function automatic logic [UIdxW-1:0] lowest_index(logic [U-1:0] vec);
    logic [UIdxW-1:0] index;
    index = '0;
    for (int i = U - 1; i >= 0; i--) begin
      if (vec[i]) begin
        index = UIdxW'(i);
      end
    end
    return index;
  endfunction

  function automatic entry_idx_t lowest_entry(entry_vec_t vec);
    entry_idx_t index;
    index = '0;
    for (int i = V4Entries - 1; i >= 0; i--) begin
      if (vec[i]) begin
        index = entry_idx_t'(i);
      end
    end
    return index;
  endfunction

  // Entry image and byte mask placed at an entry of the bucket
  function automatic logic [BucketW-1:0] place_entry(family_e family, entry_idx_t slot,
                                                     logic [EntryImageW-1:0] image);
    logic [BucketW-1:0] data;
    data = '0;
    for (int i = 0; i < V4Entries; i++) begin
      if (family == FamilyV4 && slot == entry_idx_t'(i)) begin
        data[(HeaderBytes+i*V4EntryBytes)*8+:V4EntryBytes*8] = image[V4EntryBytes*8-1:0];
      end
    end
    for (int i = 0; i < V6Entries; i++) begin
      if (family == FamilyV6 && slot == entry_idx_t'(i)) begin
        data[(HeaderBytes+i*V6EntryBytes)*8+:V6EntryBytes*8] = image;
      end
    end
    return data;
  endfunction

  function automatic logic [BucketBytes-1:0] place_mask(family_e family, entry_idx_t slot,
                                                        logic [V6EntryBytes-1:0] mask);
    logic [BucketBytes-1:0] strb;
    strb = '0;
    for (int i = 0; i < V4Entries; i++) begin
      if (family == FamilyV4 && slot == entry_idx_t'(i)) begin
        strb[HeaderBytes+i*V4EntryBytes+:V4EntryBytes] = mask[V4EntryBytes-1:0];
      end
    end
    for (int i = 0; i < V6Entries; i++) begin
      if (family == FamilyV6 && slot == entry_idx_t'(i)) begin
        strb[HeaderBytes+i*V6EntryBytes+:V6EntryBytes] = mask;
      end
    end
    return strb;
  endfunction

  function automatic logic [EntryImageW-1:0] entry_image(
      family_e family, tenant_t tenant, key_t prefix, len_t length, nexthop_t nexthop);
    v4_entry_t v4;
    v6_entry_t v6;
    v4 = '{
        nexthop: nexthop,
        reserved: '0,
        tenant: tenant,
        length: length,
        prefix: prefix[KeyW-1-:32]
    };
    v6 = '{nexthop: nexthop, reserved: '0, tenant: tenant, length: length, prefix: prefix};
    return (family == FamilyV4) ? EntryImageW'(v4) : v6;
  endfunction

  // Every entry of a spare bucket but the first is written as unused
  function automatic logic [BucketW-1:0] spare_rest(family_e family);
    logic [BucketW-1:0] data;
    data = '0;
    for (int i = 1; i < V4Entries; i++) begin
      if (family == FamilyV4) begin
        data[(HeaderBytes+i*V4EntryBytes+V4LengthByte)*8+:LenW] = LenUnused;
      end
    end
    for (int i = 1; i < V6Entries; i++) begin
      if (family == FamilyV6) begin
        data[(HeaderBytes+i*V6EntryBytes+V6LengthByte)*8+:LenW] = LenUnused;
      end
    end
    return data;
  endfunction

  function automatic entry_vec_t family_entries(family_e family);
    return (family == FamilyV4) ? entry_vec_t'(4'b1111) : entry_vec_t'(4'b0011);
  endfunction

  cmd_rec_t [U-1:0] rec_q;
  ctx_rec_t [U-1:0] ctx_q;
  logic [U-1:0] live;
  logic [U-1:0] start_hit;
  logic [U-1:0] start_nest;
  logic [U-1:0] start_wait;
  logic [U-1:0][U-1:0] wait_q;
  logic [U-1:0][Depth-1:0] nest_q;
  logic [U-1:0] refused;
  logic refuse_valid;
  uidx_t refuse_idx;
  logic [U-1:0] refuse_hit;
  logic [U-1:0] unlocked;
  uidx_t free_idx;

  // Each stage reads only the fields of these records that it needs
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_rec_t r0_rec;
  v4_entry_t [V4Entries-1:0] r0_v4;
  v6_entry_t [V6Entries-1:0] r0_v6;
  bucket_header_t r_hdr_q;
  cmd_rec_t d_rec;
  cmd_rec_t w_rec;
  ctx_rec_t w_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Reads
  logic rd_take;
  logic [U-1:0] rd_req;
  logic rd_gnt_valid;
  logic [U-1:0] rd_gnt;
  uidx_t rd_gnt_idx;
  logic rd_valid_q;
  update_read_t rd_q;
  logic [U-1:0] rd_hit;

  // Read data, compare stage
  uidx_t r0_idx;
  addr_t r0_window_base;
  addr_t r0_window_mask;
  bucket_header_t r0_hdr;
  entry_vec_t r0_match;
  entry_vec_t r0_unused;
  logic r_valid_q;
  uidx_t r_idx_q;
  logic r_error_q;
  entry_vec_t r_match_q;
  entry_vec_t r_unused_q;
  logic r_in_window_q;

  // Read data, decision stage
  ctx_rec_t d_ctx;
  ctx_rec_t dec;
  logic dec_done;
  update_status_e dec_status;
  update_step_e dec_step;
  logic [U-1:0] dec_hit;

  // Writes
  logic [U-1:0] wr_req;
  logic wr_gnt_valid;
  logic [U-1:0] wr_gnt;
  uidx_t wr_gnt_idx;
  logic [U-1:0] wr_hit;
  logic w_take;
  logic w_valid_q;
  uidx_t w_idx_q;
  bucket_idx_t w_bucket;
  logic [BucketW-1:0] w_data;
  logic [BucketBytes-1:0] w_strb;

  // Write responses
  logic b_valid_q;
  uidx_t b_idx_q;
  logic b_error_q;
  ctx_rec_t b_ctx;
  ctx_rec_t b_next;
  logic b_done;
  update_step_e b_step;
  logic [U-1:0] b_hit;

  for (genvar u = 0; u < U; u++) begin : gen_live
    assign live[u] = (ctx_q[u].state != CtxIdle);
  end

  // Start on the lowest free context
  assign free_valid_o = (live != '1);
  assign free_idx = lowest_index(~live);

  for (genvar u = 0; u < U; u++) begin : gen_start
    assign start_hit[u] = start_valid_i && (free_idx == uidx_t'(u));
  end

  // Contexts that hold the bucket, including the one starting now
  for (genvar u = 0; u < U; u++) begin : gen_lock
    assign lock_o[u] = (live[u] && (rec_q[u].bucket == lock_bucket_i)) ||
        (start_hit[u] && (start_cmd_i.bucket == lock_bucket_i));
  end

  // Earlier commands of the tenant and family whose route nests with the route
  // of a starting DELETE, covering it or covered by it. The starting DELETE
  // waits for them as for a lock, because a lookup reads its candidate
  // buckets in one round and could otherwise see the two in the wrong order.
  key_t start_mask;

  assign start_mask = prefix_mask(start_cmd_i.length);

  for (genvar u = 0; u < U; u++) begin : gen_nest
    key_t mask;

    assign mask = prefix_mask(rec_q[u].length) & start_mask;
    assign start_nest[u] = live[u] && (start_cmd_i.op == OpDelete) &&
        (rec_q[u].tenant == start_cmd_i.tenant) && (rec_q[u].family == start_cmd_i.family) &&
        (((rec_q[u].prefix ^ start_cmd_i.prefix) & mask) == '0);
  end

  // Contexts that hold the bucket of a starting command or nest with its
  // route, less those freed in this cycle. The vector only loses contexts
  // afterwards, and the command reads once it is empty.
  assign start_wait = (start_lock_i | start_nest) & ~release_o;

  for (genvar u = 0; u < U; u++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[u] <= '0;
      end else if (start_hit[u]) begin
        wait_q[u] <= start_wait;
      end else begin
        wait_q[u] <= wait_q[u] & ~release_o;
      end
    end

    assign unlocked[u] = (ctx_q[u].state == CtxLockWait) && (wait_q[u] == '0);
  end

  // Retirement entries that a DELETE's turn waits for, dropped as they pass
  // their filter step. An entry passes before it can be reused.
  for (genvar u = 0; u < U; u++) begin : gen_nest_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        nest_q[u] <= '0;
      end else if (start_hit[u]) begin
        nest_q[u] <= (start_cmd_i.op == OpDelete) ? (start_nest_i & ~filter_pass_i) : '0;
      end else begin
        nest_q[u] <= nest_q[u] & ~filter_pass_i;
      end
    end
  end

  // Command of each context
  always_ff @(posedge clk_i) begin
    for (int u = 0; u < U; u++) begin
      if (start_hit[u]) begin
        rec_q[u] <= '{
            is_delete: (start_cmd_i.op == OpDelete),
            tenant: start_cmd_i.tenant,
            family: start_cmd_i.family,
            prefix: start_cmd_i.prefix,
            length: start_cmd_i.length,
            nexthop: start_cmd_i.nexthop,
            bucket: start_cmd_i.bucket,
            spare_valid: start_cmd_i.spare_valid,
            spare_bucket: start_cmd_i.spare_bucket,
            ring: start_ring_i,
            seq: start_seq_i,
            failed: start_failed_i
        };
      end
    end
  end

  // Bucket reads, one context per cycle
  for (genvar u = 0; u < U; u++) begin : gen_rd_req
    assign rd_req[u] = (ctx_q[u].state == CtxPrimaryReq) || (ctx_q[u].state == CtxOverflowReq);
  end

  assign rd_take = !rd_valid_q || upd_rd_ready_i;

  swl_update_arb #(
      .N(U)
  ) u_rd_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(rd_req),
      .advance_i(rd_take),
      .gnt_valid_o(rd_gnt_valid),
      .gnt_o(rd_gnt),
      .gnt_idx_o(rd_gnt_idx)
  );

  assign rd_hit = rd_take ? rd_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else if (rd_take) begin
      rd_valid_q <= rd_gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_take && rd_gnt_valid) begin
      rd_q.uctx <= uctx_t'(rd_gnt_idx);
      rd_q.tenant <= rec_q[rd_gnt_idx].tenant;
      rd_q.bucket <= (ctx_q[rd_gnt_idx].state == CtxPrimaryReq) ? rec_q[rd_gnt_idx].bucket :
          ctx_q[rd_gnt_idx].overflow_ptr;
    end
  end

  assign upd_rd_valid_o = rd_valid_q;
  assign upd_rd_o = rd_q;

  // Compare stage: the returned bucket against the context's entry
  assign r0_idx = upd_data_i.uctx[UIdxW-1:0];
  assign r0_rec = rec_q[r0_idx];
  assign r0_hdr = bucket_header_t'(upd_data_i.data[HeaderW-1:0]);
  assign r0_window_base = tenant_cfg_i[r0_rec.tenant[TenantIdxW-1:0]].window_base;
  assign r0_window_mask = tenant_cfg_i[r0_rec.tenant[TenantIdxW-1:0]].window_mask;

  for (genvar i = 0; i < V4Entries; i++) begin : gen_v4_entry
    assign r0_v4[i] = v4_entry_t'(upd_data_i.data[(HeaderBytes+i*V4EntryBytes)*8+:V4EntryBytes*8]);
  end

  for (genvar i = 0; i < V6Entries; i++) begin : gen_v6_entry
    assign r0_v6[i] = v6_entry_t'(upd_data_i.data[(HeaderBytes+i*V6EntryBytes)*8+:V6EntryBytes*8]);
  end

  // An entry is free only with its valid bit clear and its length at the
  // unused code. A torn lookup read can pair a new valid bit with the old
  // entry half, so that half must never hold a matchable entry.
  always_comb begin
    r0_match  = '0;
    r0_unused = '0;
    for (int i = 0; i < V4Entries; i++) begin
      if (r0_rec.family == FamilyV4) begin
        r0_match[i] = (r0_v4[i].tenant == r0_rec.tenant) && (r0_v4[i].length == r0_rec.length) &&
            (r0_v4[i].prefix == r0_rec.prefix[KeyW-1-:32]);
        r0_unused[i] = (r0_v4[i].length == LenUnused);
      end
    end
    for (int i = 0; i < V6Entries; i++) begin
      if (r0_rec.family == FamilyV6) begin
        r0_match[i] = (r0_v6[i].tenant == r0_rec.tenant) && (r0_v6[i].length == r0_rec.length) &&
            (r0_v6[i].prefix == r0_rec.prefix);
        r0_unused[i] = (r0_v6[i].length == LenUnused);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= upd_data_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_data_valid_i) begin
      r_idx_q <= r0_idx;
      r_error_q <= upd_data_i.error;
      r_hdr_q <= r0_hdr;
      r_match_q <= r0_match;
      r_unused_q <= r0_unused;
      r_in_window_q <= (({r0_hdr.overflow_ptr, BucketShift'(0)} & ~r0_window_mask) ==
                        r0_window_base);
    end
  end

  // Decision stage: the context's next step from its bucket
  assign d_rec = rec_q[r_idx_q];
  assign d_ctx = ctx_q[r_idx_q];

  // Every linked overflow bucket is read before the decision, so the number
  // of reads depends on the bucket headers alone
  always_comb begin
    logic primary;
    entry_vec_t valid;
    entry_vec_t match;
    entry_vec_t free;
    entry_idx_t match_slot;
    entry_idx_t free_slot;
    logic primary_match;
    entry_idx_t primary_match_slot;
    logic primary_free;
    entry_idx_t primary_free_slot;
    logic overflow_match;
    logic overflow_free;
    update_step_e read_step;

    primary = (d_ctx.state == CtxPrimaryWait);
    valid = r_hdr_q.entry_valid & family_entries(d_rec.family);
    match = r_match_q & valid;
    free = ~r_hdr_q.entry_valid & r_unused_q;
    match_slot = lowest_entry(match);
    free_slot = lowest_entry(free);
    read_step = primary ? UpdStepPrimaryRead : UpdStepOverflowRead;

    primary_match = primary ? (match != '0) : d_ctx.primary_match;
    primary_match_slot = primary ? match_slot : d_ctx.primary_match_slot;
    primary_free = primary ? (free != '0) : d_ctx.primary_free;
    primary_free_slot = primary ? free_slot : d_ctx.primary_free_slot;
    overflow_match = !primary && (match != '0);
    overflow_free = !primary && (free != '0);

    dec = d_ctx;
    dec.state = CtxIdle;
    dec_done = 1'b0;
    dec_status = UpdOk;
    dec_step = UpdStepNone;

    if (primary) begin
      dec.primary_hdr = r_hdr_q[7:0];
      dec.overflow_ptr = r_hdr_q.overflow_ptr;
      dec.primary_match = primary_match;
      dec.primary_match_slot = primary_match_slot;
      dec.primary_free = primary_free;
      dec.primary_free_slot = primary_free_slot;
    end else begin
      dec.overflow_hdr = r_hdr_q[7:0];
    end

    if (r_error_q) begin
      dec_done   = 1'b1;
      dec_status = UpdErrReadResp;
      dec_step   = read_step;
    end else if (primary && r_hdr_q.overflow_valid) begin
      if (r_in_window_q) begin
        dec.state = CtxOverflowReq;
      end else begin
        dec_done   = 1'b1;
        dec_status = UpdErrWindow;
        dec_step   = UpdStepOverflowRead;
      end
    end else if (primary_match || overflow_match) begin
      dec.target_overflow = !primary_match;
      dec.slot = primary_match ? primary_match_slot : match_slot;
      if (d_rec.is_delete) begin
        dec.state  = CtxTurn;
        dec.kind   = WrValidClear;
        dec.unlink = !primary_match && ((valid & ~(entry_vec_t'(1) << match_slot)) == '0);
      end else begin
        dec.state = CtxWriteReq;
        dec.kind  = WrNextHop;
      end
    end else if (d_rec.is_delete) begin
      dec_done   = 1'b1;
      dec_status = UpdErrNotFound;
      dec_step   = UpdStepCheck;
    end else if (primary_free || overflow_free) begin
      dec.state = CtxWriteReq;
      dec.kind = WrEntry;
      dec.target_overflow = !primary_free;
      dec.slot = primary_free ? primary_free_slot : free_slot;
    end else if (primary && d_rec.spare_valid) begin
      dec.state = CtxTurn;
      dec.kind  = WrSpare;
    end else begin
      dec_done   = 1'b1;
      dec_status = UpdErrFull;
      dec_step   = UpdStepCheck;
    end
  end

  for (genvar u = 0; u < U; u++) begin : gen_dec_hit
    assign dec_hit[u] = r_valid_q && (r_idx_q == uidx_t'(u));
  end

  // Bucket writes, one context per cycle
  for (genvar u = 0; u < U; u++) begin : gen_wr_req
    assign wr_req[u] = (ctx_q[u].state == CtxWriteReq);
  end

  swl_update_arb #(
      .N(U)
  ) u_wr_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(wr_req),
      .advance_i(w_take),
      .gnt_valid_o(wr_gnt_valid),
      .gnt_o(wr_gnt),
      .gnt_idx_o(wr_gnt_idx)
  );

  // The granted context is registered and its write built in the next cycle.
  // Its record holds still meanwhile, because it waits for the response.
  assign w_take = !w_valid_q || wr_ready_i;
  assign wr_hit = w_take ? wr_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
    end else if (w_take) begin
      w_valid_q <= wr_gnt_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_take && wr_gnt_valid) begin
      w_idx_q <= wr_gnt_idx;
    end
  end

  assign w_rec = rec_q[w_idx_q];
  assign w_ctx = ctx_q[w_idx_q];

  always_comb begin
    bucket_header_t header;
    logic [7:0] target_hdr;
    logic [V6EntryBytes-1:0] field_mask;
    entry_vec_t slot_bit;
    logic [EntryImageW-1:0] w_image;

    w_image = entry_image(
      w_rec.family,
      w_rec.tenant,
      w_rec.prefix,
      (w_ctx.kind == WrLength) ? LenUnused : w_rec.length,
      w_rec.nexthop
    );
    target_hdr = w_ctx.target_overflow ? w_ctx.overflow_hdr : w_ctx.primary_hdr;
    slot_bit = entry_vec_t'(1) << w_ctx.slot;
    w_bucket = w_ctx.target_overflow ? w_ctx.overflow_ptr : w_rec.bucket;
    w_data = '0;
    w_strb = '0;
    header = '0;
    field_mask = '0;

    unique case (w_ctx.kind)
      WrEntry: begin
        field_mask = (w_rec.family == FamilyV4) ? V6EntryBytes'(12'hFFF) : '1;
      end
      WrNextHop: begin
        field_mask = (w_rec.family == FamilyV4) ? V6EntryBytes'(12'hE00) : V6EntryBytes'(24'hE00000);
      end
      WrLength: begin
        field_mask = (w_rec.family == FamilyV4) ? V6EntryBytes'(12'h010) : V6EntryBytes'(24'h010000);
      end
      default: begin
      end
    endcase

    unique case (w_ctx.kind)
      WrEntry, WrNextHop, WrLength: begin
        w_data = place_entry(w_rec.family, w_ctx.slot, w_image);
        w_strb = place_mask(w_rec.family, w_ctx.slot, field_mask);
      end
      WrValidSet: begin
        w_data[7:0] = target_hdr | 8'(slot_bit);
        w_strb[0]   = 1'b1;
      end
      WrValidClear: begin
        w_data[7:0] = target_hdr & ~8'(slot_bit);
        w_strb[0]   = 1'b1;
      end
      WrSpare: begin
        header.entry_valid = 4'b0001;
        w_bucket = w_rec.spare_bucket;
        w_data = place_entry(w_rec.family, '0, w_image) | spare_rest(w_rec.family);
        w_data[HeaderW-1:0] = header;
        w_strb = '1;
      end
      WrLink: begin
        header.entry_valid = w_ctx.primary_hdr[3:0];
        header.overflow_valid = 1'b1;
        header.overflow_ptr = w_rec.spare_bucket;
        w_bucket = w_rec.bucket;
        w_data[HeaderW-1:0] = header;
        w_strb[4:0] = '1;
      end
      WrUnlink: begin
        w_bucket = w_rec.bucket;
        w_data[7:0] = w_ctx.primary_hdr & ~8'h10;
        w_strb[0] = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign wr_valid_o = w_valid_q;
  assign wr_uctx_o  = uctx_t'(w_idx_q);
  assign wr_addr_o  = {w_bucket, BucketShift'(0)};
  assign wr_data_o  = w_data;
  assign wr_strb_o  = w_strb;

  // Write responses, registered as they arrive
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_valid_i) begin
      b_idx_q   <= b_uctx_i[UIdxW-1:0];
      b_error_q <= b_resp_i[RespErrBit];
    end
  end

  assign b_ctx = ctx_q[b_idx_q];

  always_comb begin
    b_next = b_ctx;
    b_next.state = CtxWriteReq;
    b_done = 1'b0;
    unique case (b_ctx.kind)
      WrEntry: b_next.kind = WrValidSet;
      WrSpare: b_next.kind = WrLink;
      WrValidClear: b_next.kind = WrLength;
      WrLength: begin
        b_next.kind = WrUnlink;
        b_done = !b_ctx.unlink;
      end
      default: b_done = 1'b1;
    endcase

    unique case (b_ctx.kind)
      WrSpare: b_step = UpdStepSpareWrite;
      WrEntry, WrNextHop: b_step = UpdStepEntryWrite;
      WrLength: b_step = UpdStepLengthWrite;
      default: b_step = UpdStepHeaderWrite;
    endcase

    if (b_error_q) begin
      b_done = 1'b1;
    end
    if (b_done) begin
      b_next.state = CtxIdle;
    end
  end

  for (genvar u = 0; u < U; u++) begin : gen_b_hit
    assign b_hit[u] = b_valid_q && (b_idx_q == uidx_t'(u));
  end

  // Refused spare ADDs leave one per cycle, the lowest first
  for (genvar u = 0; u < U; u++) begin : gen_refused
    assign refused[u] = (ctx_q[u].state == CtxRefused);
  end

  assign refuse_valid = (refused != '0);
  assign refuse_idx   = lowest_index(refused);

  for (genvar u = 0; u < U; u++) begin : gen_refuse_hit
    assign refuse_hit[u] = refuse_valid && (refuse_idx == uidx_t'(u));
  end

  // Context state, one event per context and cycle
  for (genvar u = 0; u < U; u++) begin : gen_ctx
    assign release_o[u] = (dec_hit[u] && dec_done) || (b_hit[u] && b_done) || refuse_hit[u];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_q[u] <= '{state: CtxIdle, kind: WrEntry, default: '0};
      end else begin
        if (start_hit[u]) begin
          ctx_q[u].state <= (start_wait == '0) ? CtxPrimaryReq : CtxLockWait;
          ctx_q[u].primary_free <= 1'b0;
          ctx_q[u].unlink <= 1'b0;
        end
        if (unlocked[u]) begin
          ctx_q[u].state <= CtxPrimaryReq;
        end
        if (rd_hit[u]) begin
          ctx_q[u].state <= (ctx_q[u].state == CtxPrimaryReq) ? CtxPrimaryWait : CtxOverflowWait;
        end
        if (dec_hit[u]) begin
          ctx_q[u] <= dec;
        end
        if (wr_hit[u]) begin
          ctx_q[u].state <= CtxWriteWait;
        end
        if (b_hit[u]) begin
          ctx_q[u] <= b_next;
        end
        if (turn_go_i[u]) begin
          ctx_q[u].state <= CtxWriteReq;
        end
        if (turn_refuse_i[u]) begin
          ctx_q[u].state <= CtxRefused;
        end
        if (refuse_hit[u]) begin
          ctx_q[u].state <= CtxIdle;
        end
      end
    end

    `SWL_ASSERT_ONEHOT0(OneEvent, {
                        start_hit[u],
                        unlocked[u],
                        rd_hit[u],
                        dec_hit[u],
                        wr_hit[u],
                        b_hit[u],
                        turn_go_i[u],
                        turn_refuse_i[u],
                        refuse_hit[u]
                        })
    `SWL_ASSERT(RefuseSpareOnly, turn_refuse_i[u] |-> !rec_q[u].is_delete)
    // A context waits only for live contexts other than itself
    `SWL_ASSERT(WaitOnLive, (wait_q[u] & ~live) == '0 && !wait_q[u][u])
  end

  // Commands waiting for their turn
  for (genvar u = 0; u < U; u++) begin : gen_turn_waiting
    assign turn_waiting_o[u]    = (ctx_q[u].state == CtxTurn);
    assign turn_delete_o[u]     = rec_q[u].is_delete;
    assign turn_tenant_o[u]     = rec_q[u].tenant;
    assign turn_seq_o[u]        = rec_q[u].seq;
    assign turn_failed_o[u]     = rec_q[u].failed;
    assign turn_nest_clear_o[u] = (nest_q[u] == '0);
  end

  // Finished commands, registered to the retirement queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= '0;
    end else begin
      done_valid_o <= {refuse_valid, b_valid_q && b_done, r_valid_q && dec_done};
    end
  end

  always_ff @(posedge clk_i) begin
    done_ring_o   <= {rec_q[refuse_idx].ring, rec_q[b_idx_q].ring, d_rec.ring};
    done_status_o <= {UpdErrSpare, b_error_q ? UpdErrWriteResp : UpdOk, dec_status};
    done_step_o   <= {UpdStepSpareWrite, b_error_q ? b_step : UpdStepNone, dec_step};
  end

  // Invariants
  `SWL_ASSERT(ReadDataForReader,
              upd_data_valid_i |-> ctx_q[r0_idx].state inside {CtxPrimaryWait, CtxOverflowWait})
  `SWL_ASSERT(WriteResponseForWriter, b_valid_q |-> ctx_q[b_idx_q].state == CtxWriteWait)
  `SWL_ASSERT(BuiltForWriter, w_valid_q |-> ctx_q[w_idx_q].state == CtxWriteWait)
  `SWL_ASSERT(GoForWaiting, (turn_go_i & ~turn_waiting_o) == '0)
  `SWL_ASSERT(RefuseForWaiting, (turn_refuse_i & ~turn_waiting_o) == '0)
  `SWL_ASSERT(ReadIdInRange, upd_data_valid_i |-> 32'(upd_data_i.uctx) < U)
  `SWL_ASSERT(WriteIdInRange, b_valid_i |-> 32'(b_uctx_i) < U)
  `SWL_ASSERT(StartOnFree, start_valid_i |-> free_valid_o)
  `SWL_ASSERT_HANDSHAKE(ReadStable, upd_rd_valid_o, upd_rd_ready_i, upd_rd_o)
  `SWL_ASSERT_KNOWN(ValidsKnown, {upd_rd_valid_o, wr_valid_o, done_valid_o})

`ifndef SYNTHESIS
  // No two update contexts past their lock wait ever hold one primary bucket
  logic [U-1:0] holding;
  logic clash;

  for (genvar u = 0; u < U; u++) begin : gen_holding
    assign holding[u] = live[u] && (ctx_q[u].state != CtxLockWait);
  end

  always_comb begin
    clash = 1'b0;
    for (int u = 0; u < U; u++) begin
      for (int v = u + 1; v < U; v++) begin
        if (holding[u] && holding[v] && (rec_q[u].bucket == rec_q[v].bucket)) begin
          clash = 1'b1;
        end
      end
    end
  end

  `SWL_ASSERT(BucketExclusive, !clash)
`endif

endmodule
