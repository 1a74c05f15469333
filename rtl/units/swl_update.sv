// Update engine. Commands are checked and started in order, up to one per
// cycle, each ADD or DELETE on its own update context once no earlier context
// holds its primary bucket. A context reads its buckets through the probe
// scheduler, decides its writes from the returned data and issues them one at
// a time, each after the previous write's response. Commands retire in order
// through the retirement queue, which also gives a DELETE or a spare-bucket
// ADD its turn to write.
module swl_update
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned DataW = Cfg.axi_data_w,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Command and response streams
    input logic s_update_tvalid_i,
    output logic s_update_tready_o,
    input update_cmd_t s_update_tdata_i,
    output logic m_update_tvalid_o,
    input logic m_update_tready_i,
    output update_rsp_t m_update_tdata_o,

    // Configuration, for the command checks
    input tenant_cfg_t [T-1:0] tenant_cfg_i,
    input bank_cfg_t [T-1:0][1:0] bank_cfg_i,

    // Bucket reads through the probe scheduler, data from the read tracker
    output logic upd_rd_valid_o,
    input logic upd_rd_ready_i,
    output update_read_t upd_rd_o,
    input logic upd_data_valid_i,
    input update_data_t upd_data_i,

    // Filter writes into the Bloom banks
    output logic fw_valid_o,
    input logic fw_ready_i,
    output filter_write_t fw_o,

    // Lookups admitted and decided, for the DELETE fence
    input logic adm_valid_i,
    input lookup_t adm_i,
    input logic decision_valid_i,
    input decision_t decision_i,

    // Epoch switch, served by the register file: the request is held until
    // the response pulse
    output logic epoch_req_valid_o,
    output tenant_t epoch_req_tenant_o,
    input logic epoch_rsp_valid_i,
    input update_status_e epoch_rsp_status_i,

    // AXI4 manager, write channels
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output uctx_t m_axi_awid_o,
    output addr_t m_axi_awaddr_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    output logic [DataW-1:0] m_axi_wdata_o,
    output logic [StrbW-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    input uctx_t m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,

    // Command retired with an error
    output err_event_t update_err_o
);

  `include "swl_assert.svh"

  localparam int unsigned U = Cfg.num_uctx;
  localparam int unsigned UIdxW = $clog2(U);
  localparam int unsigned RingDepth = 2 * U;
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned TenantIdxW = $clog2(T);
  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned CmdW = $bits(update_cmd_t);
  localparam int unsigned EntryImageW = V6EntryBytes * 8;
  localparam int unsigned HeaderW = HeaderBytes * 8;
  localparam logic [1:0] AxiOkay = 2'b00;

  typedef logic [UIdxW-1:0] uidx_t;
  typedef logic [RingW-1:0] ring_idx_t;
  typedef logic [V4Entries-1:0] entry_vec_t;
  typedef logic [1:0] entry_idx_t;

  typedef enum logic [2:0] {
    CtxIdle         = 3'd0,
    CtxPrimaryReq   = 3'd1,
    CtxPrimaryWait  = 3'd2,
    CtxOverflowReq  = 3'd3,
    CtxOverflowWait = 3'd4,
    CtxTurn         = 3'd5,
    CtxWriteReq     = 3'd6,
    CtxWriteWait    = 3'd7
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
  } cmd_rec_t;

  // Progress of an update context
  typedef struct packed {
    ctx_state_e state;
    write_kind_e kind;
    logic target_overflow;
    entry_idx_t slot;
    logic unlink;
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

  function automatic entry_vec_t family_entries(family_e family);
    return (family == FamilyV4) ? entry_vec_t'(4'b1111) : entry_vec_t'(4'b0011);
  endfunction

  cmd_rec_t [U-1:0] rec_q;
  ctx_rec_t [U-1:0] ctx_q;
  logic [U-1:0] live;
  logic [U-1:0] release_vec;

  // Each stage reads only the fields of these records that it needs
  /* verilator lint_off UNUSEDSIGNAL */
  update_cmd_t s_cmd_q;
  cmd_rec_t r0_rec;
  v4_entry_t [V4Entries-1:0] r0_v4;
  v6_entry_t [V6Entries-1:0] r0_v6;
  bucket_header_t r_hdr_q;
  cmd_rec_t d_rec;
  cmd_rec_t w_rec;
  ctx_rec_t w_ctx;
  uctx_t go_uctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Command intake
  logic open_q;
  logic in_ready;
  logic c_valid;
  logic c_ready;
  logic [CmdW-1:0] c_bits;
  update_cmd_t c_cmd;
  update_status_e c_status;
  key_t c_prefix;
  logic c_filter;
  logic [U-1:0] c_lock;

  // Start stage
  logic s_valid_q;
  update_status_e s_status_q;
  logic s_filter_q;
  logic [U-1:0] s_lock_q;
  logic s_needs_ctx;
  logic s_waits_turn;
  logic s_fire;
  logic free_any;
  uidx_t free_idx;
  logic [U-1:0] start_hit;
  logic ring_ready;
  filter_write_t s_fw;
  ring_idx_t ring_idx;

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
  logic r_valid_q;
  uidx_t r_idx_q;
  logic r_error_q;
  entry_vec_t r_match_q;
  logic r_in_window_q;

  // Read data, decision stage
  ctx_rec_t d_ctx;
  ctx_rec_t dec;
  logic dec_done;
  logic dec_turn;
  update_status_e dec_status;
  update_step_e dec_step;
  logic [U-1:0] dec_hit;

  // Writes
  logic wr_ready;
  logic [U-1:0] wr_req;
  logic wr_gnt_valid;
  logic [U-1:0] wr_gnt;
  uidx_t wr_gnt_idx;
  logic [U-1:0] wr_hit;
  bucket_idx_t w_bucket;
  logic [BucketW-1:0] w_data;
  logic [BucketBytes-1:0] w_strb;

  // Write responses
  logic bready_q;
  logic b_valid_q;
  uidx_t b_idx_q;
  logic b_error_q;
  ctx_rec_t b_ctx;
  ctx_rec_t b_next;
  logic b_done;
  update_step_e b_step;
  logic [U-1:0] b_hit;

  // Retirement
  logic go_valid;
  logic [U-1:0] go_hit;
  logic flip_valid;
  tenant_t flip_tenant;
  logic [T-1:0] drained;

  for (genvar u = 0; u < U; u++) begin : gen_live
    assign live[u] = (ctx_q[u].state != CtxIdle);
  end

  // Intake: the command stream opens one edge after reset, like BREADY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      bready_q <= 1'b0;
    end else begin
      open_q   <= 1'b1;
      bready_q <= 1'b1;
    end
  end

  assign s_update_tready_o = open_q && in_ready;
  assign m_axi_bready_o = bready_q;

  swl_skid #(
      .Width(CmdW)
  ) u_intake (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(s_update_tvalid_i && open_q),
      .in_ready_o(in_ready),
      .in_data_i(s_update_tdata_i),
      .out_valid_o(c_valid),
      .out_ready_i(c_ready),
      .out_data_o(c_bits)
  );

  assign c_cmd = update_cmd_t'(c_bits);

  // Check stage
  swl_update_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cmd_valid_i(c_valid),
      .cmd_i(c_cmd),
      .tenant_cfg_i(tenant_cfg_i),
      .bank_cfg_i(bank_cfg_i),
      .status_o(c_status),
      .prefix_o(c_prefix),
      .filter_o(c_filter)
  );

  // Contexts that hold the primary bucket, including the one starting now
  for (genvar u = 0; u < U; u++) begin : gen_lock
    assign c_lock[u] = (live[u] && (rec_q[u].bucket == c_cmd.bucket)) ||
        (start_hit[u] && (s_cmd_q.bucket == c_cmd.bucket));
  end

  assign c_ready = !s_valid_q || s_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q  <= 1'b0;
      s_status_q <= UpdOk;
      s_filter_q <= 1'b0;
      s_lock_q   <= '0;
    end else begin
      if (c_ready) begin
        s_valid_q  <= c_valid;
        s_status_q <= c_status;
        s_filter_q <= c_filter;
        s_lock_q   <= c_lock & ~release_vec;
      end else begin
        s_lock_q <= s_lock_q & ~release_vec;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_ready && c_valid) begin
      s_cmd_q <= c_cmd;
      s_cmd_q.prefix <= c_prefix;
    end
  end

  // Start: in command order, an ADD or DELETE once a context is free and no
  // earlier context holds its bucket
  assign s_needs_ctx = (s_cmd_q.op inside {OpAdd, OpDelete}) && (s_status_q == UpdOk);
  assign s_waits_turn = s_needs_ctx || ((s_cmd_q.op == OpEpochSwitch) && (s_status_q == UpdOk));
  assign free_any = (live != '1);
  assign free_idx = lowest_index(~live);
  assign s_fire = s_valid_q && ring_ready && (!s_needs_ctx || (free_any && (s_lock_q == '0)));

  always_comb begin
    s_fw = '0;
    s_fw.bank = s_cmd_q.filter_bank;
    s_fw.word = s_cmd_q.filter_word;
    s_fw.data = s_cmd_q.filter_data;
  end

  for (genvar u = 0; u < U; u++) begin : gen_start
    assign start_hit[u] = s_fire && s_needs_ctx && (free_idx == uidx_t'(u));
  end

  always_ff @(posedge clk_i) begin
    for (int u = 0; u < U; u++) begin
      if (start_hit[u]) begin
        rec_q[u] <= '{
            is_delete: (s_cmd_q.op == OpDelete),
            tenant: s_cmd_q.tenant,
            family: s_cmd_q.family,
            prefix: s_cmd_q.prefix,
            length: s_cmd_q.length,
            nexthop: s_cmd_q.nexthop,
            bucket: s_cmd_q.bucket,
            spare_valid: s_cmd_q.spare_valid,
            spare_bucket: s_cmd_q.spare_bucket,
            ring: ring_idx
        };
      end
    end
  end

  // Bucket reads, one context per cycle
  for (genvar u = 0; u < U; u++) begin : gen_rd_req
    assign rd_req[u] = (ctx_q[u].state == CtxPrimaryReq) || (ctx_q[u].state == CtxOverflowReq);
  end

  assign rd_take = !rd_valid_q || upd_rd_ready_i;

  swl_rr_arb #(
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

  always_comb begin
    r0_match = '0;
    for (int i = 0; i < V4Entries; i++) begin
      if (r0_rec.family == FamilyV4) begin
        r0_match[i] = (r0_v4[i].tenant == r0_rec.tenant) && (r0_v4[i].length == r0_rec.length) &&
            (r0_v4[i].prefix == r0_rec.prefix[KeyW-1-:32]);
      end
    end
    for (int i = 0; i < V6Entries; i++) begin
      if (r0_rec.family == FamilyV6) begin
        r0_match[i] = (r0_v6[i].tenant == r0_rec.tenant) && (r0_v6[i].length == r0_rec.length) &&
            (r0_v6[i].prefix == r0_rec.prefix);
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
      r_in_window_q <= (({r0_hdr.overflow_ptr, BucketShift'(0)} & ~r0_window_mask) ==
                        r0_window_base);
    end
  end

  // Decision stage: the context's next step from its bucket
  assign d_rec = rec_q[r_idx_q];
  assign d_ctx = ctx_q[r_idx_q];

  always_comb begin
    logic primary;
    entry_vec_t valid;
    entry_vec_t match;
    entry_vec_t free;
    entry_idx_t match_slot;
    entry_idx_t free_slot;
    update_step_e read_step;

    primary = (d_ctx.state == CtxPrimaryWait);
    valid = r_hdr_q.entry_valid & family_entries(d_rec.family);
    match = r_match_q & valid;
    free = ~r_hdr_q.entry_valid & family_entries(d_rec.family);
    match_slot = lowest_entry(match);
    free_slot = lowest_entry(free);
    read_step = primary ? UpdStepPrimaryRead : UpdStepOverflowRead;

    dec = d_ctx;
    dec.state = CtxIdle;
    dec_done = 1'b0;
    dec_turn = 1'b0;
    dec_status = UpdOk;
    dec_step = UpdStepNone;

    if (primary) begin
      dec.primary_hdr = r_hdr_q[7:0];
      dec.overflow_ptr = r_hdr_q.overflow_ptr;
      dec.primary_free = (free != '0);
      dec.primary_free_slot = free_slot;
    end else begin
      dec.overflow_hdr = r_hdr_q[7:0];
    end

    if (r_error_q) begin
      dec_done   = 1'b1;
      dec_status = UpdErrReadResp;
      dec_step   = read_step;
    end else if (match != '0) begin
      dec.target_overflow = !primary;
      dec.slot = match_slot;
      if (d_rec.is_delete) begin
        dec.state  = CtxTurn;
        dec.kind   = WrValidClear;
        dec.unlink = !primary && ((valid & ~(entry_vec_t'(1) << match_slot)) == '0);
        dec_turn   = 1'b1;
      end else begin
        dec.state = CtxWriteReq;
        dec.kind  = WrNextHop;
      end
    end else if (primary && r_hdr_q.overflow_valid) begin
      if (r_in_window_q) begin
        dec.state = CtxOverflowReq;
      end else begin
        dec_done   = 1'b1;
        dec_status = UpdErrWindow;
        dec_step   = UpdStepOverflowRead;
      end
    end else if (d_rec.is_delete) begin
      dec_done   = 1'b1;
      dec_status = UpdErrNotFound;
      dec_step   = read_step;
    end else if (!primary && d_ctx.primary_free) begin
      dec.state = CtxWriteReq;
      dec.kind = WrEntry;
      dec.target_overflow = 1'b0;
      dec.slot = d_ctx.primary_free_slot;
    end else if (free != '0) begin
      dec.state = CtxWriteReq;
      dec.kind = WrEntry;
      dec.target_overflow = !primary;
      dec.slot = free_slot;
    end else if (primary && d_rec.spare_valid) begin
      dec.state = CtxTurn;
      dec.kind  = WrSpare;
      dec_turn  = 1'b1;
    end else begin
      dec_done   = 1'b1;
      dec_status = UpdErrFull;
      dec_step   = read_step;
    end
  end

  for (genvar u = 0; u < U; u++) begin : gen_dec_hit
    assign dec_hit[u] = r_valid_q && (r_idx_q == uidx_t'(u));
  end

  // Bucket writes, one context per cycle
  for (genvar u = 0; u < U; u++) begin : gen_wr_req
    assign wr_req[u] = (ctx_q[u].state == CtxWriteReq);
  end

  swl_rr_arb #(
      .N(U)
  ) u_wr_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(wr_req),
      .advance_i(wr_ready),
      .gnt_valid_o(wr_gnt_valid),
      .gnt_o(wr_gnt),
      .gnt_idx_o(wr_gnt_idx)
  );

  assign wr_hit = wr_ready ? wr_gnt : '0;
  assign w_rec  = rec_q[wr_gnt_idx];
  assign w_ctx  = ctx_q[wr_gnt_idx];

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
        w_data = place_entry(w_rec.family, '0, w_image);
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

  swl_update_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wr_valid_i(wr_gnt_valid),
      .wr_ready_o(wr_ready),
      .wr_id_i(uctx_t'(wr_gnt_idx)),
      .wr_addr_i({w_bucket, BucketShift'(0)}),
      .wr_data_i(w_data),
      .wr_strb_i(w_strb),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o)
  );

  // Write responses, registered as they arrive
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= m_axi_bvalid_i && bready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i && bready_q) begin
      b_idx_q   <= m_axi_bid_i[UIdxW-1:0];
      b_error_q <= (m_axi_bresp_i != AxiOkay);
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

  // Turn from the head of the retirement queue
  for (genvar u = 0; u < U; u++) begin : gen_go_hit
    assign go_hit[u] = go_valid && (go_uctx[UIdxW-1:0] == uidx_t'(u));
  end

  // Context state, one event per context and cycle
  for (genvar u = 0; u < U; u++) begin : gen_ctx
    assign release_vec[u] = (dec_hit[u] && dec_done) || (b_hit[u] && b_done);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_q[u] <= '{state: CtxIdle, kind: WrEntry, default: '0};
      end else begin
        if (start_hit[u]) begin
          ctx_q[u].state <= CtxPrimaryReq;
          ctx_q[u].primary_free <= 1'b0;
          ctx_q[u].unlink <= 1'b0;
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
        if (go_hit[u]) begin
          ctx_q[u].state <= CtxWriteReq;
        end
      end
    end

    `SWL_ASSERT_ONEHOT0(OneEvent, {
                        start_hit[u], rd_hit[u], dec_hit[u], wr_hit[u], b_hit[u], go_hit[u]})
  end

  // Retirement
  swl_update_retire #(
      .Cfg  (Cfg),
      .Depth(RingDepth)
  ) u_retire (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(s_fire),
      .push_ready_o(ring_ready),
      .push_idx_o(ring_idx),
      .push_tag_i(s_cmd_q.tag),
      .push_tenant_i(s_cmd_q.tenant),
      .push_op_i(s_cmd_q.op),
      .push_filter_i(s_filter_q),
      .push_fw_i(s_fw),
      .push_status_i(s_status_q),
      .push_step_i((s_status_q == UpdOk) ? UpdStepNone : UpdStepCheck),
      .push_done_i(!s_waits_turn),
      .push_uctx_i(uctx_t'(free_idx)),
      .done_valid_i({b_valid_q && b_done, r_valid_q && dec_done}),
      .done_idx_i({rec_q[b_idx_q].ring, d_rec.ring}),
      .done_status_i({b_error_q ? UpdErrWriteResp : UpdOk, dec_status}),
      .done_step_i({b_error_q ? b_step : UpdStepNone, dec_step}),
      .turn_valid_i(r_valid_q && dec_turn),
      .turn_idx_i(d_rec.ring),
      .go_valid_o(go_valid),
      .go_uctx_o(go_uctx),
      .flip_valid_o(flip_valid),
      .flip_tenant_o(flip_tenant),
      .drained_i(drained),
      .epoch_req_valid_o(epoch_req_valid_o),
      .epoch_req_tenant_o(epoch_req_tenant_o),
      .epoch_rsp_valid_i(epoch_rsp_valid_i),
      .epoch_rsp_status_i(epoch_rsp_status_i),
      .fw_valid_o(fw_valid_o),
      .fw_ready_i(fw_ready_i),
      .fw_o(fw_o),
      .m_update_tvalid_o(m_update_tvalid_o),
      .m_update_tready_i(m_update_tready_i),
      .m_update_tdata_o(m_update_tdata_o),
      .update_err_o(update_err_o)
  );

  swl_update_fence #(
      .Cfg(Cfg)
  ) u_fence (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .adm_valid_i(adm_valid_i),
      .adm_i(adm_i),
      .decision_valid_i(decision_valid_i),
      .decision_i(decision_i),
      .flip_valid_i(flip_valid),
      .flip_tenant_i(flip_tenant),
      .drained_o(drained)
  );

  // Invariants
  `SWL_ASSERT(ReadDataForReader,
              upd_data_valid_i |-> ctx_q[r0_idx].state inside {CtxPrimaryWait, CtxOverflowWait})
  `SWL_ASSERT(WriteResponseForWriter, b_valid_q |-> ctx_q[b_idx_q].state == CtxWriteWait)
  `SWL_ASSERT(GoForWaiter, go_valid |-> ctx_q[go_uctx[UIdxW-1:0]].state == CtxTurn)
  `SWL_ASSERT(ReadIdInRange, upd_data_valid_i |-> 32'(upd_data_i.uctx) < U)
  `SWL_ASSERT(WriteIdInRange, m_axi_bvalid_i && bready_q |-> 32'(m_axi_bid_i) < U)
  `SWL_ASSERT_HANDSHAKE(ReadStable, upd_rd_valid_o, upd_rd_ready_i, upd_rd_o)
  `SWL_ASSERT_KNOWN(ValidsKnown, {s_update_tready_o, upd_rd_valid_o, m_axi_bready_o})

`ifndef SYNTHESIS
  // No two update contexts ever hold one primary bucket
  logic start_clash;

  always_comb begin
    start_clash = 1'b0;
    for (int u = 0; u < U; u++) begin
      if (live[u] && rec_q[u].bucket == s_cmd_q.bucket) begin
        start_clash = 1'b1;
      end
    end
  end

  `SWL_ASSERT(BucketExclusive, s_fire && s_needs_ctx |-> !start_clash)
`endif

endmodule
