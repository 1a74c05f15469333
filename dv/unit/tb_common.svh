// Random numbers, check bookkeeping and the cycle loop shared by the unit
// testbenches. A testbench provides clk, CycleLimit and the tasks drive,
// sample and finish.

  // Random numbers
  longint unsigned rng = 64'h9E37_79B9_7F4A_7C15;

  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return int'(rng >> 16);
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'(rand32() % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rand32() % 100) < percent;
  endfunction

  // Check bookkeeping
  int cycle;
  int passed;
  int failed;
  int fail_count[string];
  int pass_count[string];

  function automatic void fail(string name, string detail);
    failed++;
    if (!fail_count.exists(name)) fail_count[name] = 0;
    fail_count[name]++;
    if (fail_count[name] <= 5) begin
      $display("[%0d] FAIL %s: %s", cycle, name, detail);
    end
  endfunction

  function automatic void check(bit ok, string name, string detail);
    if (ok) begin
      passed++;
      if (!pass_count.exists(name)) pass_count[name] = 0;
      pass_count[name]++;
    end else begin
      fail(name, detail);
    end
  endfunction

  // Counts per check, the closing line, and the exit status
  task automatic close_checks(string name);
    foreach (pass_count[n]) $display("  %8d passed: %s", pass_count[n], n);
    foreach (fail_count[n]) $display("  %8d failed: %s", fail_count[n], n);
    $display("%s: %0d passed, %0d failed", name, passed, failed);
    if (failed > 0) $fatal(1, "%s failed", name);
    $finish;
  endtask

  // Cycle loop, the only caller of drive and sample
  bit running;

  always begin
    @(negedge clk);
    if (running) begin
      drive();
      #1;
      sample();
      cycle++;
      if (cycle >= CycleLimit) begin
        fail("cycle watchdog", $sformatf("no end after %0d cycles", cycle));
        finish();
      end
    end
  end

  task automatic step();
    @(negedge clk);
    #2;
  endtask
