// Per-tenant statistics counters of the register file. Events from the
// datapath are registered on entry and counted a cycle later into 48-bit
// counters that wrap. A read selects its word in the APB setup cycle, and a
// read of a LO word copies bits 47:32 of the same counter into that counter's
// holding register, which the HI word returns, so software never sees a torn
// value.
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

    // Read selection in the setup cycle
    input logic rd_capture_i,
    input logic [TenantIdxW-1:0] rd_tenant_i,
    input logic [CounterIdxW-1:0] rd_counter_i,
    input logic rd_high_i,
    output logic [31:0] rd_data_o,

    // Write-1 clear of one tenant's counters
    input logic clear_valid_i,
    input logic [TenantIdxW-1:0] clear_tenant_i
);

  `include "swl_assert.svh"

  localparam int unsigned CounterBytes = 8;
  localparam int unsigned NumCounters = 5;
  localparam int unsigned HighW = StatW - 32;
  localparam int unsigned StepW = 2;

  localparam int unsigned CntLookups = StatLookupsOffset / CounterBytes;
  localparam int unsigned CntReads = StatReadsOffset / CounterBytes;
  localparam int unsigned CntFpReads = StatFpReadsOffset / CounterBytes;
  localparam int unsigned CntAdmStall = StatAdmStallOffset / CounterBytes;
  localparam int unsigned CntCreditStall = StatCreditStallOffset / CounterBytes;

  typedef logic [StatW-1:0] stat_t;
  typedef logic [HighW-1:0] stat_high_t;
  typedef logic [StepW-1:0] step_t;

  // Registered events

  stat_event_t lookup_q;
  stat_event_t read_q;
  stat_event_t fp_read_q;
  logic [T-1:0] adm_stall_q;
  logic [T-1:0] credit_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q <= '0;
      read_q <= '0;
      fp_read_q <= '0;
      adm_stall_q <= '0;
      credit_stall_q <= '0;
    end else begin
      lookup_q <= lookup_stat_i;
      read_q <= read_stat_i;
      fp_read_q <= fp_read_stat_i;
      adm_stall_q <= adm_stall_i;
      credit_stall_q <= credit_stall_i;
    end
  end

  function automatic step_t event_step(stat_event_t stat_event, tenant_t tenant);
    return (stat_event.valid && (stat_event.tenant == tenant)) ? stat_event.count : '0;
  endfunction

  // Counters

  stat_t [T-1:0][NumCounters-1:0] count_q;
  stat_high_t [T-1:0][NumCounters-1:0] held_q;

  for (genvar t = 0; t < T; t++) begin : gen_tenant
    step_t [NumCounters-1:0] step;
    logic clear;

    assign step[CntLookups] = event_step(lookup_q, tenant_t'(t));
    assign step[CntReads] = event_step(read_q, tenant_t'(t));
    assign step[CntFpReads] = event_step(fp_read_q, tenant_t'(t));
    assign step[CntAdmStall] = step_t'(adm_stall_q[t]);
    assign step[CntCreditStall] = step_t'(credit_stall_q[t]);
    assign clear = clear_valid_i && (clear_tenant_i == TenantIdxW'(t));

    // The clear goes ahead of the add, so an event of the clear's own cycle is kept
    for (genvar k = 0; k < NumCounters; k++) begin : gen_counter
      stat_t base;

      assign base = clear ? '0 : count_q[t][k];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q[t][k] <= '0;
        end else begin
          count_q[t][k] <= base + stat_t'(step[k]);
        end
      end
    end
  end

  // Read word and holding registers

  logic [T-1:0][NumCounters-1:0] selected;

  always_comb begin
    rd_data_o = '0;
    for (int unsigned t = 0; t < T; t++) begin
      for (int unsigned k = 0; k < NumCounters; k++) begin
        selected[t][k] = (rd_tenant_i == TenantIdxW'(t)) && (rd_counter_i == CounterIdxW'(k));
        if (selected[t][k]) begin
          rd_data_o = rd_high_i ? 32'(held_q[t][k]) : count_q[t][k][31:0];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (rd_capture_i && !rd_high_i) begin
      for (int unsigned t = 0; t < T; t++) begin
        for (int unsigned k = 0; k < NumCounters; k++) begin
          if (selected[t][k]) begin
            held_q[t][k] <= count_q[t][k][StatW-1:32];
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
  `SWL_ASSERT_ONEHOT0(OneCounterSelected, selected)
  `SWL_ASSERT_KNOWN(CaptureKnown, rd_capture_i)
  `SWL_ASSERT_KNOWN(ClearKnown, clear_valid_i)
  `SWL_ASSERT(ClearTenantInRange, clear_valid_i |-> 32'(clear_tenant_i) < T)

endmodule
