// Per-tenant statistics counters of the register file. Events from the
// datapath are registered on entry and counted a cycle later into 48-bit
// counters that wrap. A read decodes its counter in the APB setup cycle and
// selects the word in the first access cycle, where a LO read also copies
// bits 47:32 of the same counter into that counter's holding register. The HI
// word returns the holding register, so software never sees a torn value.
module swl_regs_stats
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1,
    localparam int unsigned CounterIdxW = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Events
    input stat_event_t lookup_stat_i,
    input stat_event_t read_stat_i,
    input stat_event_t fp_read_stat_i,
    input logic [T-1:0] adm_stall_i,
    input logic [T-1:0] credit_stall_i,

    // Read: decode in the setup cycle, select in the first access cycle
    input logic rd_setup_i,
    input logic [TenantIdxW-1:0] rd_tenant_i,
    input logic [CounterIdxW-1:0] rd_counter_i,
    input logic rd_high_i,
    input logic rd_access_i,
    output logic [31:0] rd_data_o,

    // Write-1 clear of one tenant's counters
    input logic clear_valid_i,
    input logic [TenantIdxW-1:0] clear_tenant_i
);

  `include "swl_assert.svh"

  localparam int unsigned CounterBytes = 8;
  localparam int unsigned NumCounters = 5;
  localparam int unsigned LowW = 32;
  localparam int unsigned HighW = StatW - LowW;
  localparam int unsigned SplitW = LowW / 2;
  localparam int unsigned StepW = 2;

  localparam int unsigned CounterLookups = StatLookupsOffset / CounterBytes;
  localparam int unsigned CounterReads = StatReadsOffset / CounterBytes;
  localparam int unsigned CounterFpReads = StatFpReadsOffset / CounterBytes;
  localparam int unsigned CounterAdmStall = StatAdmStallOffset / CounterBytes;
  localparam int unsigned CounterCreditStall = StatCreditStallOffset / CounterBytes;

  typedef logic [LowW-1:0] stat_low_t;
  typedef logic [HighW-1:0] stat_high_t;
  typedef logic [StepW-1:0] step_t;

  // Events, decoded per tenant and registered, so the adders start from flops

  function automatic step_t event_step(stat_event_t stat_event, tenant_t tenant);
    return (stat_event.valid && (stat_event.tenant == tenant)) ? stat_event.count : '0;
  endfunction

  step_t [T-1:0][NumCounters-1:0] step_d;
  step_t [T-1:0][NumCounters-1:0] step_q;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      step_d[t][CounterLookups] = event_step(lookup_stat_i, tenant_t'(t));
      step_d[t][CounterReads] = event_step(read_stat_i, tenant_t'(t));
      step_d[t][CounterFpReads] = event_step(fp_read_stat_i, tenant_t'(t));
      step_d[t][CounterAdmStall] = step_t'(adm_stall_i[t]);
      step_d[t][CounterCreditStall] = step_t'(credit_stall_i[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step_d;
    end
  end

  // Counters. The carry out of bit 31 is registered and added to the upper
  // half a cycle later, so no adder spans all 48 bits. The count is then
  // {upper + carry, lower} at every cycle.

  stat_low_t [T-1:0][NumCounters-1:0] low_q;
  stat_high_t [T-1:0][NumCounters-1:0] high_q;
  logic [T-1:0][NumCounters-1:0] carry_q;
  stat_high_t [T-1:0][NumCounters-1:0] held_q;

  for (genvar t = 0; t < T; t++) begin : gen_tenant
    logic clear;

    assign clear = clear_valid_i && (clear_tenant_i == TenantIdxW'(t));

    // A clear replaces the sum by this cycle's step, so that event still counts
    for (genvar k = 0; k < NumCounters; k++) begin : gen_counter
      logic [SplitW:0] bottom_sum;
      logic bottom_carry;
      logic [SplitW:0] top_sum;
      logic top_near_q;

      // The carry out of bit 15 comes from a flag registered beside the
      // count (bits 15:1 all ones) rather than from the bottom adder. Synthesis
      // rebuilt the carry select of the two halves into one 32-bit ripple, and
      // the flag keeps bit 0 out of the top half's path. It relies on steps of
      // at most 2.
      assign bottom_sum = {1'b0, low_q[t][k][SplitW-1:0]} + (SplitW + 1)'(step_q[t][k]);
      assign bottom_carry = top_near_q && (step_q[t][k][1] || (step_q[t][k][0] && low_q[t][k][0]));
      assign top_sum = {1'b0, low_q[t][k][LowW-1:SplitW]} + (SplitW + 1)'(bottom_carry);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          low_q[t][k]   <= '0;
          high_q[t][k]  <= '0;
          carry_q[t][k] <= 1'b0;
          top_near_q    <= 1'b0;
        end else if (clear) begin
          low_q[t][k]   <= stat_low_t'(step_q[t][k]);
          high_q[t][k]  <= '0;
          carry_q[t][k] <= 1'b0;
          top_near_q    <= 1'b0;
        end else begin
          low_q[t][k]   <= {top_sum[SplitW-1:0], bottom_sum[SplitW-1:0]};
          high_q[t][k]  <= high_q[t][k] + stat_high_t'(carry_q[t][k]);
          carry_q[t][k] <= top_sum[SplitW];
          top_near_q    <= &bottom_sum[SplitW-1:1];
        end
      end

      `SWL_ASSERT(NearFlagMatches, top_near_q == &low_q[t][k][SplitW-1:1])
      `SWL_ASSERT(BottomCarryMatches, bottom_carry == bottom_sum[SplitW])
    end
  end

  // Read select, one-hot over the counters

  logic [T-1:0][NumCounters-1:0] select_d;
  logic [T-1:0][NumCounters-1:0] select_q;
  logic read_high_q;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      for (int unsigned k = 0; k < NumCounters; k++) begin
        select_d[t][k] = (rd_tenant_i == TenantIdxW'(t)) && (rd_counter_i == CounterIdxW'(k));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
      read_high_q <= 1'b0;
    end else if (rd_setup_i) begin
      select_q <= select_d;
      read_high_q <= rd_high_i;
    end
  end

  // Read word and holding registers

  stat_low_t low_word;
  stat_high_t upper_word;
  logic upper_carry;
  stat_high_t held_word;

  always_comb begin
    low_word = '0;
    upper_word = '0;
    upper_carry = 1'b0;
    held_word = '0;
    for (int unsigned t = 0; t < T; t++) begin
      for (int unsigned k = 0; k < NumCounters; k++) begin
        low_word |= {LowW{select_q[t][k]}} & low_q[t][k];
        upper_word |= {HighW{select_q[t][k]}} & high_q[t][k];
        upper_carry |= select_q[t][k] & carry_q[t][k];
        held_word |= {HighW{select_q[t][k]}} & held_q[t][k];
      end
    end
  end

  assign rd_data_o = read_high_q ? 32'(held_word) : low_word;

  // One incrementer after the select settles the pending carry of the read counter
  stat_high_t upper_now;

  assign upper_now = upper_word + stat_high_t'(upper_carry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (rd_access_i && !read_high_q) begin
      for (int unsigned t = 0; t < T; t++) begin
        for (int unsigned k = 0; k < NumCounters; k++) begin
          if (select_q[t][k]) begin
            held_q[t][k] <= upper_now;
          end
        end
      end
    end
  end

  // Event inputs

  `SWL_ASSERT_KNOWN(EventsKnown, {lookup_stat_i.valid, read_stat_i.valid, fp_read_stat_i.valid,
                                  adm_stall_i, credit_stall_i})
  `SWL_ASSERT_KNOWN(EventTenantsKnown, {lookup_stat_i.valid ? lookup_stat_i.tenant : '0,
                                        read_stat_i.valid ? read_stat_i.tenant : '0,
                                        fp_read_stat_i.valid ? fp_read_stat_i.tenant : '0})
  `SWL_ASSERT(LookupTenantInRange, lookup_stat_i.valid |-> 32'(lookup_stat_i.tenant) < T)
  `SWL_ASSERT(ReadTenantInRange, read_stat_i.valid |-> 32'(read_stat_i.tenant) < T)
  `SWL_ASSERT(FpReadTenantInRange, fp_read_stat_i.valid |-> 32'(fp_read_stat_i.tenant) < T)
  `SWL_ASSERT(LookupCountsOne, lookup_stat_i.valid |-> lookup_stat_i.count == 2'd1)
  `SWL_ASSERT(ReadCountsOne, read_stat_i.valid |-> read_stat_i.count == 2'd1)
  `SWL_ASSERT(FpReadCountsOneOrTwo,
              fp_read_stat_i.valid |-> fp_read_stat_i.count inside {2'd1, 2'd2})

  // Select and clear
  `SWL_ASSERT_ONEHOT0(OneCounterSelected, select_q)
  `SWL_ASSERT_KNOWN(SetupKnown, rd_setup_i)
  `SWL_ASSERT_KNOWN(AccessKnown, rd_access_i)
  `SWL_ASSERT_KNOWN(ClearKnown, clear_valid_i)
  `SWL_ASSERT(ClearTenantInRange, clear_valid_i |-> 32'(clear_tenant_i) < T)

endmodule
