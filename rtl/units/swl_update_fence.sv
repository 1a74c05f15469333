// Undecided lookups per tenant and generation, for the DELETE fence
module swl_update_fence
  import swl_lpm_pkg::*;
#(
    parameter  cfg_t        Cfg = CfgLarge,
    localparam int unsigned T   = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,

    input logic adm_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only context and tenant are recorded
    input lookup_t adm_i,
    input logic decision_valid_i,
    // Only the context is needed
    input decision_t decision_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Generations flipped by the DELETE turns, per tenant
    input logic [T-1:0] flip_i,

    // No lookup of the old generation is undecided
    output logic [T-1:0] drained_o
);

  `include "swl_assert.svh"

  localparam int unsigned C = Cfg.num_ctx;
  localparam int unsigned CtxIdW = $clog2(C);
  localparam int unsigned TenantIdxW = $clog2(T);
  localparam int unsigned CountW = $clog2(C + 1);

  typedef logic [CountW-1:0] count_t;

  typedef struct packed {
    logic [TenantIdxW-1:0] tenant;
    logic generation;
  } record_t;

  localparam int unsigned RecordW = $bits(record_t);

  logic [T-1:0] generation_q;
  count_t [T-1:0][1:0] count_q;
  record_t adm_record;
  record_t dec_record;
  logic [RecordW-1:0] dec_rdata;
  logic dec_valid_q;
  logic [TenantIdxW-1:0] adm_tenant;

  assign adm_tenant = adm_i.tenant[TenantIdxW-1:0];
  assign adm_record = '{tenant: adm_tenant, generation: generation_q[adm_tenant]};

  // Tenant and generation of every lookup in flight
  swl_ram_1r1w #(
      .Depth(C),
      .Width(RecordW)
  ) u_records (
      .clk_i  (clk_i),
      .we_i   (adm_valid_i),
      .waddr_i(adm_i.ctx[CtxIdW-1:0]),
      .wdata_i(adm_record),
      .re_i   (decision_valid_i),
      .raddr_i(decision_i.ctx[CtxIdW-1:0]),
      .rdata_o(dec_rdata)
  );

  assign dec_record = record_t'(dec_rdata);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_valid_q <= 1'b0;
    end else begin
      dec_valid_q <= decision_valid_i;
    end
  end

  // Counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= '0;
      count_q <= '0;
    end else begin
      for (int t = 0; t < T; t++) begin
        for (int g = 0; g < 2; g++) begin
          logic up;
          logic down;
          up = adm_valid_i && (adm_tenant == TenantIdxW'(t)) && (generation_q[t] == 1'(g));
          down = dec_valid_q && (dec_record.tenant == TenantIdxW'(t)) &&
              (dec_record.generation == 1'(g));
          count_q[t][g] <= count_q[t][g] + count_t'(up) - count_t'(down);
        end
      end
      generation_q <= generation_q ^ flip_i;
    end
  end

  for (genvar t = 0; t < T; t++) begin : gen_drained
    assign drained_o[t] = (count_q[t][!generation_q[t]] == '0);
  end

  `SWL_ASSERT(AdmTenantInRange, adm_valid_i |-> 32'(adm_i.tenant) < T)
  `SWL_ASSERT(RecordNoClash, adm_valid_i && decision_valid_i |-> adm_i.ctx != decision_i.ctx)
  `SWL_ASSERT_KNOWN(RecordKnown, dec_valid_q ? dec_record : '0)
  for (genvar t = 0; t < T; t++) begin : gen_count_check
    // The generation taken over by a flip drained before the previous fence
    // cleared
    `SWL_ASSERT(FlipOntoEmpty, flip_i[t] |-> drained_o[t])
    for (genvar g = 0; g < 2; g++) begin : gen_generation
      `SWL_ASSERT(CountNoUnderflow,
                  dec_valid_q && dec_record.tenant == TenantIdxW'(t) &&
                  dec_record.generation == 1'(g) &&
                  !(adm_valid_i && adm_tenant == TenantIdxW'(t) && generation_q[t] == 1'(g))
                  |-> count_q[t][g] != '0)
    end
  end

endmodule
