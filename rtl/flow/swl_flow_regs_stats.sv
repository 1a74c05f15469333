// Statistics counters of the flow table register file: eight per tenant and
// the global ones after them. Events and clears are registered on entry and
// applied a cycle later to 48-bit counters built from two 24-bit halves. A read
// selects its counter in the APB setup cycle, and a LO read copies bits 47:32
// into that counter's holding register, which the HI read returns.
module swl_flow_regs_stats
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned TenantCounters = 8,
    localparam int unsigned GlobalCounters = 2 + DepthBins,
    localparam int unsigned Counters = T * TenantCounters + GlobalCounters,
    localparam int unsigned CounterIdxW = $clog2(Counters)
) (
    input logic clk_i,
    input logic rst_ni,

    // Events
    input flow_stat_t stat_i,
    input logic [T-1:0] credit_stall_i,

    // Read: select in the setup cycle, copy the holding register on access
    input logic read_setup_i,
    input logic [CounterIdxW-1:0] read_counter_i,
    input logic read_high_i,
    input logic read_access_i,
    output logic [31:0] read_data_o,

    // Clears
    input logic clear_tenant_valid_i,
    input tenant_t clear_tenant_i,
    input logic clear_global_i
);

  `include "swl_assert.svh"

  localparam int unsigned HalfW = StatW / 2;
  localparam int unsigned HeldW = StatW - 32;

  // Tenant counters, in register order
  localparam int unsigned CountLookups = 0;
  localparam int unsigned CountHits = 1;
  localparam int unsigned CountMisses = 2;
  localparam int unsigned CountInserts = 3;
  localparam int unsigned CountInsertFails = 4;
  localparam int unsigned CountDeletes = 5;
  localparam int unsigned CountAged = 6;
  localparam int unsigned CountCreditStall = 7;

  // Global counters, after the tenants' own
  localparam int unsigned GlobalBase = T * TenantCounters;
  localparam int unsigned CountMoves = GlobalBase;
  localparam int unsigned CountPasses = GlobalBase + 1;
  localparam int unsigned CountDepth = GlobalBase + 2;

  typedef logic [HalfW-1:0] half_t;
  typedef logic [HeldW-1:0] held_t;

  // Events, decoded per counter and registered

  logic [Counters-1:0] step_d;
  logic [Counters-1:0] step_q;

  always_comb begin
    step_d = '0;
    for (int unsigned t = 0; t < T; t++) begin
      step_d[t*TenantCounters+CountLookups] =
          stat_i.lookup && (stat_i.lookup_tenant == tenant_t'(t));
      step_d[t*TenantCounters+CountHits] = stat_i.hit && (stat_i.result_tenant == tenant_t'(t));
      step_d[t*TenantCounters+CountMisses] = stat_i.miss && (stat_i.result_tenant == tenant_t'(t));
      step_d[t*TenantCounters+CountInserts] = stat_i.insert && (stat_i.cmd_tenant == tenant_t'(t));
      step_d[t*TenantCounters+CountInsertFails] =
          stat_i.insert_fail && (stat_i.cmd_tenant == tenant_t'(t));
      step_d[t*TenantCounters+CountDeletes] =
          stat_i.delete_done && (stat_i.cmd_tenant == tenant_t'(t));
      step_d[t*TenantCounters+CountAged] = stat_i.aged && (stat_i.cmd_tenant == tenant_t'(t));
      step_d[t*TenantCounters+CountCreditStall] = credit_stall_i[t];
    end
    step_d[CountMoves]  = stat_i.move;
    step_d[CountPasses] = stat_i.pass;
    for (int unsigned b = 0; b < DepthBins; b++) begin
      step_d[CountDepth+b] = stat_i.depth_valid && (stat_i.depth == DepthBinW'(b));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else begin
      step_q <= step_d;
    end
  end

  // Clears, registered so that the APB decode stays off the counters. A
  // clear lands with the step of its own cycle, which is then the first event
  // counted after it, and drops the events counted before.

  logic [Counters-1:0] clear_d;
  logic [Counters-1:0] clear_q;

  always_comb begin
    clear_d = '0;
    for (int unsigned t = 0; t < T; t++) begin
      for (int unsigned k = 0; k < TenantCounters; k++) begin
        clear_d[t*TenantCounters+k] = clear_tenant_valid_i && (clear_tenant_i == tenant_t'(t));
      end
    end
    for (int unsigned k = GlobalBase; k < Counters; k++) begin
      clear_d[k] = clear_global_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
    end else begin
      clear_q <= clear_d;
    end
  end

  // Counters. The upper half counts when the lower half wraps, which a flag
  // registered beside it predicts, so the count is exact at every cycle.

  half_t [Counters-1:0] low_q;
  half_t [Counters-1:0] high_q;
  logic  [Counters-1:0] low_full_q;

  for (genvar c = 0; c < Counters; c++) begin : gen_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q[c] <= '0;
        high_q[c] <= '0;
        low_full_q[c] <= 1'b0;
      end else if (clear_q[c]) begin
        low_q[c] <= half_t'(step_q[c]);
        high_q[c] <= '0;
        low_full_q[c] <= 1'b0;
      end else if (step_q[c]) begin
        low_q[c] <= low_q[c] + half_t'(1);
        high_q[c] <= high_q[c] + half_t'(low_full_q[c]);
        low_full_q[c] <= (low_q[c] == {{(HalfW - 1) {1'b1}}, 1'b0});
      end
    end

    `SWL_ASSERT(LowFullMatches, low_full_q[c] == (&low_q[c]))
  end

  // Read select and data

  logic [Counters-1:0] select_q;
  logic read_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
      read_high_q <= 1'b0;
    end else if (read_setup_i) begin
      for (int unsigned c = 0; c < Counters; c++) begin
        select_q[c] <= (read_counter_i == CounterIdxW'(c));
      end
      read_high_q <= read_high_i;
    end
  end

  logic [StatW-1:0] count_word;
  held_t held_word;
  held_t [Counters-1:0] held_q;

  always_comb begin
    count_word = '0;
    held_word  = '0;
    for (int unsigned c = 0; c < Counters; c++) begin
      count_word |= {StatW{select_q[c]}} & {high_q[c], low_q[c]};
      held_word |= {HeldW{select_q[c]}} & held_q[c];
    end
  end

  assign read_data_o = read_high_q ? 32'(held_word) : count_word[31:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (read_access_i && !read_high_q) begin
      for (int unsigned c = 0; c < Counters; c++) begin
        if (select_q[c]) begin
          held_q[c] <= count_word[StatW-1:32];
        end
      end
    end
  end

  // Assertions

  `SWL_ASSERT_ONEHOT0(OneCounterSelected, select_q)
  `SWL_ASSERT_KNOWN(StepsKnown, step_d)
  `SWL_ASSERT_KNOWN(ReadKnown, {read_setup_i, read_access_i})
  `SWL_ASSERT_KNOWN(ClearKnown, {clear_tenant_valid_i, clear_global_i})
  `SWL_ASSERT(ReadInRange, read_setup_i |-> 32'(read_counter_i) < Counters)
  `SWL_ASSERT(ClearTenantInRange, clear_tenant_valid_i |-> 32'(clear_tenant_i) < T)

endmodule
