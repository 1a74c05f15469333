// One tenant configuration bank: both family blocks and the probe budget.
// The masks and slot valid bits are derived when their register is written,
// and the overlap of the two families a cycle later, so every output comes
// straight from a flop.
module swl_regs_bank
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned BankOffsetW = $clog2(BankStride),
    localparam int unsigned RegionLog2W = 4,
    localparam int unsigned TableLog2W = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Register access, offset inside the bank
    input logic wr_valid_i,
    input logic [BankOffsetW-1:0] offset_i,
    input logic [31:0] wr_data_i,
    output logic [31:0] rd_data_o,

    // Configuration
    output bank_cfg_t cfg_o,
    output logic [1:0][RegionLog2W-1:0] region_log2_o,
    output logic [1:0][TableLog2W-1:0] table_log2_o,
    output logic family_overlap_o
);

  `include "swl_assert.svh"

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned TableBaseW = AddrW - BucketShift;
  localparam int unsigned FamilyShift = $clog2(FamilyStride);
  localparam int unsigned SlotsPerWord = 4;
  localparam int unsigned LengthWords = NB / SlotsPerWord;
  localparam int unsigned LengthWordW = (LengthWords > 1) ? $clog2(LengthWords) : 1;
  localparam int unsigned LengthsBytes = NB;
  localparam int unsigned RegionLog2Lsb = 16;
  localparam int unsigned DefaultValidBit = 31;

  typedef logic [FamilyShift-1:0] fam_offset_t;

  localparam fam_offset_t OffRegion = fam_offset_t'(FamRegionOffset);
  localparam fam_offset_t OffTableLo = fam_offset_t'(FamTableLoOffset);
  localparam fam_offset_t OffTableHi = fam_offset_t'(FamTableHiOffset);
  localparam fam_offset_t OffTableLog2 = fam_offset_t'(FamTableLog2Offset);
  localparam fam_offset_t OffSaltLo = fam_offset_t'(FamSaltLoOffset);
  localparam fam_offset_t OffSaltHi = fam_offset_t'(FamSaltHiOffset);
  localparam fam_offset_t OffDefault = fam_offset_t'(FamDefaultOffset);

  function automatic word_t region_mask(logic [RegionLog2W-1:0] log2);
    word_t mask;
    for (int unsigned i = 0; i < WordW; i++) begin
      mask[i] = (i < 32'(log2));
    end
    return mask;
  endfunction

  function automatic bucket_idx_t table_mask(logic [TableLog2W-1:0] log2);
    bucket_idx_t mask;
    for (int unsigned i = 0; i < BucketIdxW; i++) begin
      mask[i] = (i < 32'(log2));
    end
    return mask;
  endfunction

  // Access decode

  logic is_budget;
  logic family;
  fam_offset_t fam_offset;
  logic is_lengths;
  logic [LengthWordW-1:0] length_word;
  len_t [SlotsPerWord-1:0] wr_lengths;

  assign is_budget = (32'(offset_i) == BankBudgetOffset);
  assign family = offset_i[FamilyShift];
  assign fam_offset = offset_i[FamilyShift-1:0];
  assign is_lengths = (32'(fam_offset) < LengthsBytes);
  assign length_word = fam_offset[2+:LengthWordW];
  assign wr_lengths = wr_data_i;

  // Storage

  logic [1:0][NB-1:0][LenW-1:0] lengths_q;
  logic [1:0][NB-1:0] slot_valid_q;
  word_t [1:0] region_base_q;
  logic [1:0][RegionLog2W-1:0] region_log2_q;
  word_t [1:0] region_mask_q;
  logic [1:0][TableBaseW-1:0] table_base_q;
  logic [1:0][TableLog2W-1:0] table_log2_q;
  bucket_idx_t [1:0] table_mask_q;
  hash_t [1:0] salt_q;
  logic [1:0] default_valid_q;
  nexthop_t [1:0] default_nexthop_q;
  budget_t budget_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lengths_q <= {(2 * NB) {LenUnused}};
      slot_valid_q <= '0;
      region_base_q <= '0;
      region_log2_q <= '0;
      region_mask_q <= '0;
      table_base_q <= '0;
      table_log2_q <= '0;
      table_mask_q <= '0;
      salt_q <= '0;
      default_valid_q <= '0;
      default_nexthop_q <= '0;
      budget_q <= '0;
    end else if (wr_valid_i) begin
      if (is_budget) begin
        budget_q <= wr_data_i[BudgetW-1:0];
      end else if (is_lengths) begin
        for (int unsigned s = 0; s < SlotsPerWord; s++) begin
          lengths_q[family][SlotsPerWord*length_word+s] <= wr_lengths[s];
          slot_valid_q[family][SlotsPerWord*length_word+s] <= (wr_lengths[s] != LenUnused);
        end
      end else begin
        unique case (fam_offset)
          OffRegion: begin
            region_base_q[family] <= wr_data_i[WordW-1:0];
            region_log2_q[family] <= wr_data_i[RegionLog2Lsb+:RegionLog2W];
            region_mask_q[family] <= region_mask(wr_data_i[RegionLog2Lsb+:RegionLog2W]);
          end
          OffTableLo: begin
            table_base_q[family][31-BucketShift:0] <= wr_data_i[31:BucketShift];
          end
          OffTableHi: begin
            table_base_q[family][TableBaseW-1:32-BucketShift] <= wr_data_i[AddrW-33:0];
          end
          OffTableLog2: begin
            table_log2_q[family] <= wr_data_i[TableLog2W-1:0];
            table_mask_q[family] <= table_mask(wr_data_i[TableLog2W-1:0]);
          end
          OffSaltLo: begin
            salt_q[family][31:0] <= wr_data_i;
          end
          OffSaltHi: begin
            salt_q[family][HashW-1:32] <= wr_data_i;
          end
          OffDefault: begin
            default_valid_q[family]   <= wr_data_i[DefaultValidBit];
            default_nexthop_q[family] <= wr_data_i[NextHopW-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  // Read word

  always_comb begin
    rd_data_o = '0;
    if (is_budget) begin
      rd_data_o[BudgetW-1:0] = budget_q;
    end else if (is_lengths) begin
      for (int unsigned s = 0; s < SlotsPerWord; s++) begin
        rd_data_o[LenW*s+:LenW] = lengths_q[family][SlotsPerWord*length_word+s];
      end
    end else begin
      unique case (fam_offset)
        OffRegion: begin
          rd_data_o[WordW-1:0] = region_base_q[family];
          rd_data_o[RegionLog2Lsb+:RegionLog2W] = region_log2_q[family];
        end
        OffTableLo: rd_data_o[31:BucketShift] = table_base_q[family][31-BucketShift:0];
        OffTableHi: rd_data_o[AddrW-33:0] = table_base_q[family][TableBaseW-1:32-BucketShift];
        OffTableLog2: rd_data_o[TableLog2W-1:0] = table_log2_q[family];
        OffSaltLo: rd_data_o = salt_q[family][31:0];
        OffSaltHi: rd_data_o = salt_q[family][HashW-1:32];
        OffDefault: begin
          rd_data_o[DefaultValidBit] = default_valid_q[family];
          rd_data_o[NextHopW-1:0] = default_nexthop_q[family];
        end
        default: ;
      endcase
    end
  end

  // Outputs; slots past NB stay unused
  always_comb begin
    cfg_o.budget = budget_q;
    for (int unsigned f = 0; f < 2; f++) begin
      cfg_o.family[f].lengths = {MaxBanks{LenUnused}};
      cfg_o.family[f].slot_valid = '0;
      for (int unsigned j = 0; j < NB; j++) begin
        cfg_o.family[f].lengths[j] = lengths_q[f][j];
        cfg_o.family[f].slot_valid[j] = slot_valid_q[f][j];
      end
      cfg_o.family[f].region_base = region_base_q[f];
      cfg_o.family[f].region_mask = region_mask_q[f];
      cfg_o.family[f].table_base = {table_base_q[f], BucketShift'(0)};
      cfg_o.family[f].table_mask = table_mask_q[f];
      cfg_o.family[f].salt = salt_q[f];
      cfg_o.family[f].default_valid = default_valid_q[f];
      cfg_o.family[f].default_nexthop = default_nexthop_q[f];
    end
  end

  assign region_log2_o = region_log2_q;
  assign table_log2_o  = table_log2_q;

  // Both families with a valid slot and their regions or tables overlapping.
  // The compares are as wide as a table base, so we register the result here
  // rather than compare behind the tenant mux of a check. With the register
  // inside the overlap units it lags a write by two cycles, and no check reads
  // it that early: the next APB access is checked three cycles after a write
  // at the soonest, and a switch of this tenant restarts its scan on the write.
  logic regions_meet;
  logic tables_meet;
  logic family_overlap;
  logic family_overlap_q;

  swl_regs_overlap #(
      .BaseW(WordW),
      .Log2W(RegionLog2W)
  ) u_region_overlap (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_base_i(region_base_q[0]),
      .a_log2_i(region_log2_q[0]),
      .b_base_i(region_base_q[1]),
      .b_log2_i(region_log2_q[1]),
      .overlap_o(regions_meet)
  );

  swl_regs_overlap #(
      .BaseW(TableBaseW),
      .Log2W(TableLog2W)
  ) u_table_overlap (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_base_i(table_base_q[0]),
      .a_log2_i(table_log2_q[0]),
      .b_base_i(table_base_q[1]),
      .b_log2_i(table_log2_q[1]),
      .overlap_o(tables_meet)
  );

  assign family_overlap = (slot_valid_q[0] != '0) && (slot_valid_q[1] != '0) &&
                          (regions_meet || tables_meet);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      family_overlap_q <= 1'b0;
    end else begin
      family_overlap_q <= family_overlap;
    end
  end

  assign family_overlap_o = family_overlap_q;

  // Derived flops agree with their source fields
  for (genvar f = 0; f < 2; f++) begin : gen_check
    `SWL_ASSERT(RegionMaskDerived, region_mask_q[f] == region_mask(region_log2_q[f]))
    `SWL_ASSERT(TableMaskDerived, table_mask_q[f] == table_mask(table_log2_q[f]))
    for (genvar j = 0; j < NB; j++) begin : gen_slot
      `SWL_ASSERT(SlotValidDerived, slot_valid_q[f][j] == (lengths_q[f][j] != LenUnused))
    end
  end

  `SWL_ASSERT(FamilyOverlapSettled, !$past(wr_valid_i) && !$past(wr_valid_i, 2)
                                    |-> family_overlap_q == family_overlap)
  `SWL_ASSERT_KNOWN(WriteKnown, wr_valid_i)
  `SWL_ASSERT_KNOWN(WriteDataKnown, wr_valid_i ? {offset_i, wr_data_i} : '0)

endmodule
