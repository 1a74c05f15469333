// Unit testbench of the two-port RAM wrapper as synthesis maps it to macros

module tb_swl_ram #(
  parameter int Build = 0,
  parameter int Seed = 1
);
  // Build 0: two rows of macros and a word wider than one macro, so that
  // both the row select and the column padding are used. Build 1: fewer
  // words than a macro row, in the low words of one macro.
  localparam int Depth = (Build == 0) ? 256 : 64;
  localparam int Width = (Build == 0) ? 100 : 66;
  localparam int AddrW = $clog2(Depth);
  localparam int RandomCycles = 6000;
  localparam int CycleLimit = Depth + RandomCycles + 100;
  localparam string Name = "ram";

  // DUT
  logic clk = 1'b0;
  logic we;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;
  logic re;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] rdata;

  swl_ram_1r1w #(
    .Depth(Depth),
    .Width(Width)
  ) dut (
    .clk_i(clk),
    .we_i(we),
    .waddr_i(waddr),
    .wdata_i(wdata),
    .re_i(re),
    .raddr_i(raddr),
    .rdata_o(rdata)
  );

  always #5 clk = ~clk;

  `include "tb_common.svh"

  // Reference memory and the word the read port must show
  logic [Width-1:0] memory[Depth];
  bit filling;
  int fill_addr;
  bit pending_valid;
  logic [Width-1:0] pending;
  bit shown_valid;
  logic [Width-1:0] shown;
  bit last_read;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) word[i+:32] = rand32();
    return word;
  endfunction

  // The word read on an edge shows from the next cycle on and stays until
  // the next read, whatever the read address does meanwhile
  task automatic drive();
    shown_valid = pending_valid;
    shown = pending;
    last_read = re;

    we = 1'b0;
    re = 1'b0;
    waddr = AddrW'(rand32());
    wdata = random_word();
    raddr = AddrW'(rand32());

    if (filling) begin
      we = 1'b1;
      waddr = AddrW'(fill_addr);
      fill_addr++;
    end else begin
      we = chance(50);
      re = chance(50);
      // Callers bypass a read of the word written on the same edge
      if (we && re && raddr == waddr) raddr = raddr + AddrW'(1);
    end

    if (re) begin
      pending_valid = 1'b1;
      pending = memory[raddr];
    end
    if (we) memory[waddr] = wdata;
  endtask

  task automatic sample();
    if (shown_valid) begin
      check(rdata === shown, last_read ? "read data" : "read data held",
            $sformatf("got %h, want %h", rdata, shown));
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
    rng ^= longint'(seed) * 64'h2545_F491_4F6C_DD1D;
    repeat (4) void'(rand32());

    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    wdata = '0;
    raddr = '0;
    pending_valid = 1'b0;
    filling = 1'b1;
    fill_addr = 0;
    running = 1'b1;

    wait (fill_addr == Depth);
    filling = 1'b0;
    repeat (RandomCycles) step();

    running = 1'b0;
    finish();
  end

endmodule
