// Unit testbench of swl_flow_hash against the package's h3 function

module tb_swl_flow_hash #(
  parameter int Build = 0,
  parameter int Seed = 1
);
  import swl_flow_pkg::*;

  localparam flow_build_e BuildE = flow_build_e'(Build);
  localparam flow_cfg_t Cfg = flow_cfg(BuildE);
  localparam int T = Cfg.num_tenants;
  localparam int D = Cfg.way_depth;
  localparam int Latency = 2;
  localparam int Rounds = 4;
  localparam int CycleLimit = 100000;
  localparam string Name = "hash";

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  matrices_t matrices;
  logic in_valid;
  pipe_slot_t in_slot;
  logic out_valid;
  hashed_slot_t out_data;

  swl_flow_hash #(
    .Build(BuildE)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .matrices_i(matrices),
    .in_valid_i(in_valid),
    .in_i(in_slot),
    .out_valid_o(out_valid),
    .out_o(out_data)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"

  hashed_slot_t expect_out[int];
  int slots;
  int sent;
  int target;
  int valid_percent;
  bit sparse;

  // Matrices with only the index bits of the build set, as the registers hold them
  task automatic random_matrices();
    for (int w = 0; w < Ways; w++) begin
      for (int r = 0; r < HashInW; r++) begin
        matrices[w][r] = index_t'(rand32()) & index_t'(D - 1);
      end
    end
  endtask

  function automatic pipe_slot_t random_slot();
    pipe_slot_t slot;
    for (int i = 0; i < $bits(pipe_slot_t); i += 32) begin
      slot[i+:32] = rand32();
    end
    slot.tenant = tenant_t'(urange(0, T - 1));

    // A key with one bit set checks each row on its own
    if (sparse) begin
      slot.key = '0;
      slot.tenant = '0;
      if (chance(90)) slot.key[urange(0, KeyW - 1)] = 1'b1;
      else slot.tenant[urange(0, $clog2(T) - 1)] = 1'b1;
    end
    return slot;
  endfunction

  task automatic drive();
    in_valid = 1'b0;
    in_slot = random_slot();
    if (rst_n && sent < target && chance(valid_percent)) begin
      hashed_slot_t want;
      in_valid = 1'b1;
      want.slot = in_slot;
      for (int w = 0; w < Ways; w++) begin
        want.index[w] = h3(matrices[w], in_slot.tenant, in_slot.key) & index_t'(D - 1);
      end
      expect_out[cycle+Latency] = want;
      sent++;
    end
  endtask

  task automatic sample();
    bit want = expect_out.exists(cycle);
    check(out_valid === want, "valid", $sformatf("got %b, want %b", out_valid, want));
    if (want && out_valid) begin
      if (out_data === expect_out[cycle]) check(1'b1, "indices and slot", "");
      else fail("indices and slot", $sformatf("got %h, want %h", out_data, expect_out[cycle]));
      expect_out.delete(cycle);
    end
  endtask

  task automatic finish();
    string name = Name;
    void'($value$plusargs("name=%s", name));
    close_checks(name);
  endtask

  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    if (!$value$plusargs("slots=%d", slots)) slots = 5000;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 80;
    sparse = $test$plusargs("sparse");
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());

    random_matrices();
    in_valid = 1'b0;
    in_slot = '0;
    sent = 0;
    target = 0;
    running = 1'b1;
    repeat (3) step();
    rst_n = 1'b1;

    // New matrices for every round, loaded while nothing is in flight
    for (int round = 0; round < Rounds; round++) begin
      random_matrices();
      target = sent + slots / Rounds;
      while (sent < target) step();
      target = sent;
      repeat (Latency + 1) step();
    end
    repeat (Latency + 2) step();
    check(expect_out.size() == 0, "all outputs seen", "an expected output never came");
    running = 1'b0;
    finish();
  end

endmodule
