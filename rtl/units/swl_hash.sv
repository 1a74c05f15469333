// Filter hashing. Every admitted lookup gets the filter word and three bit
// positions of each slot of its family, three cycles after admission. The
// first stage reads the lookup's family configuration and, beside it, forms
// the prefix XOR of the key's matrix rows once for all slots. The second picks
// each slot's value by its length, and the third applies the filter region.
module swl_hash
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,

    input logic adm_valid_i,
    input lookup_t adm_i,

    input matrix_t matrix_i,
    input bank_cfg_t [T-1:0][1:0] bank_cfg_i,

    output logic hashed_early_valid_o,
    output logic hashed_valid_o,
    output hashed_t hashed_o
);

  `include "swl_assert.svh"

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned PosW = NumBitTests * BitPosW;
  // Hash bits that reach the filter: word index and bit positions
  localparam int unsigned UsedW = WordW + PosW;
  localparam int unsigned ChunkW = 8;
  localparam int unsigned ChunkIdxW = $clog2(ChunkW);
  localparam int unsigned NumChunks = KeyW / ChunkW;
  localparam int unsigned ScanLevels = $clog2(NumChunks);
  localparam int unsigned ChunkNumW = $clog2(NumChunks);
  localparam int unsigned ChunkSelW = $clog2(NumChunks + 1);
  localparam logic [LenW-1:0] FullLen = LenW'(KeyW);
  localparam word_t WordMask = word_t'(Cfg.bank_words - 1);

  typedef logic [UsedW-1:0] part_t;

  typedef struct packed {
    ctx_t ctx;
    tenant_t tenant;
    family_e family;
    logic bank;
    logic enabled;
  } meta_t;

  // Part of the family configuration that the filter needs
  typedef struct packed {
    logic [NB-1:0][LenW-1:0] lengths;
    logic [NB-1:0] probe_valid;
    word_t region_base;
    word_t region_mask;
    part_t salt;
  } slot_cfg_t;

  // Stage 1: configuration read

  meta_t adm_meta;
  family_cfg_t adm_cfg;
  slot_cfg_t s1_cfg_d;

  assign adm_meta.ctx = adm_i.ctx;
  assign adm_meta.tenant = adm_i.tenant;
  assign adm_meta.family = adm_i.family;
  assign adm_meta.bank = adm_i.bank;
  assign adm_meta.enabled = adm_i.enabled;

  assign adm_cfg = bank_cfg_i[adm_i.tenant[TenantIdxW-1:0]][adm_i.bank].family[adm_i.family];

  always_comb begin
    for (int unsigned j = 0; j < NB; j++) begin
      s1_cfg_d.lengths[j] = adm_cfg.lengths[j];
      s1_cfg_d.probe_valid[j] = adm_cfg.slot_valid[j] && adm_i.enabled;
    end
    s1_cfg_d.region_base = adm_cfg.region_base;
    s1_cfg_d.region_mask = adm_cfg.region_mask;
    s1_cfg_d.salt = adm_cfg.salt[UsedW-1:0];
  end

  logic s1_valid_q;
  meta_t s1_meta_q;
  part_t [NumChunks-1:0][ChunkW-1:0] s1_chunk_part_q;
  part_t [NumChunks:0] s1_chunk_prefix_q;
  slot_cfg_t s1_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= adm_valid_i;
    end
  end

  // Stage 1: shared prefix XOR, beside the configuration read. It depends on
  // the key and the matrix only, so we take it out of the per-slot stage.

  // Prefix position k is key bit KeyW-1-k, whose matrix row is HashInW-1-k
  part_t [KeyW-1:0] key_row;

  always_comb begin
    for (int unsigned k = 0; k < KeyW; k++) begin
      key_row[k] = adm_i.key[KeyW-1-k] ? matrix_i[HashInW-1-k][UsedW-1:0] : '0;
    end
  end

  // chunk_part[c][r] holds the first r rows of chunk c, so entry 0 is zero.
  // The chunk sum feeds the scan below, so it is a tree of its own rather
  // than the end of that chain, which set the clock in the large build.
  part_t [NumChunks-1:0][ChunkW-1:0] chunk_part;
  part_t [NumChunks-1:0] chunk_sum;

  for (genvar c = 0; c < NumChunks; c++) begin : gen_chunk
    part_t [ChunkW/2-1:0] pair;
    part_t [ChunkW/4-1:0] quad;

    assign chunk_part[c][0] = '0;
    for (genvar r = 1; r < ChunkW; r++) begin : gen_part
      assign chunk_part[c][r] = chunk_part[c][r-1] ^ key_row[c*ChunkW+r-1];
    end

    for (genvar p = 0; p < ChunkW / 2; p++) begin : gen_pair
      assign pair[p] = key_row[c*ChunkW+2*p] ^ key_row[c*ChunkW+2*p+1];
    end
    for (genvar q = 0; q < ChunkW / 4; q++) begin : gen_quad
      assign quad[q] = pair[2*q] ^ pair[2*q+1];
    end
    assign chunk_sum[c] = quad[0] ^ quad[1];
  end

  if (ChunkW != 8) begin : gen_chunk_check
    $error("swl_hash: the chunk sum tree is built for eight rows");
  end

  // Kogge-Stone scan over the chunk sums, chunk_prefix[q] covers chunks below q
  part_t [ScanLevels:0][NumChunks-1:0] scan;
  part_t [NumChunks:0] chunk_prefix;

  assign scan[0] = chunk_sum;

  for (genvar level = 0; level < ScanLevels; level++) begin : gen_scan
    for (genvar c = 0; c < NumChunks; c++) begin : gen_node
      if (c >= (1 << level)) begin : gen_xor
        assign scan[level+1][c] = scan[level][c] ^ scan[level][c-(1<<level)];
      end else begin : gen_pass
        assign scan[level+1][c] = scan[level][c];
      end
    end
  end

  assign chunk_prefix[0] = '0;
  assign chunk_prefix[NumChunks:1] = scan[ScanLevels];

  always_ff @(posedge clk_i) begin
    if (adm_valid_i) begin
      s1_meta_q <= adm_meta;
      s1_cfg_q <= s1_cfg_d;
      s1_chunk_part_q <= chunk_part;
      s1_chunk_prefix_q <= chunk_prefix;
    end
  end

  // Stage 2: per-slot selection by length

  part_t family_row;

  assign family_row = (s1_meta_q.family == FamilyV6) ? matrix_i[0][UsedW-1:0] : '0;

  part_t [NB-1:0] s2_hash_d;

  for (genvar j = 0; j < NB; j++) begin : gen_slot
    len_t length;
    logic [ChunkSelW-1:0] chunk;
    logic [ChunkIdxW-1:0] offset;
    part_t key_hash;
    part_t length_hash;

    assign length = s1_cfg_q.lengths[j];

    // A length past the key covers all of it; offset 0 then selects zero
    always_comb begin
      if (length >= FullLen) begin
        chunk  = ChunkSelW'(NumChunks);
        offset = '0;
      end else begin
        chunk  = ChunkSelW'(length[LenW-1:ChunkIdxW]);
        offset = length[ChunkIdxW-1:0];
      end
    end

    // Chunk never exceeds NumChunks; the full-key case is picked explicitly
    // so that the index stays inside the array
    assign key_hash = ((chunk == ChunkSelW'(NumChunks)) ? s1_chunk_prefix_q[NumChunks]
        : s1_chunk_prefix_q[chunk[ChunkNumW-1:0]])
        ^ s1_chunk_part_q[chunk[ChunkNumW-1:0]][offset];

    always_comb begin
      length_hash = family_row;
      for (int unsigned b = 0; b < LenW; b++) begin
        if (length[b]) begin
          length_hash ^= matrix_i[1+b][UsedW-1:0];
        end
      end
    end

    assign s2_hash_d[j] = key_hash ^ length_hash ^ s1_cfg_q.salt;
  end

  logic s2_valid_q;
  meta_t s2_meta_q;
  part_t [NB-1:0] s2_hash_q;
  logic [NB-1:0] s2_probe_valid_q;
  word_t s2_region_base_q;
  word_t s2_region_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_meta_q <= s1_meta_q;
      s2_hash_q <= s2_hash_d;
      s2_probe_valid_q <= s1_cfg_q.probe_valid;
      s2_region_base_q <= s1_cfg_q.region_base;
      s2_region_mask_q <= s1_cfg_q.region_mask;
    end
  end

  // Stage 3: filter region

  hashed_t hashed_d;

  always_comb begin
    hashed_d = '0;
    hashed_d.ctx = s2_meta_q.ctx;
    hashed_d.tenant = s2_meta_q.tenant;
    hashed_d.family = s2_meta_q.family;
    hashed_d.bank = s2_meta_q.bank;
    hashed_d.enabled = s2_meta_q.enabled;
    for (int unsigned j = 0; j < NB; j++) begin
      hashed_d.probe[j].valid = s2_probe_valid_q[j];
      hashed_d.probe[j].word = (s2_region_base_q | (s2_hash_q[j][WordW-1:0] & s2_region_mask_q))
          & WordMask;
      for (int unsigned b = 0; b < NumBitTests; b++) begin
        hashed_d.probe[j].bit_pos[b] = s2_hash_q[j][WordW+b*BitPosW+:BitPosW];
      end
    end
  end

  logic hashed_valid_q;
  hashed_t hashed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hashed_valid_q <= 1'b0;
    end else begin
      hashed_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      hashed_q <= hashed_d;
    end
  end

  // One cycle ahead of hashed_valid_o, for the filter write decision
  assign hashed_early_valid_o = s2_valid_q;
  assign hashed_valid_o = hashed_valid_q;
  assign hashed_o = hashed_q;

  // Fields the filter does not use: tag, bucket hash bits, tables and defaults
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^{
      adm_i.tag,
      adm_cfg.table_base,
      adm_cfg.table_mask,
      adm_cfg.salt[HashW-1:UsedW],
      adm_cfg.default_valid,
      adm_cfg.default_nexthop
    };
    for (int unsigned row = 0; row < MatrixRows; row++) begin
      unused_inputs ^= ^matrix_i[row][HashW-1:UsedW];
    end
    for (int unsigned j = NB; j < MaxBanks; j++) begin
      unused_inputs ^= ^{adm_cfg.lengths[j], adm_cfg.slot_valid[j]};
    end
  end

  logic [NB-1:0] out_probe_valid;

  for (genvar j = 0; j < NB; j++) begin : gen_out_valid
    assign out_probe_valid[j] = hashed_o.probe[j].valid;
  end

  // Assertions

  `SWL_ASSERT_KNOWN(AdmValidKnown, adm_valid_i)
  `SWL_ASSERT_KNOWN(AdmKnown, adm_valid_i ? adm_meta : '0)
  if (T < MaxTenants) begin : gen_tenant_check
    `SWL_ASSERT(AdmTenantInRange, adm_valid_i |-> adm_i.tenant < tenant_t'(T))
  end
  `SWL_ASSERT_KNOWN(HashedValidKnown, hashed_valid_o)
  `SWL_ASSERT_KNOWN(HashedKnown, hashed_valid_o ? hashed_o : '0)
  `SWL_ASSERT(FixedLatency, adm_valid_i |-> ##3 hashed_valid_o)
  `SWL_ASSERT(EarlyValidAhead, hashed_early_valid_o |=> hashed_valid_o)
  `SWL_ASSERT(EarlyValidNoneAhead, !hashed_early_valid_o |=> !hashed_valid_o)
  `SWL_ASSERT(NoSpuriousOutput, !adm_valid_i |-> ##3 !hashed_valid_o)
  `SWL_ASSERT(CtxPassed, adm_valid_i |-> ##3 hashed_o.ctx == $past(adm_i.ctx, 3))
  `SWL_ASSERT(DisabledHasNoProbe, hashed_valid_o && !hashed_o.enabled |-> out_probe_valid == '0)

endmodule
