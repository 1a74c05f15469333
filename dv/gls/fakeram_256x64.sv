// Simulation model of the 256 x 64 single-port RAM macro
module fakeram_256x64 (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem[256];

  // Read data holds until the next read, as in the RAM wrapper's own model.
  // An unknown enable or address may have written any word, so the whole
  // array turns unknown.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= $isunknown(addr_in) ? 'x : mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0) begin
      for (int i = 0; i < 256; i++) mem[i] <= 'x;
      rd_out <= 'x;
    end
  end

  // Filter backdoor
  // A macro of a Bloom filter bank finds its bank and row in its own
  // instance path, which is the same in the RTL and in the flat netlist.
  int bank = -1;
  int row = -1;

  initial begin
    string path;
    path = $sformatf("%m");
    bank = swl_gls_pkg::index_after(path, "u_bloom.gen_bank[");
    row = swl_gls_pkg::index_after(path, "gen_row[");
  end

  always @(swl_gls_pkg::load_count) begin
    if (bank >= 0 && swl_gls_pkg::load_bank == bank && swl_gls_pkg::load_word / 256 == row) begin
      mem[swl_gls_pkg::load_word%256] = swl_gls_pkg::load_data;
    end
  end

endmodule
