// Isolation scan: compares one tenant's counting regions, and for an enabling
// write its window, with the regions claimed and the windows held by every
// other tenant. A free-running index fetches one tenant per cycle into
// registers, and a scan compares the next T fetched tenants with the subject
// registered at its start, so it can start in any cycle. The span ends of each
// pair are registered ahead of the compare, which makes a scan T + 1 cycles
// long. The result is held from the done pulse until the next start.
module swl_regs_isolation
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1,
    localparam int unsigned RegionLog2W = 4,
    localparam int unsigned WindowLog2W = 6,
    localparam int unsigned WindowBaseW = AddrW - $clog2(BucketBytes)
) (
    input logic clk_i,
    input logic rst_ni,

    // Scan control; a start wins over an abort in the same cycle
    input logic start_i,
    input logic abort_i,

    // Tenant checked, sampled at start
    input logic [TenantIdxW-1:0] subject_i,
    input logic [1:0] subject_counts_i,
    input word_t [1:0] subject_region_base_i,
    input logic [1:0][RegionLog2W-1:0] subject_region_log2_i,
    input logic window_check_i,

    // Tenant whose window an enabling write compares, held from the cycle
    // before the start to the done pulse
    input logic [TenantIdxW-1:0] window_tenant_i,

    // Every tenant: claimed banks, families that count, regions, held windows
    input logic [T-1:0][1:0] claimed_i,
    input logic [T-1:0][1:0][1:0] counts_i,
    input word_t [T-1:0][1:0][1:0] region_base_i,
    input logic [T-1:0][1:0][1:0][RegionLog2W-1:0] region_log2_i,
    input logic [T-1:0] held_i,
    input logic [T-1:0][WindowBaseW-1:0] window_base_i,
    input logic [T-1:0][WindowLog2W-1:0] window_log2_i,

    // Result
    output logic busy_o,
    output logic done_o,
    output logic region_fail_o,
    output logic window_fail_o,
    output tenant_t found_o
);

  `include "swl_assert.svh"

  localparam int unsigned BucketShift = $clog2(BucketBytes);

  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [WindowLog2W-1:0] window_log2_t;

  // Windows are compared in 64-byte units. A window below 64 bytes starts on
  // a unit and covers part of it, which overlaps what the whole unit would.
  function automatic window_log2_t unit_log2(window_log2_t log2);
    return (32'(log2) > BucketShift) ? log2 - window_log2_t'(BucketShift) : '0;
  endfunction

  // Subject, registered at start; its window follows the APB tenant in every
  // cycle, so that no start decision sits in front of it

  tenant_idx_t subject_q;
  logic [1:0] subject_counts_q;
  word_t [1:0] subject_base_q;
  logic [1:0][RegionLog2W-1:0] subject_log2_q;
  logic window_check_q;
  logic [WindowBaseW-1:0] subject_window_base_q;
  window_log2_t subject_window_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      subject_q <= '0;
      subject_counts_q <= '0;
      subject_base_q <= '0;
      subject_log2_q <= '0;
      window_check_q <= 1'b0;
    end else if (start_i) begin
      subject_q <= subject_i;
      subject_counts_q <= subject_counts_i;
      subject_base_q <= subject_region_base_i;
      subject_log2_q <= subject_region_log2_i;
      window_check_q <= window_check_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      subject_window_base_q <= '0;
      subject_window_log2_q <= '0;
    end else begin
      subject_window_base_q <= window_base_i[window_tenant_i];
      subject_window_log2_q <= unit_log2(window_log2_i[window_tenant_i]);
    end
  end

  // Fetch: one tenant per cycle, in rotation

  tenant_idx_t fetch_q;
  tenant_idx_t fetched_q;
  logic [1:0] fetched_claimed_q;
  logic [1:0][1:0] fetched_counts_q;
  word_t [1:0][1:0] fetched_base_q;
  logic [1:0][1:0][RegionLog2W-1:0] fetched_log2_q;
  logic fetched_held_q;
  logic [WindowBaseW-1:0] fetched_window_base_q;
  window_log2_t fetched_window_log2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q <= '0;
      fetched_q <= '0;
      fetched_claimed_q <= '0;
      fetched_counts_q <= '0;
      fetched_base_q <= '0;
      fetched_log2_q <= '0;
      fetched_held_q <= 1'b0;
      fetched_window_base_q <= '0;
      fetched_window_log2_q <= '0;
    end else begin
      fetch_q <= (32'(fetch_q) == T - 1) ? '0 : fetch_q + tenant_idx_t'(1);
      fetched_q <= fetch_q;
      fetched_claimed_q <= claimed_i[fetch_q];
      fetched_counts_q <= counts_i[fetch_q];
      fetched_base_q <= region_base_i[fetch_q];
      fetched_log2_q <= region_log2_i[fetch_q];
      fetched_held_q <= held_i[fetch_q];
      fetched_window_base_q <= window_base_i[fetch_q];
      fetched_window_log2_q <= unit_log2(window_log2_i[fetch_q]);
    end
  end

  // The fetched tenant again, in step with the span ends that the overlap
  // units register from it

  tenant_idx_t other_q;
  logic [1:0] other_claimed_q;
  logic [1:0][1:0] other_counts_q;
  logic other_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_q <= '0;
      other_claimed_q <= '0;
      other_counts_q <= '0;
      other_held_q <= 1'b0;
    end else begin
      other_q <= fetched_q;
      other_claimed_q <= fetched_claimed_q;
      other_counts_q <= fetched_counts_q;
      other_held_q <= fetched_held_q;
    end
  end

  // Compare the subject with the fetched tenant

  logic other;
  logic [1:0][1:0][1:0] pair_meets;
  logic [1:0][1:0][1:0] pair_counts;
  logic window_meets;
  logic region_hit;
  logic window_hit;

  assign other = (other_q != subject_q);

  for (genvar s = 0; s < 2; s++) begin : gen_subject
    for (genvar b = 0; b < 2; b++) begin : gen_bank
      for (genvar f = 0; f < 2; f++) begin : gen_family
        swl_regs_overlap #(
            .BaseW(WordW),
            .Log2W(RegionLog2W)
        ) u_region (
            .clk_i(clk_i),
            .rst_ni(rst_ni),
            .a_base_i(subject_base_q[s]),
            .a_log2_i(subject_log2_q[s]),
            .b_base_i(fetched_base_q[b][f]),
            .b_log2_i(fetched_log2_q[b][f]),
            .overlap_o(pair_meets[s][b][f])
        );

        assign pair_counts[s][b][f] = subject_counts_q[s] && other_claimed_q[b] &&
                                      other_counts_q[b][f];
      end
    end
  end

  swl_regs_overlap #(
      .BaseW(WindowBaseW),
      .Log2W(WindowLog2W)
  ) u_window (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .a_base_i(subject_window_base_q),
      .a_log2_i(subject_window_log2_q),
      .b_base_i(fetched_window_base_q),
      .b_log2_i(fetched_window_log2_q),
      .overlap_o(window_meets)
  );

  assign region_hit = other && ((pair_meets & pair_counts) != '0);
  assign window_hit = other && window_check_q && other_held_q && window_meets;

  // Scan and result

  logic run_q;
  logic compare_q;
  logic compare_last_q;
  tenant_idx_t count_q;
  logic done_q;
  logic region_fail_q;
  logic window_fail_q;
  logic found_valid_q;
  tenant_idx_t found_q;
  logic last;
  logic lower;

  assign last  = (32'(count_q) == T - 1);
  assign lower = !found_valid_q || (other_q < found_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      compare_q <= 1'b0;
      compare_last_q <= 1'b0;
      count_q <= '0;
      done_q <= 1'b0;
      region_fail_q <= 1'b0;
      window_fail_q <= 1'b0;
      found_valid_q <= 1'b0;
      found_q <= '0;
    end else if (start_i) begin
      run_q <= 1'b1;
      compare_q <= 1'b0;
      count_q <= '0;
      done_q <= 1'b0;
      region_fail_q <= 1'b0;
      window_fail_q <= 1'b0;
      found_valid_q <= 1'b0;
      found_q <= '0;
    end else if (abort_i) begin
      run_q <= 1'b0;
      compare_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      compare_q <= run_q;
      compare_last_q <= run_q && last;
      done_q <= compare_q && compare_last_q;
      if (compare_q) begin
        region_fail_q <= region_fail_q || region_hit;
        window_fail_q <= window_fail_q || window_hit;
        if ((region_hit || window_hit) && lower) begin
          found_valid_q <= 1'b1;
          found_q <= other_q;
        end
      end
      if (run_q) begin
        if (last) begin
          run_q <= 1'b0;
        end else begin
          count_q <= count_q + tenant_idx_t'(1);
        end
      end
    end
  end

  assign busy_o = run_q || compare_q;
  assign done_o = done_q;
  assign region_fail_o = region_fail_q;
  assign window_fail_o = window_fail_q;
  assign found_o = tenant_t'(found_q);

  // Scan sequence: T + 1 cycles from start to done unless aborted, every
  // tenant once, the lowest failing one reported
  `SWL_ASSERT(StartRuns, start_i |=> busy_o && (count_q == '0))
  `SWL_ASSERT(ScanTakesTPlusOne, start_i ##1 (!start_i && !abort_i) [* T + 1] |=> done_o)
  `SWL_ASSERT(DoneAfterLast, done_o |-> !busy_o && $past(compare_q && compare_last_q))
  `SWL_ASSERT(CompareFollowsFetch, compare_q |-> $past(run_q))
  `SWL_ASSERT(DonePulse, done_o |=> !done_o)
  `SWL_ASSERT(FetchInRange, 32'(fetch_q) < T)
  `SWL_ASSERT(FoundWithFail, found_valid_q |-> region_fail_q || window_fail_q)
  `SWL_ASSERT(FoundIsOther, found_valid_q |-> found_q != subject_q)
  `SWL_ASSERT(ResultHeld, !busy_o && !start_i |=> $stable({region_fail_q, window_fail_q, found_q}))
  `SWL_ASSERT_KNOWN(ControlKnown, {start_i, abort_i, busy_o, done_o})

`ifndef SYNTHESIS
  logic [T-1:0] seen_q;
  logic [T-1:0] failed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q   <= '0;
      failed_q <= '0;
    end else if (start_i) begin
      seen_q   <= '0;
      failed_q <= '0;
    end else if (compare_q) begin
      seen_q[other_q]   <= 1'b1;
      failed_q[other_q] <= region_hit || window_hit;
    end
  end

  function automatic tenant_idx_t lowest(logic [T-1:0] bits);
    for (int t = 0; t < T; t++) begin
      if (bits[t]) begin
        return tenant_idx_t'(t);
      end
    end
    return '0;
  endfunction

  `SWL_ASSERT(EveryTenantSeen, done_o |-> seen_q == '1)
  `SWL_ASSERT(LowestFound, done_o && (failed_q != '0) |-> found_q == lowest(failed_q))
`endif

endmodule
