// The isolation scan against its copy with the m65 mutant, from a common reset
module m65_miter
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgSmall,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1,
    localparam int unsigned RegionLog2W = 4,
    localparam int unsigned WindowLog2W = 6,
    localparam int unsigned WindowBaseW = AddrW - $clog2(BucketBytes)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic abort_i,
    input logic [TenantIdxW-1:0] subject_i,
    input logic [1:0] subject_counts_i,
    input word_t [1:0] subject_region_base_i,
    input logic [1:0][RegionLog2W-1:0] subject_region_log2_i,
    input logic window_check_i,
    input logic [TenantIdxW-1:0] window_tenant_i,
    input logic [T-1:0][1:0] claimed_i,
    input logic [T-1:0][1:0][1:0] counts_i,
    input word_t [T-1:0][1:0][1:0] region_base_i,
    input logic [T-1:0][1:0][1:0][RegionLog2W-1:0] region_log2_i,
    input logic [T-1:0] held_i,
    input logic [T-1:0][WindowBaseW-1:0] window_base_i,
    input logic [T-1:0][WindowLog2W-1:0] window_log2_i
);

  logic started_q = 1'b0;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  logic [1:0] busy;
  logic [1:0] done;
  logic [1:0] region_fail;
  logic [1:0] window_fail;
  tenant_t [1:0] found;

  swl_regs_isolation_gold #(
      .Cfg(Cfg)
  ) u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .abort_i(abort_i),
      .subject_i(subject_i),
      .subject_counts_i(subject_counts_i),
      .subject_region_base_i(subject_region_base_i),
      .subject_region_log2_i(subject_region_log2_i),
      .window_check_i(window_check_i),
      .window_tenant_i(window_tenant_i),
      .claimed_i(claimed_i),
      .counts_i(counts_i),
      .region_base_i(region_base_i),
      .region_log2_i(region_log2_i),
      .held_i(held_i),
      .window_base_i(window_base_i),
      .window_log2_i(window_log2_i),
      .busy_o(busy[0]),
      .done_o(done[0]),
      .region_fail_o(region_fail[0]),
      .window_fail_o(window_fail[0]),
      .found_o(found[0])
  );

  swl_regs_isolation_gate #(
      .Cfg(Cfg)
  ) u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .abort_i(abort_i),
      .subject_i(subject_i),
      .subject_counts_i(subject_counts_i),
      .subject_region_base_i(subject_region_base_i),
      .subject_region_log2_i(subject_region_log2_i),
      .window_check_i(window_check_i),
      .window_tenant_i(window_tenant_i),
      .claimed_i(claimed_i),
      .counts_i(counts_i),
      .region_base_i(region_base_i),
      .region_log2_i(region_log2_i),
      .held_i(held_i),
      .window_base_i(window_base_i),
      .window_log2_i(window_log2_i),
      .busy_o(busy[1]),
      .done_o(done[1]),
      .region_fail_o(region_fail[1]),
      .window_fail_o(window_fail[1]),
      .found_o(found[1])
  );

  // Same outputs in every cycle
  always_comb begin
    assert (busy[0] == busy[1]);
    assert (done[0] == done[1]);
    assert (region_fail[0] == region_fail[1]);
    assert (window_fail[0] == window_fail[1]);
    assert (found[0] == found[1]);
  end

  // The same state but for the subject's window, which follows the APB tenant
  // in every cycle, and the window compare's registered ends taken from it.
  // These strengthen the induction; every other flop of the scan is listed.
  always_comb begin
    assert (u_gold.subject_q == u_gate.subject_q);
    assert (u_gold.subject_counts_q == u_gate.subject_counts_q);
    assert (u_gold.subject_base_q == u_gate.subject_base_q);
    assert (u_gold.subject_log2_q == u_gate.subject_log2_q);
    assert (u_gold.window_check_q == u_gate.window_check_q);
    assert (u_gold.subject_window_log2_q == u_gate.subject_window_log2_q);
    assert (u_gold.fetch_q == u_gate.fetch_q);
    assert (u_gold.fetched_q == u_gate.fetched_q);
    assert (u_gold.fetched_claimed_q == u_gate.fetched_claimed_q);
    assert (u_gold.fetched_counts_q == u_gate.fetched_counts_q);
    assert (u_gold.fetched_base_q == u_gate.fetched_base_q);
    assert (u_gold.fetched_log2_q == u_gate.fetched_log2_q);
    assert (u_gold.fetched_held_q == u_gate.fetched_held_q);
    assert (u_gold.fetched_window_base_q == u_gate.fetched_window_base_q);
    assert (u_gold.fetched_window_log2_q == u_gate.fetched_window_log2_q);
    assert (u_gold.other_q == u_gate.other_q);
    assert (u_gold.other_claimed_q == u_gate.other_claimed_q);
    assert (u_gold.other_counts_q == u_gate.other_counts_q);
    assert (u_gold.other_held_q == u_gate.other_held_q);
    assert (u_gold.run_q == u_gate.run_q);
    assert (u_gold.compare_q == u_gate.compare_q);
    assert (u_gold.compare_last_q == u_gate.compare_last_q);
    assert (u_gold.count_q == u_gate.count_q);
    assert (u_gold.found_valid_q == u_gate.found_valid_q);
    assert (u_gold.u_window.b_base_q == u_gate.u_window.b_base_q);
    assert (u_gold.u_window.b_end_q == u_gate.u_window.b_end_q);
  end

  for (genvar s = 0; s < 2; s++) begin : gen_subject
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      for (genvar f = 0; f < 2; f++) begin : gen_family
        always_comb begin
          assert (u_gold.gen_subject[s].gen_bank[b].gen_family[f].u_region.a_base_q ==
                  u_gate.gen_subject[s].gen_bank[b].gen_family[f].u_region.a_base_q);
          assert (u_gold.gen_subject[s].gen_bank[b].gen_family[f].u_region.a_end_q ==
                  u_gate.gen_subject[s].gen_bank[b].gen_family[f].u_region.a_end_q);
          assert (u_gold.gen_subject[s].gen_bank[b].gen_family[f].u_region.b_base_q ==
                  u_gate.gen_subject[s].gen_bank[b].gen_family[f].u_region.b_base_q);
          assert (u_gold.gen_subject[s].gen_bank[b].gen_family[f].u_region.b_end_q ==
                  u_gate.gen_subject[s].gen_bank[b].gen_family[f].u_region.b_end_q);
        end
      end
    end
  end

endmodule
