// Smoke testbench of the flow table register file over APB

module tb_swl_flow_regs #(
  parameter int Build = 0,
  parameter int Seed = 1
);
  import swl_flow_pkg::*;

  localparam flow_build_e BuildE = flow_build_e'(Build);
  localparam flow_cfg_t Cfg = flow_cfg(BuildE);
  localparam int T = Cfg.num_tenants;
  localparam int D = Cfg.way_depth;
  localparam int B = Cfg.result_entries;
  localparam int IdxW = $clog2(D);
  localparam int CycleLimit = 200000;
  localparam string Name = "regs";

  // Register map
  localparam logic [15:0] RegId = 16'h0000;
  localparam logic [15:0] RegCtrl = 16'h0004;
  localparam logic [15:0] RegStatus = 16'h0008;
  localparam logic [15:0] RegErrStatus = 16'h000C;
  localparam logic [15:0] RegIrqMask = 16'h0010;
  localparam logic [15:0] RegErrTenant = 16'h0014;
  localparam logic [15:0] RegSweepInterval = 16'h0018;
  localparam logic [15:0] RegWeights = 16'h001C;
  localparam logic [15:0] RegSharedInUse = 16'h0020;
  localparam logic [15:0] RegEntries = 16'h0024;
  localparam logic [15:0] RegCounters = 16'h0040;
  localparam logic [15:0] RegGlobalStatClear = 16'h00C0;

  function automatic logic [15:0] tenant_reg(int t, int offset);
    return 16'(16'h0400 + 32 * t + offset);
  endfunction

  function automatic logic [15:0] matrix_reg(int w, int row);
    return 16'(16'h1000 + 16'h0800 * w + 4 * row);
  endfunction

  function automatic logic [15:0] stat_reg(int t, int offset);
    return 16'(16'h8000 + 128 * t + offset);
  endfunction

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ready;
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  flow_tenant_cfg_t [T-1:0] tenant_cfg;
  weight_t lookup_weight;
  weight_t cmd_weight;
  matrices_t matrices;
  logic sweep_enable;
  interval_t sweep_interval;
  logic matrix_write;
  quota_t [T-1:0] in_use;
  logic [QuotaW:0] shared_in_use;
  entry_count_t [T-1:0] entries;
  logic table_empty;
  logic cmd_idle;
  credit_count_t [T-1:0] credits;
  logic [T-1:0] credit_stall;
  flow_stat_t stat;
  logic [FlowErrCauses-1:0] err_event;
  tenant_t [FlowErrCauses-1:0] err_tenant;
  logic irq;

  swl_flow_regs #(
    .Build(BuildE)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .ready_i(ready),
    .psel_i(psel),
    .penable_i(penable),
    .pwrite_i(pwrite),
    .paddr_i(paddr),
    .pwdata_i(pwdata),
    .pstrb_i(pstrb),
    .pprot_i(3'b000),
    .prdata_o(prdata),
    .pready_o(pready),
    .pslverr_o(pslverr),
    .tenant_cfg_o(tenant_cfg),
    .lookup_weight_o(lookup_weight),
    .cmd_weight_o(cmd_weight),
    .matrices_o(matrices),
    .sweep_enable_o(sweep_enable),
    .sweep_interval_o(sweep_interval),
    .matrix_write_o(matrix_write),
    .in_use_i(in_use),
    .shared_in_use_i(shared_in_use),
    .entries_i(entries),
    .table_empty_i(table_empty),
    .cmd_idle_i(cmd_idle),
    .credits_i(credits),
    .credit_stall_i(credit_stall),
    .stat_i(stat),
    .err_event_i(err_event),
    .err_tenant_i(err_tenant),
    .irq_o(irq)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"

  // Events are driven for one cycle by the tasks below; the loop only counts
  int matrix_writes;
  int matrix_row_list[4] = '{0, 1, 200, 323};

  task automatic drive();
  endtask

  task automatic sample();
  endtask

  // The pulse is combinational in the first access cycle, so it is counted at the edge
  always @(posedge clk) begin
    if (rst_n && matrix_write) matrix_writes++;
  end

  task automatic finish();
    string name = Name;
    void'($value$plusargs("name=%s", name));
    close_checks(name);
  endtask

  // One APB transfer. Counts the access cycles up to and including the one
  // with PREADY, which is 2 for one wait state.
  int access_cycles;
  bit event_in_access;
  logic [FlowErrCauses-1:0] access_event;
  bit stat_around_access;
  flow_stat_t setup_stat;
  flow_stat_t access_stat;

  task automatic apb(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata, output bit err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    if (stat_around_access) stat = setup_stat;
    step();
    penable = 1'b1;
    access_cycles = 1;
    if (event_in_access) err_event = access_event;
    if (stat_around_access) stat = access_stat;
    step();
    err_event = '0;
    stat = '0;
    access_cycles++;
    while (!pready) begin
      step();
      access_cycles++;
    end
    rdata = prdata;
    err = pslverr;

    // The transfer ends at the edge that samples PREADY
    step();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_ok(logic [15:0] addr, logic [31:0] data, string what);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    check(!err, what, $sformatf("write of %h to %h refused", data, addr));
    check(access_cycles == 2, "one wait state", $sformatf("%0d access cycles", access_cycles));
  endtask

  task automatic write_refused(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                               string what);
    logic [31:0] rdata;
    bit err;
    apb(1'b1, addr, data, strb, rdata, err);
    check(err, what, $sformatf("write of %h to %h accepted", data, addr));
  endtask

  task automatic read_check(logic [15:0] addr, logic [31:0] want, string what);
    logic [31:0] rdata;
    bit err;
    apb(1'b0, addr, '0, 4'h0, rdata, err);
    check(!err && rdata == want, what,
          $sformatf("read of %h gave %h (error %b), want %h", addr, rdata, err, want));
    check(access_cycles == 2, "one wait state", $sformatf("%0d access cycles", access_cycles));
  endtask

  task automatic read_refused(logic [15:0] addr, string what);
    logic [31:0] rdata;
    bit err;
    apb(1'b0, addr, '0, 4'h0, rdata, err);
    check(err && rdata == '0, what, $sformatf("read of %h gave %h, error %b", addr, rdata, err));
  endtask

  // Counter events, one cycle each
  task automatic pulse(flow_stat_t value, logic [T-1:0] stall);
    stat = value;
    credit_stall = stall;
    step();
    stat = '0;
    credit_stall = '0;
  endtask

  task automatic read_counter(logic [15:0] addr, longint unsigned want, string what);
    read_check(addr, want[31:0], {what, " LO"});
    read_check(16'(addr + 4), 32'(want[47:32]), {what, " HI"});
  endtask

  // Tests

  task automatic test_ready();
    // An access started before the block is ready waits for it
    psel = 1'b1;
    pwrite = 1'b0;
    paddr = RegId;
    step();
    penable = 1'b1;
    repeat (6) begin
      check(!pready, "no answer before ready", "PREADY while not ready");
      step();
    end
    ready = 1'b1;
    step();
    check(pready && !pslverr && prdata[7:0] == 8'(T), "answer after ready",
          $sformatf("PREADY %b PSLVERR %b PRDATA %h", pready, pslverr, prdata));
    psel = 1'b0;
    penable = 1'b0;
    step();
  endtask

  task automatic test_reset_values();
    logic [31:0] id;
    id = {FlowReleaseMajor, FlowReleaseMinor, 7'd0, (BuildE == FlowSmall), 8'(IdxW), 8'(T)};
    read_check(RegId, id, "ID");
    read_check(RegCtrl, 0, "CTRL reset");
    read_check(RegStatus, 32'b111, "STATUS");
    read_check(RegSweepInterval, 64, "SWEEP_INTERVAL reset");
    read_check(RegWeights, 32'h010F, "WEIGHTS reset");
    read_check(RegIrqMask, 0, "IRQ_MASK reset");
    for (int t = 0; t < T; t++) begin
      read_check(tenant_reg(t, 'h00), 0, "TENANT_CTRL reset");
      read_check(tenant_reg(t, 'h04), 4 * D, "ENTRY_LIMIT reset");
      read_check(tenant_reg(t, 'h08), 0, "AGE_LIMIT reset");
      read_check(tenant_reg(t, 'h0C), (B << 16) | (B / T), "QUOTA reset");
    end
    read_check(matrix_reg(3, 323), 0, "matrix reset");
    check(lookup_weight == 15 && cmd_weight == 1 && sweep_interval == 64 && !sweep_enable,
          "configuration outputs after reset", "wrong weights or sweep settings");
  endtask

  task automatic test_global();
    write_ok(RegCtrl, 32'hFFFF_FFFF, "CTRL write");
    read_check(RegCtrl, 1, "CTRL reserved bits");
    check(sweep_enable, "SWEEP_ENABLE output", "not set");
    write_ok(RegSweepInterval, 2, "SWEEP_INTERVAL write");
    read_check(RegSweepInterval, 2, "SWEEP_INTERVAL readback");
    check(sweep_interval == 4, "interval below 4 acts as 4", $sformatf("%0d", sweep_interval));
    write_ok(RegSweepInterval, 32'h0001_0100, "SWEEP_INTERVAL write");
    check(sweep_interval == 16'h0100, "interval output", $sformatf("%0d", sweep_interval));
    write_ok(RegWeights, 0, "WEIGHTS write");
    check(lookup_weight == 1 && cmd_weight == 1, "weight 0 acts as 1", "weights stay 0");
    write_ok(RegWeights, 32'h1234_0703, "WEIGHTS write");
    read_check(RegWeights, 32'h0703, "WEIGHTS readback");
    check(lookup_weight == 3 && cmd_weight == 7, "weight outputs", "wrong weights");

    // Status and gauges from the datapath
    table_empty = 1'b0;
    cmd_idle = 1'b0;
    read_check(RegStatus, 32'b001, "STATUS busy");
    table_empty = 1'b1;
    cmd_idle = 1'b1;
    shared_in_use = 10'h2A5;
    read_check(RegSharedInUse, 32'h2A5, "SHARED_IN_USE");
    for (int t = 0; t < T; t++) begin
      entries[t] = entry_count_t'(100 * t + 7);
      credits[t] = credit_count_t'(65535 - t);
    end
    step();
    step();
    read_check(RegEntries, (100 * T * (T - 1)) / 2 + 7 * T, "ENTRIES sum");
    for (int t = 0; t < T; t++) begin
      read_check(tenant_reg(t, 'h10), 100 * t + 7, "tenant ENTRIES");
      read_check(tenant_reg(t, 'h14), 65535 - t, "tenant CREDITS");
    end
  endtask

  task automatic test_errors();
    write_refused(RegId, 1, 4'hF, "write to ID refused");
    write_refused(RegStatus, 1, 4'hF, "write to STATUS refused");
    write_refused(tenant_reg(0, 'h10), 1, 4'hF, "write to tenant ENTRIES refused");
    write_refused(RegCounters, 1, 4'hF, "write to a counter refused");
    write_refused(stat_reg(0, 0), 1, 4'hF, "write to a tenant counter refused");
    write_refused(RegCtrl, 0, 4'b0111, "partial strobe refused");
    read_check(RegCtrl, 1, "CTRL unchanged after a refused write");
    read_refused(16'h0028, "unlisted global address");
    read_refused(16'h0088, "past the global counters");
    read_refused(16'h0002, "unaligned address");
    read_refused(16'h0100, "unlisted address");
    read_refused(tenant_reg(0, 'h18), "unlisted tenant offset");
    read_refused(matrix_reg(0, HashInW), "matrix row past the last");
    read_refused(matrix_reg(3, HashInW), "matrix row past the last, way 3");
    read_refused(16'h3000, "past the matrices");
    read_refused(stat_reg(0, 'h48), "unlisted statistics offset");
    read_refused(16'hF000, "top of the address space");
    if (T < MaxTenants) begin
      read_refused(tenant_reg(T, 0), "tenant past the build");
      read_refused(stat_reg(T, 0), "statistics of a tenant past the build");
    end
    write_refused(16'h0028, 1, 4'hF, "write to an unlisted address");
    read_check(RegGlobalStatClear, 0, "write-only reads zero");
    read_check(stat_reg(1, 'h40), 0, "tenant write-only reads zero");
  endtask

  task automatic test_err_status();
    logic [31:0] rdata;
    bit err;
    err_tenant[FlowErrCreditOverflow] = 4'(T - 1);
    err_tenant[FlowErrBadTenant] = 4'hF;
    err_tenant[FlowErrFull] = 4'(1);
    err_event = 3'b100;
    step();
    err_event = '0;
    read_check(RegErrStatus, 3'b100, "FULL sets its bit");
    read_check(RegErrTenant, 1, "ERR_TENANT of FULL");
    check(!irq, "masked cause raises no interrupt", "irq up");
    write_ok(RegIrqMask, 32'hFFFF_FFFC, "IRQ_MASK write");
    read_check(RegIrqMask, 3'b100, "IRQ_MASK reserved bits");
    step();
    check(irq, "unmasked cause raises the interrupt", "irq low");
    err_event = 3'b110;
    step();
    err_event = '0;
    read_check(RegErrTenant, 15, "ERR_TENANT names the lowest cause");
    err_event = 3'b001;
    step();
    err_event = '0;
    read_check(RegErrStatus, 3'b111, "ERR_STATUS holds every cause");
    read_check(RegErrTenant, T - 1, "ERR_TENANT of CREDIT_OVERFLOW");
    write_ok(RegErrStatus, 3'b110, "ERR_STATUS clear");
    read_check(RegErrStatus, 3'b001, "write 1 clears");
    step();
    check(!irq, "interrupt follows the mask", "irq up");

    // A cause in the clear's own cycle stays set
    access_event = 3'b001;
    event_in_access = 1'b1;
    apb(1'b1, RegErrStatus, 3'b001, 4'hF, rdata, err);
    event_in_access = 1'b0;
    read_check(RegErrStatus, 3'b001, "cause in the clear cycle stays set");
    write_ok(RegErrStatus, 3'b111, "ERR_STATUS clear");
    read_check(RegErrStatus, 0, "ERR_STATUS clear");
    write_ok(RegIrqMask, 0, "IRQ_MASK clear");
  endtask

  task automatic test_tenants();
    for (int t = 0; t < T; t++) begin
      write_ok(tenant_reg(t, 'h00), 32'hFFFF_FFF0 | (t % 2), "TENANT_CTRL write");
      write_ok(tenant_reg(t, 'h04), 32'hABCD_0000 | (1000 + t), "ENTRY_LIMIT write");
      write_ok(tenant_reg(t, 'h08), 32'hF0 | (t % 16), "AGE_LIMIT write");
    end
    for (int t = 0; t < T; t++) begin
      read_check(tenant_reg(t, 'h00), t % 2, "TENANT_CTRL readback");
      read_check(tenant_reg(t, 'h04), 1000 + t, "ENTRY_LIMIT readback");
      read_check(tenant_reg(t, 'h08), t % 16, "AGE_LIMIT readback");
      check(tenant_cfg[t].enable == 1'(t % 2) && tenant_cfg[t].entry_limit == limit_t'(1000 + t)
            && tenant_cfg[t].age_limit == age_t'(t % 16), "tenant configuration output",
            $sformatf("tenant %0d", t));
    end

    // Quota: the sum of max(GUARANTEED, in_use) must stay within B
    for (int t = 0; t < T; t++) in_use[t] = '0;
    write_ok(tenant_reg(2, 'h0C), (B << 16) | (B / T - 10), "QUOTA lowered");
    in_use[0] = quota_t'(B / T + 5);
    step();
    write_refused(tenant_reg(1, 'h0C), (B << 16) | (B / T + 6), 4'hF,
                  "QUOTA raise past B refused");
    read_check(tenant_reg(1, 'h0C), (B << 16) | (B / T), "QUOTA unchanged");
    write_ok(tenant_reg(1, 'h0C), (B << 16) | (B / T + 5), "QUOTA raise up to B");
    write_ok(tenant_reg(0, 'h0C), 32'hFE00_0000 | (3 << 16) | 2, "QUOTA below in_use");
    read_check(tenant_reg(0, 'h0C), (3 << 16) | 2, "QUOTA readback");
    check(tenant_cfg[0].quota_guaranteed == 2 && tenant_cfg[0].quota_shared == 3,
          "quota output", "wrong quota");
    write_refused(tenant_reg(3 % T, 'h0C), (B << 16) | (B / T + 1), 4'hF,
                  "QUOTA raise past B refused");
    in_use[0] = '0;
    step();
  endtask

  task automatic test_matrices();
    int pulses_before;
    logic [31:0] value;
    for (int t = 0; t < T; t++) write_ok(tenant_reg(t, 'h00), 0, "tenant disabled");
    write_ok(tenant_reg(T - 1, 'h00), 1, "tenant enabled");
    write_refused(matrix_reg(0, 0), 1, 4'hF, "matrix write with a tenant enabled");
    write_ok(tenant_reg(T - 1, 'h00), 0, "tenant disabled");
    table_empty = 1'b0;
    write_refused(matrix_reg(0, 0), 1, 4'hF, "matrix write with entries held");
    table_empty = 1'b1;
    cmd_idle = 1'b0;
    write_refused(matrix_reg(0, 0), 1, 4'hF, "matrix write with a command held");
    cmd_idle = 1'b1;
    check(matrix_writes == 0, "no pulse for a refused matrix write", "pulse seen");

    pulses_before = matrix_writes;
    for (int w = 0; w < Ways; w++) begin
      foreach (matrix_row_list[i]) begin
        value = 32'hFFFF_0000 | (w * 1000 + matrix_row_list[i]);
        write_ok(matrix_reg(w, matrix_row_list[i]), value, "matrix write");
      end
    end
    check(matrix_writes - pulses_before == Ways * $size(matrix_row_list), "one pulse per matrix write",
          $sformatf("%0d pulses", matrix_writes - pulses_before));
    for (int w = 0; w < Ways; w++) begin
      foreach (matrix_row_list[i]) begin
        value = (w * 1000 + matrix_row_list[i]) & ((1 << IdxW) - 1);
        read_check(matrix_reg(w, matrix_row_list[i]), value, "matrix readback");
        check(matrices[w][matrix_row_list[i]] == index_t'(value), "matrix output",
              $sformatf("way %0d row %0d", w, matrix_row_list[i]));
      end
    end
    read_check(matrix_reg(1, 5), 0, "matrix row not written");
  endtask

  task automatic test_stats();
    flow_stat_t s;
    logic [T-1:0] stall;
    int t0 = 0;
    int t1 = T - 1;

    for (int i = 0; i < 5; i++) begin
      s = '0;
      s.lookup = 1'b1;
      s.lookup_tenant = tenant_t'(t1);
      s.hit = (i < 3);
      s.miss = (i >= 3);
      s.result_tenant = tenant_t'(t1);
      s.insert = (i < 2);
      s.insert_fail = (i == 2);
      s.delete_done = (i == 3);
      s.aged = (i == 4);
      s.cmd_tenant = tenant_t'(t0);
      s.move = 1'b1;
      s.pass = (i != 0);
      s.depth_valid = 1'b1;
      s.depth = DepthBinW'(i);
      stall = '0;
      stall[t1] = 1'b1;
      pulse(s, stall);
    end
    s = '0;
    s.depth_valid = 1'b1;
    s.depth = DepthBinW'(DepthBins - 1);
    pulse(s, '0);
    pulse(s, '0);
    repeat (3) step();

    read_counter(stat_reg(t1, 'h00), 5, "LOOKUPS");
    read_counter(stat_reg(t1, 'h08), 3, "HITS");
    read_counter(stat_reg(t1, 'h10), 2, "MISSES");
    read_counter(stat_reg(t0, 'h18), 2, "INSERTS");
    read_counter(stat_reg(t0, 'h20), 1, "INSERT_FAILS");
    read_counter(stat_reg(t0, 'h28), 1, "DELETES");
    read_counter(stat_reg(t0, 'h30), 1, "AGED");
    read_counter(stat_reg(t1, 'h38), 5, "CREDIT_STALL");
    read_counter(stat_reg(t0, 'h00), 0, "LOOKUPS of another tenant");
    read_counter(RegCounters + 0, 5, "MOVES");
    read_counter(RegCounters + 8, 4, "PASSES");
    for (int b = 0; b < DepthBins; b++) begin
      int want = (b < 5) ? 1 : 0;
      if (b == DepthBins - 1) want = 2;
      read_counter(16'(RegCounters + 16 + 8 * b), want, "DEPTH");
    end

    write_ok(stat_reg(t1, 'h40), 1, "STAT_CLEAR");
    read_counter(stat_reg(t1, 'h00), 0, "LOOKUPS after clear");
    read_counter(stat_reg(t0, 'h18), 2, "other tenant kept");
    write_ok(RegGlobalStatClear, 1, "GLOBAL_STAT_CLEAR");
    read_counter(RegCounters + 0, 0, "MOVES after clear");
    read_counter(16'(RegCounters + 16 + 8 * (DepthBins - 1)), 0, "DEPTH_FULL after clear");

    // An event in the clear's first access cycle counts after it, one in the
    // setup cycle does not
    s = '0;
    s.lookup = 1'b1;
    s.lookup_tenant = tenant_t'(t1);
    for (int i = 0; i < 3; i++) pulse(s, '0);
    setup_stat = s;
    access_stat = s;
    access_stat.lookup_tenant = tenant_t'(t1);
    stat_around_access = 1'b1;
    write_ok(stat_reg(t1, 'h40), 1, "STAT_CLEAR");
    stat_around_access = 1'b0;
    repeat (3) step();
    read_counter(stat_reg(t1, 'h00), 1, "LOOKUPS counted from the clear cycle on");

    // Upper bits, set through the hierarchy since nothing counts that far: the
    // HI read returns bits 47:32 as they were at the LO read
    begin
      int index = t0 * 8 + 5;
      dut.u_stats.high_q[index] = 24'hABCD_EF;
      dut.u_stats.low_q[index] = 24'h12_3456;
      read_check(stat_reg(t0, 'h28), 32'hEF12_3456, "LO with upper bits");
      dut.u_stats.high_q[index] = 24'h0000_01;
      read_check(stat_reg(t0, 'h2C), 32'h0000_ABCD, "HI from the holding register");
      read_check(stat_reg(t0, 'h28), 32'h0112_3456, "LO after a change");
      read_check(stat_reg(t0, 'h2C), 32'h0000_0000, "HI after a change");
    end

    credit_stall = '0;
    credit_stall[t0] = 1'b1;
    step();
    credit_stall = '0;
    repeat (3) step();
    read_counter(stat_reg(t0, 'h38), 1, "CREDIT_STALL");
  endtask

  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = Seed;
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;

    ready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    in_use = '0;
    shared_in_use = '0;
    entries = '0;
    table_empty = 1'b1;
    cmd_idle = 1'b1;
    credits = '0;
    credit_stall = '0;
    stat = '0;
    err_event = '0;
    err_tenant = '0;
    event_in_access = 1'b0;
    stat_around_access = 1'b0;
    matrix_writes = 0;
    running = 1'b1;

    repeat (3) step();
    rst_n = 1'b1;
    step();

    test_ready();
    test_reset_values();
    test_global();
    test_errors();
    test_err_status();
    test_tenants();
    test_matrices();
    test_stats();

    running = 1'b0;
    finish();
  end

endmodule
