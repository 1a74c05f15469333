// Port views of the PDK's memory macros, for elaboration and lint only
module fakeram_256x64 (
  input  wire clk,
  input  wire ce_in,
  input  wire we_in,
  input  wire [7:0] addr_in,
  input  wire [63:0] wd_in,
  output wire [63:0] rd_out
);
endmodule

module fakeregfile_128x64 (
  input  wire wclk,
  input  wire wen_in,
  input  wire [6:0] waddr_in,
  input  wire [63:0] wdata_in,
  input  wire [63:0] wmask_in,
  input  wire rclk,
  input  wire ren_in,
  input  wire [6:0] raddr_in,
  output wire [63:0] rdata_out
);
endmodule
