// Simulation model of the 128 x 64 register file macro, one read and one write port
module fakeregfile_128x64 (
    input logic wclk,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    input logic rclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

  // Write port
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (int i = 0; i < 128; i++) mem[i] <= 'x;
    end
  end

  // Read port
  // A read of the word written on the same edge returns unknown data, as
  // the RAM wrapper's own model does, because its callers bypass it.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if ($isunknown(raddr_in) || (wen_in !== 1'b0 && waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
