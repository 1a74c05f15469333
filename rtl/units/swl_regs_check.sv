// Configuration checks of one bank against its tenant's window, one bit per
// failing check as CHECK_STATUS shows them. The result is combinational, and
// the register file registers it at the start of an enabling TENANT_CTRL
// write or uses it in the decision cycle of an epoch switch. The overlap of
// the two families comes registered from the bank.
module swl_regs_check
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned RegionLog2W = 4,
    localparam int unsigned TableLog2W = 6,
    localparam int unsigned WindowLog2W = 6,
    localparam int unsigned WindowBaseW = AddrW - $clog2(BucketBytes)
) (
    input logic clk_i,
    input logic rst_ni,

    /* verilator lint_off UNUSEDSIGNAL */
    // Salt and default route need no check
    input bank_cfg_t bank_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [1:0][RegionLog2W-1:0] region_log2_i,
    input logic [1:0][TableLog2W-1:0] table_log2_i,
    input logic [WindowBaseW-1:0] window_base_i,
    input logic [WindowLog2W-1:0] window_log2_i,
    input logic [WindowBaseW-1:0] window_mask_i,
    input logic family_overlap_i,

    output bank_fail_t fail_o
);

  `include "swl_assert.svh"

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned BucketShift = $clog2(BucketBytes);
  localparam int unsigned BankWordsLog2 = $clog2(Cfg.bank_words);
  localparam int unsigned WindowLog2Min = BucketShift;
  localparam int unsigned WindowLog2Max = AddrW;
  localparam int unsigned TableLog2Max = BucketIdxW;
  localparam int unsigned V4LenMax = 32;
  localparam int unsigned V6LenMax = KeyW;

  // Window

  logic window_ok;

  assign window_ok = (32'(window_log2_i) >= WindowLog2Min) &&
                     (32'(window_log2_i) <= WindowLog2Max) &&
                     ((window_base_i & window_mask_i) == '0);

  // Per family

  logic [1:0] has_slot;
  logic [1:0] slots_ok;
  logic [1:0] region_ok;
  logic [1:0] table_ok;

  for (genvar f = 0; f < 2; f++) begin : gen_family
    logic [NB-1:0][LenW-1:0] lengths;
    logic [NB-1:0] slot_valid;
    word_t region_base;
    word_t region_mask;
    logic [WindowBaseW-1:0] table_base;
    bucket_idx_t table_mask;
    logic [NB-1:0] slot_ok;

    assign lengths = bank_i.family[f].lengths[NB-1:0];
    assign slot_valid = bank_i.family[f].slot_valid[NB-1:0];
    assign region_base = bank_i.family[f].region_base;
    assign region_mask = bank_i.family[f].region_mask;
    assign table_base = bank_i.family[f].table_base[AddrW-1:BucketShift];
    assign table_mask = bank_i.family[f].table_mask;

    // Valid slots first, strictly decreasing, within the family's key width
    for (genvar j = 0; j < NB; j++) begin : gen_slot
      logic length_ok;

      assign length_ok = 32'(lengths[j]) <= ((f == FamilyV4) ? V4LenMax : V6LenMax);

      if (j == 0) begin : gen_first
        assign slot_ok[j] = !slot_valid[j] || length_ok;
      end else begin : gen_next
        assign slot_ok[j] = !slot_valid[j] ||
                            (length_ok && slot_valid[j-1] &&
                             (lengths[j-1] > lengths[j]));
      end
    end

    assign has_slot[f] = |slot_valid;

    // Region aligned to its size and inside the bank
    assign region_ok[f] = (32'(region_log2_i[f]) <= BankWordsLog2) &&
                          ((region_base & region_mask) == '0) &&
                          (32'(region_base) < Cfg.bank_words);

    // Table aligned to its size and inside the window
    assign table_ok[f] = (32'(table_log2_i[f]) <= TableLog2Max) &&
                         ((table_base & table_mask) == '0) &&
                         (32'(table_log2_i[f]) + BucketShift <= 32'(window_log2_i)) &&
                         (((table_base ^ window_base_i) & ~window_mask_i) == '0);

    assign slots_ok[f] = &slot_ok;
  end

  // Budget
  logic budget_ok;

  assign budget_ok = (bank_i.budget != '0) && (32'(bank_i.budget) <= Cfg.budget_max);

  always_comb begin
    fail_o = '0;
    fail_o[CheckWindow] = !window_ok;
    fail_o[CheckLengths] = !(&slots_ok);
    fail_o[CheckRegion] = |(has_slot & ~region_ok);
    fail_o[CheckTable] = |(has_slot & ~table_ok);
    fail_o[CheckFamilyOverlap] = family_overlap_i;
    fail_o[CheckBudget] = !budget_ok;
  end

  // Inputs as the register file keeps them

  function automatic logic [WindowBaseW-1:0] low_ones(int unsigned count);
    logic [WindowBaseW-1:0] ones;
    for (int unsigned i = 0; i < WindowBaseW; i++) begin
      ones[i] = (i < count);
    end
    return ones;
  endfunction

  for (genvar f = 0; f < 2; f++) begin : gen_input_check
    word_t region_ones;
    bucket_idx_t table_ones;

    assign region_ones = word_t'(low_ones(32'(region_log2_i[f])));
    assign table_ones  = bucket_idx_t'(low_ones(32'(table_log2_i[f])));

    `SWL_ASSERT(RegionMaskMatchesLog2, bank_i.family[f].region_mask == region_ones)
    `SWL_ASSERT(TableMaskMatchesLog2, bank_i.family[f].table_mask == table_ones)
    `SWL_ASSERT(TableBaseAligned64, bank_i.family[f].table_base[BucketShift-1:0] == '0)
  end

  `SWL_ASSERT_KNOWN(FailKnown, fail_o)

endmodule
