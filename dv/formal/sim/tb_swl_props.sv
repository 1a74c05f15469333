// Random traffic through the common blocks at their proof sizes, with the
// proven properties bound in as concurrent assertions
module tb_swl_props;

  localparam int unsigned Depth = 32;
  localparam int unsigned IdW = $clog2(Depth);
  localparam int unsigned Width = 4;
  localparam int unsigned CycleLimit = 200_000;
  localparam int unsigned Cycles = 100_000;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = !clk;

  `include "tb_common.svh"

  // Free list with its users
  logic alloc_valid;
  logic alloc_ready;
  logic [IdW-1:0] alloc_id;
  logic [1:0] release_valid;
  logic [1:0][IdW-1:0] release_id;
  logic [$clog2(Depth+1)-1:0] free_count;
  bit held[Depth];
  int unsigned takes;
  int unsigned releases;

  swl_free_list #(
      .Depth(Depth)
  ) u_free_list (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready),
      .alloc_id_o(alloc_id),
      .release_valid_i(release_valid),
      .release_id_i(release_id),
      .free_count_o(free_count)
  );

  // FIFOs and skid buffer
  logic [2:0] fifo_in_valid;
  logic [2:0] fifo_in_ready;
  logic [2:0][Width-1:0] fifo_in_data;
  logic [2:0] fifo_out_valid;
  logic [2:0] fifo_out_ready;
  logic [2:0][Width-1:0] fifo_out_data;
  logic [1:0] fifo3_count;
  logic [2:0] fifo4_count;
  int unsigned pops[3];

  swl_fifo #(
      .Depth(3),
      .Width(Width)
  ) u_fifo3 (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .in_valid_i(fifo_in_valid[0]),
      .in_ready_o(fifo_in_ready[0]),
      .in_data_i(fifo_in_data[0]),
      .out_valid_o(fifo_out_valid[0]),
      .out_ready_i(fifo_out_ready[0]),
      .out_data_o(fifo_out_data[0]),
      .count_o(fifo3_count)
  );

  swl_fifo #(
      .Depth(4),
      .Width(Width)
  ) u_fifo4 (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .in_valid_i(fifo_in_valid[1]),
      .in_ready_o(fifo_in_ready[1]),
      .in_data_i(fifo_in_data[1]),
      .out_valid_o(fifo_out_valid[1]),
      .out_ready_i(fifo_out_ready[1]),
      .out_data_o(fifo_out_data[1]),
      .count_o(fifo4_count)
  );

  swl_skid #(
      .Width(Width)
  ) u_skid (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .in_valid_i(fifo_in_valid[2]),
      .in_ready_o(fifo_in_ready[2]),
      .in_data_i(fifo_in_data[2]),
      .out_valid_o(fifo_out_valid[2]),
      .out_ready_i(fifo_out_ready[2]),
      .out_data_o(fifo_out_data[2])
  );

  // Arbiters with four and five requesters
  logic [3:0] req4;
  logic [4:0] req5;
  logic [1:0] advance;
  logic [1:0] gnt_valid;
  logic [3:0] gnt4;
  logic [4:0] gnt5;
  logic [1:0] gnt4_idx;
  logic [2:0] gnt5_idx;
  int unsigned grants;

  swl_rr_arb #(
      .N(4)
  ) u_arb4 (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .req_i(req4),
      .advance_i(advance[0]),
      .gnt_valid_o(gnt_valid[0]),
      .gnt_o(gnt4),
      .gnt_idx_o(gnt4_idx)
  );

  swl_rr_arb #(
      .N(5)
  ) u_arb5 (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .req_i(req5),
      .advance_i(advance[1]),
      .gnt_valid_o(gnt_valid[1]),
      .gnt_o(gnt5),
      .gnt_idx_o(gnt5_idx)
  );

  // Deficit round robin with four participants
  localparam int DrrHopDebt = 2 - (4 + 32) * 2;
  logic drr_enable;
  logic drr_early_enable;
  logic [3:0] drr_waiting;
  logic [3:0] drr_active;
  logic [3:0] drr_backlogged;
  logic [3:0] drr_hop_ready;
  logic [3:0] drr_eligible;
  swl_lpm_pkg::weight_t [3:0] drr_weight;
  logic [3:0][2:0] drr_arrive;
  logic [3:0] drr_fresh;
  logic drr_grant_valid;
  logic [3:0] drr_grant;
  logic drr_fresh_go;
  int unsigned hop_grants;

  swl_probe_sched_drr #(
      .N(4),
      .Cost(2),
      .DebtReads(4),
      .ArriveW(3),
      .HopReads(32)
  ) u_drr (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .enable_i(drr_enable),
      .early_enable_i(drr_early_enable),
      .waiting_i(drr_waiting),
      .active_i(drr_active),
      .backlogged_i(drr_backlogged),
      .hop_ready_i(drr_hop_ready),
      .eligible_i(drr_eligible),
      .weight_i(drr_weight),
      .arrive_i(drr_arrive),
      .fresh_i(drr_fresh),
      .grant_valid_o(drr_grant_valid),
      .grant_o(drr_grant),
      .fresh_go_o(drr_fresh_go)
  );

  // Stimulus
  int unsigned phase_load;

  task automatic drive();
    int unsigned pick;

    if (cycle % 5000 == 0) begin
      phase_load = urange(10, 95);
    end

    alloc_ready = chance(phase_load);
    release_valid = '0;
    release_id = '0;
    for (int p = 0; p < 2; p++) begin
      if (chance(100 - phase_load)) begin
        pick = unsigned'(urange(0, Depth - 1));
        for (int i = 0; i < Depth; i++) begin
          int unsigned id;
          id = (pick + unsigned'(i)) % Depth;
          if (held[id] && !(p == 1 && release_valid[0] && release_id[0] == IdW'(id))) begin
            release_valid[p] = 1'b1;
            release_id[p] = IdW'(id);
            break;
          end
        end
      end
    end

    for (int q = 0; q < 3; q++) begin
      fifo_in_valid[q]  = chance(phase_load);
      fifo_in_data[q]   = Width'(rand32());
      fifo_out_ready[q] = chance(100 - phase_load / 2);
    end

    // Requests mostly stay up until granted
    for (int i = 0; i < 4; i++) begin
      if (!req4[i] || chance(5)) req4[i] = chance(phase_load);
    end
    for (int i = 0; i < 5; i++) begin
      if (!req5[i] || chance(5)) req5[i] = chance(phase_load);
    end
    advance = {chance(70), chance(70)};

    // Hops are eligible whenever the port has room, primaries only with a slot
    drr_enable = chance(80);
    drr_early_enable = drr_enable || chance(50);
    for (int p = 0; p < 4; p++) begin
      drr_backlogged[p] = chance(phase_load);
      // A hop belongs to a primary that holds a slot, which bounds the debt
      drr_hop_ready[p] = drr_backlogged[p] && chance(30) && (int'(u_drr.deficit_q[p]) >= DrrHopDebt);
      drr_eligible[p] = drr_early_enable && (drr_hop_ready[p] || (drr_backlogged[p] && chance(50)));
      drr_arrive[p] = 3'(urange(0, 7));
      if (chance(10)) drr_active[p] = chance(phase_load);
      if (chance(10)) drr_waiting[p] = drr_active[p] && chance(50);
    end

    // Now and then a round arrives at one idle participant with a slot free
    drr_fresh = '0;
    pick = unsigned'(urange(0, 3));
    if (!drr_backlogged[pick] && drr_arrive[pick] != '0 && chance(20)) begin
      drr_fresh[pick] = 1'b1;
    end

    // Reset under traffic now and then
    rst_ni = !(cycle % 20011 == 20000);
  endtask

  task automatic sample ();
    if (!rst_ni) begin
      foreach (held[i]) held[i] = 0;
      return;
    end
    for (int p = 0; p < 2; p++) begin
      if (release_valid[p]) begin
        held[release_id[p]] = 0;
        releases++;
      end
    end
    if (alloc_valid && alloc_ready) begin
      check(!held[alloc_id], "offer not held", $sformatf("id %0d", alloc_id));
      held[alloc_id] = 1;
      takes++;
    end
    for (int q = 0; q < 3; q++) begin
      if (fifo_out_valid[q] && fifo_out_ready[q]) pops[q]++;
    end
    grants += int'(gnt_valid[0] && advance[0]) + int'(gnt_valid[1] && advance[1]);
    hop_grants += int'((drr_grant & drr_hop_ready) != '0);
  endtask

  task automatic finish();
    check(takes > 10_000 && releases > 10_000, "free list traffic", $sformatf(
          "%0d takes, %0d releases", takes, releases));
    check(pops[0] > 10_000 && pops[1] > 10_000 && pops[2] > 10_000, "queue traffic", $sformatf(
          "%0d, %0d and %0d pops", pops[0], pops[1], pops[2]));
    check(grants > 10_000, "arbiter traffic", $sformatf("%0d grants", grants));
    check(hop_grants > 10_000, "hop traffic", $sformatf("%0d hop grants", hop_grants));
    close_checks("formal_props");
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng ^= 64'(seed) * 64'h2545_F491_4F6C_DD1D;
    req4 = '0;
    req5 = '0;
    drr_active = '0;
    drr_waiting = '0;
    drr_weight = {8'd1, 8'd4, 8'd16, 8'd2};
    drive();
    rst_ni = 1'b0;
    repeat (3) @(posedge clk);
    running = 1'b1;
    wait (cycle >= Cycles);
    step();
    finish();
  end

endmodule
