// Bloom filter banks. Each hashed lookup reads one word from every bank that
// holds a valid slot and tests its three bits, giving the candidate vector two
// cycles later. A filter write from the update engine waits in a pending
// register and asks admission for a bubble. One cycle ahead of the first
// cycle without a lookup at the RAM stage, it is copied into the flops of its
// bank, which then drive the write.
module swl_bloom
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,

    input logic hashed_early_valid_i,
    input logic hashed_valid_i,
    input hashed_t hashed_i,

    // Filter writes from the update engine
    input logic fw_valid_i,
    output logic fw_ready_o,
    input filter_write_t fw_i,
    output logic hold_req_o,

    output logic  cand_valid_o,
    output cand_t cand_o
);

  `include "swl_assert.svh"

  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned BankAddrW = $clog2(Cfg.bank_words);

  typedef logic [BankAddrW-1:0] bank_addr_t;

  typedef struct packed {
    ctx_t ctx;
    tenant_t tenant;
    family_e family;
    logic bank;
    logic enabled;
  } meta_t;

  // Pending filter write

  logic fw_pending_q;
  filter_write_t fw_q;
  logic hold_q;
  logic fw_take;
  logic fw_fire;

  // The write is decided from the early valid, so the bank port sees only
  // flops of its own bank. A decision in cycle n writes in cycle n + 1, which
  // the hash unit guarantees to have no lookup.
  assign fw_ready_o = !fw_pending_q;
  assign fw_take = fw_valid_i && fw_ready_o;
  assign fw_fire = fw_pending_q && !hashed_early_valid_i;
  assign hold_req_o = hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_pending_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      if (fw_take) begin
        fw_pending_q <= 1'b1;
      end else if (fw_fire) begin
        fw_pending_q <= 1'b0;
      end
      hold_q <= fw_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fw_take) begin
      fw_q <= fw_i;
    end
  end

  // Bank ports

  logic [NB-1:0] bank_hit;
  logic [NB-1:0] bank_read;
  logic [NB-1:0] bank_write_q;
  logic [NB-1:0] write_select_q;
  logic [NB-1:0][FilterW-1:0] bank_rdata;

  // The address select has its own flop, because the write enable already
  // drives the enable pin of every macro of the bank. It is set in every
  // cycle without a lookup in which fw_q names the bank, pending or not, which
  // keeps it distinct from the write enable so that the two are not merged.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_write_q   <= '0;
      write_select_q <= '0;
    end else begin
      bank_write_q   <= fw_fire ? bank_hit : '0;
      write_select_q <= hashed_early_valid_i ? '0 : bank_hit;
    end
  end

  for (genvar j = 0; j < NB; j++) begin : gen_bank
    bank_addr_t   write_word_q;
    filter_word_t write_data_q;
    bank_addr_t   addr;

    assign bank_hit[j]  = (fw_q.bank == slot_t'(j));
    assign bank_read[j] = hashed_valid_i && hashed_i.probe[j].valid;

    // Each bank keeps its own copy of the pending word and address. The copy
    // is loaded only while the write names this bank, which also keeps
    // synthesis from merging the copies back into one register.
    always_ff @(posedge clk_i) begin
      if (bank_hit[j]) begin
        write_word_q <= fw_q.word[BankAddrW-1:0];
        write_data_q <= fw_q.data;
      end
    end

    assign addr = write_select_q[j] ? write_word_q : hashed_i.probe[j].word[BankAddrW-1:0];

    swl_ram_1rw #(
        .Depth(Cfg.bank_words),
        .Width(FilterW)
    ) u_ram (
        .clk_i(clk_i),
        .req_i(bank_read[j] || bank_write_q[j]),
        .we_i(bank_write_q[j]),
        .addr_i(addr),
        .wdata_i(write_data_q),
        .rdata_o(bank_rdata[j])
    );

    `SWL_ASSERT(WriteDataCopied, bank_write_q[j] |-> write_data_q == $past(fw_q.data))
    `SWL_ASSERT(WriteWordCopied, bank_write_q[j] |-> word_t'(write_word_q) == $past(fw_q.word))
  end

  // RAM stage

  logic read_valid_q;
  meta_t read_meta_q;
  logic [NB-1:0] read_probe_valid_q;
  logic [NB-1:0][NumBitTests-1:0][BitPosW-1:0] read_bit_pos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_probe_valid_q <= '0;
    end else begin
      read_valid_q <= hashed_valid_i;
      read_probe_valid_q <= bank_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hashed_valid_i) begin
      read_meta_q.ctx <= hashed_i.ctx;
      read_meta_q.tenant <= hashed_i.tenant;
      read_meta_q.family <= hashed_i.family;
      read_meta_q.bank <= hashed_i.bank;
      read_meta_q.enabled <= hashed_i.enabled;
      for (int unsigned j = 0; j < NB; j++) begin
        read_bit_pos_q[j] <= hashed_i.probe[j].bit_pos;
      end
    end
  end

  // Bit tests

  slot_vec_t cand_d;

  always_comb begin
    cand_d = '0;
    for (int unsigned j = 0; j < NB; j++) begin
      cand_d[j] = read_probe_valid_q[j];
      for (int unsigned b = 0; b < NumBitTests; b++) begin
        cand_d[j] &= bank_rdata[j][read_bit_pos_q[j][b]];
      end
    end
  end

  logic  cand_valid_q;
  cand_t cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      cand_q.ctx <= read_meta_q.ctx;
      cand_q.tenant <= read_meta_q.tenant;
      cand_q.family <= read_meta_q.family;
      cand_q.bank <= read_meta_q.bank;
      cand_q.enabled <= read_meta_q.enabled;
      cand_q.cand <= cand_d;
    end
  end

  assign cand_valid_o = cand_valid_q;
  assign cand_o = cand_q;

  // Word bits above the bank and probes of absent banks
  logic unused_inputs;

  always_comb begin
    unused_inputs = ^fw_q.word;
    for (int unsigned j = 0; j < NB; j++) begin
      unused_inputs ^= ^hashed_i.probe[j].word;
    end
    for (int unsigned j = NB; j < MaxBanks; j++) begin
      unused_inputs ^= ^hashed_i.probe[j];
    end
  end

  // Assertions

  `SWL_ASSERT_KNOWN(HashedValidKnown, hashed_valid_i)
  `SWL_ASSERT_KNOWN(FwValidKnown, fw_valid_i)
  `SWL_ASSERT_HANDSHAKE(FwHandshake, fw_valid_i, fw_ready_o, fw_i)
  `SWL_ASSERT_KNOWN(FwKnown, fw_valid_i ? fw_i : '0)
  if (NB < MaxBanks) begin : gen_bank_check
    `SWL_ASSERT(FwBankInRange, fw_valid_i |-> fw_i.bank < slot_t'(NB))
  end
  if (BankAddrW < WordW) begin : gen_word_check
    `SWL_ASSERT(FwWordInRange, fw_valid_i |-> fw_i.word[WordW-1:BankAddrW] == '0)
  end
  `SWL_ASSERT_KNOWN(HashedEarlyValidKnown, hashed_early_valid_i)
  `SWL_ASSERT(EarlyValidAhead, hashed_early_valid_i |=> hashed_valid_i)
  `SWL_ASSERT(EarlyValidNoneAhead, !hashed_early_valid_i |=> !hashed_valid_i)
  `SWL_ASSERT(HoldWithPending, hold_q |-> fw_pending_q)
  `SWL_ASSERT_ONEHOT0(OneBankWritten, bank_write_q)
  `SWL_ASSERT(WriteNotWithRead, bank_write_q != '0 |-> bank_read == '0 && !hashed_valid_i)
  `SWL_ASSERT(PendingWritten, fw_fire |=> bank_write_q != '0)
  `SWL_ASSERT(WriteSelected, (bank_write_q & ~write_select_q) == '0)
  `SWL_ASSERT_KNOWN(CandValidKnown, cand_valid_o)
  `SWL_ASSERT_KNOWN(CandKnown, cand_valid_o ? cand_o : '0)
  `SWL_ASSERT(FixedLatency, hashed_valid_i |-> ##2 cand_valid_o)
  `SWL_ASSERT(NoSpuriousOutput, !hashed_valid_i |-> ##2 !cand_valid_o)
  `SWL_ASSERT(CtxPassed, hashed_valid_i |-> ##2 cand_o.ctx == $past(hashed_i.ctx, 2))
  `SWL_ASSERT(DisabledHasNoCand, cand_valid_o && !cand_o.enabled |-> cand_o.cand == '0)

endmodule
