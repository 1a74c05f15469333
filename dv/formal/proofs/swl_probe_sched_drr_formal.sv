// Proof harness of swl_probe_sched_drr with free inputs and steady weights
module swl_probe_sched_drr_formal
  import swl_lpm_pkg::*;
#(
    parameter int unsigned N = 3,
    parameter int unsigned Cost = 1,
    parameter int unsigned DebtReads = 2,
    parameter int unsigned CreditReads = 2,
    parameter int unsigned ArriveW = 2,
    parameter int unsigned HopReads = 4,
    parameter int unsigned WeightMax = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic early_enable_i,
    input logic [N-1:0] waiting_i,
    input logic [N-1:0] active_i,
    input logic [N-1:0] backlogged_i,
    input logic [N-1:0] hop_ready_i,
    input logic [N-1:0] eligible_i,
    input weight_t [N-1:0] weight_i,
    input logic [N-1:0][ArriveW-1:0] arrive_i,
    input logic [N-1:0] fresh_i
);

  logic started_q = 1'b0;
  weight_t [N-1:0] weight_q;
  logic grant_valid;
  logic [N-1:0] grant;
  logic fresh_go;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    weight_q  <= weight_i;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // A fresh read arrives with its round
  always_comb begin
    for (int p = 0; p < N; p++) begin
      if (fresh_i[p]) begin
        assume (arrive_i[p] != '0);
      end
    end
  end

  // Weights are configuration and stay put, from 1 to WeightMax
  always_comb begin
    for (int p = 0; p < N; p++) begin
      assume ((weight_i[p] != '0) && (weight_i[p] <= weight_t'(WeightMax)));
      if (started_q) begin
        assume (weight_i[p] == weight_q[p]);
      end
    end
  end

  swl_probe_sched_drr #(
      .N(N),
      .Cost(Cost),
      .DebtReads(DebtReads),
      .CreditReads(CreditReads),
      .ArriveW(ArriveW),
      .HopReads(HopReads)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .early_enable_i(early_enable_i),
      .waiting_i(waiting_i),
      .active_i(active_i),
      .backlogged_i(backlogged_i),
      .hop_ready_i(hop_ready_i),
      .eligible_i(eligible_i),
      .weight_i(weight_i),
      .arrive_i(arrive_i),
      .fresh_i(fresh_i),
      .grant_valid_o(grant_valid),
      .grant_o(grant),
      .fresh_go_o(fresh_go)
  );

endmodule
