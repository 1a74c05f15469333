// Unit testbench of swl_regs_stats

module tb_swl_regs_stats #(
  parameter int Build = 0,
  parameter int Seed = 1
);
  import swl_lpm_pkg::*;

  localparam cfg_t Cfg = build_cfg(build_e'(Build));
  localparam int T = Cfg.num_tenants;
  localparam int TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int NumCounters = 5;
  localparam int CycleLimit = 20000;
  localparam int Runs = 8;
  localparam int CarryLead = 48;
  localparam string Name = "regs_stats";

  // A LO read sees its counter a few cycles after the event, because events
  // are registered on entry and the carry is added a cycle later
  localparam int EventLag = 4;

  // Counters start just below the carry out of bit 31. Nothing counts that far
  // in simulation, so the low halves are forced once after reset.
  localparam logic [31:0] StartLow = 32'hFFFF_FFFF - 32'(CarryLead);

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  stat_event_t lookup_stat;
  stat_event_t read_stat;
  stat_event_t fp_read_stat;
  logic [T-1:0] adm_stall;
  logic [T-1:0] credit_stall;
  logic rd_setup;
  logic [TenantIdxW-1:0] rd_tenant;
  logic [2:0] rd_counter;
  logic rd_high;
  logic rd_access;
  logic [31:0] rd_data;
  logic clear_valid;
  logic [TenantIdxW-1:0] clear_tenant;

  swl_regs_stats #(.Cfg(Cfg)) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .lookup_stat_i(lookup_stat),
    .read_stat_i(read_stat),
    .fp_read_stat_i(fp_read_stat),
    .adm_stall_i(adm_stall),
    .credit_stall_i(credit_stall),
    .rd_setup_i(rd_setup),
    .rd_tenant_i(rd_tenant),
    .rd_counter_i(rd_counter),
    .rd_high_i(rd_high),
    .rd_access_i(rd_access),
    .rd_data_o(rd_data),
    .clear_valid_i(clear_valid),
    .clear_tenant_i(clear_tenant)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"

  // Lookup events of tenant 0, one a cycle while counting
  bit counting;
  longint unsigned sent;

  task automatic drive();
    lookup_stat = '0;
    if (counting) begin
      lookup_stat.valid = 1'b1;
      lookup_stat.count = 2'd1;
      sent++;
    end
  endtask

  task automatic sample();
  endtask

  task automatic finish();
    string name = Name;
    void'($value$plusargs("name=%s", name));
    close_checks(name);
  endtask

  // One APB-style read: setup cycle, then the access cycle, where the word is taken
  task automatic read_word(bit high, output logic [31:0] word, output longint unsigned sent_then);
    rd_setup = 1'b1;
    rd_tenant = '0;
    rd_counter = 3'(StatLookupsOffset / 8);
    rd_high = high;
    step();
    rd_setup = 1'b0;
    rd_access = 1'b1;
    #1;
    word = rd_data;
    sent_then = sent;
    step();
    rd_access = 1'b0;
  endtask

  initial begin
    int seed;
    logic [31:0] low_word;
    logic [31:0] high_word;
    longint unsigned sent_then;
    longint unsigned value;
    longint unsigned last;
    bit crossed;

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());

    lookup_stat = '0;
    read_stat = '0;
    fp_read_stat = '0;
    adm_stall = '0;
    credit_stall = '0;
    rd_setup = 1'b0;
    rd_tenant = '0;
    rd_counter = '0;
    rd_high = 1'b0;
    rd_access = 1'b0;
    clear_valid = 1'b0;
    clear_tenant = '0;
    running = 1'b1;

    // Each run reads LO then HI across the carry, at a gap drawn per pair, so
    // the carry meets every cycle of the read pair over the runs
    for (int run = 0; run < Runs; run++) begin
      counting = 1'b0;
      rst_n = 1'b0;
      repeat (3) step();
      rst_n = 1'b1;
      step();

      force dut.low_q = {(T * NumCounters) {StartLow}};
      step();
      release dut.low_q;
      step();

      sent = 0;
      last = 0;
      crossed = 1'b0;
      counting = 1'b1;
      repeat (run) step();
      while (sent < 2 * CarryLead) begin
        read_word(1'b0, low_word, sent_then);
        read_word(1'b1, high_word, value);
        value = {16'(high_word), low_word};
        check(value >= last, "no torn 48-bit read",
              $sformatf("run %0d: 0x%012x after 0x%012x", run, value, last));
        check(value <= StartLow + sent_then && value + EventLag >= StartLow + sent_then,
              "48-bit read against the events",
              $sformatf("run %0d: 0x%012x with %0d events sent", run, value, sent_then));
        crossed |= value > 64'hFFFF_FFFF;
        last = value;
        repeat (urange(0, 2)) step();
      end
      counting = 1'b0;
      check(crossed, "carry into bit 32 read", $sformatf("run %0d", run));
    end

    running = 1'b0;
    finish();
  end

endmodule
