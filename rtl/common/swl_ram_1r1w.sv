// Two-port RAM wrapper, one read and one write per cycle, read data one cycle
// later. A read of the address written in the same cycle returns unknown
// data, so callers bypass. Arrays over 4,096 bits map to 128 x 64 register
// file macros in synthesis, and an array of 64 to 127 words uses the low
// words of one macro row.
module swl_ram_1r1w #(
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [Width-1:0] wdata_i,
    input logic re_i,
    input logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // Macros replace large arrays in synthesis only; simulation keeps the model
`ifdef SYNTHESIS
  localparam bit MapMacros = 1'b1;
`else
  localparam bit MapMacros = 1'b0;
`endif

  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned MacroAddrW = 7;
  localparam bit UseMacro = (Depth * Width > 4096) &&
      ((Depth % MacroDepth == 0) || (Depth >= MacroDepth / 2 && Depth < MacroDepth));

  if (MapMacros && UseMacro) begin : gen_macro
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [PadW-1:0] wdata_pad;
    logic [Rows-1:0][PadW-1:0] row_rdata;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;

    assign wdata_pad = PadW'(wdata_i);

    if (AddrW < MacroAddrW) begin : gen_short_addr
      assign macro_waddr = MacroAddrW'(waddr_i);
      assign macro_raddr = MacroAddrW'(raddr_i);
    end else begin : gen_full_addr
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
    end

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic wsel;
      logic rsel;
      assign wsel = (Rows == 1) || (waddr_i[AddrW-1-:RowW] == RowW'(r));
      assign rsel = (Rows == 1) || (raddr_i[AddrW-1-:RowW] == RowW'(r));
      for (genvar c = 0; c < Cols; c++) begin : gen_col
        fakeregfile_128x64 u_macro (
            .wclk(clk_i),
            .wen_in(we_i && wsel),
            .waddr_in(macro_waddr),
            .wdata_in(wdata_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in({MacroWidth{1'b1}}),
            .rclk(clk_i),
            .ren_in(re_i && rsel),
            .raddr_in(macro_raddr),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    if (Rows == 1) begin : gen_one_row
      assign rdata_o = row_rdata[0][Width-1:0];
    end else begin : gen_rows
      logic [RowW-1:0] row_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          row_q <= raddr_i[AddrW-1-:RowW];
        end
      end

      assign rdata_o = row_rdata[row_q][Width-1:0];
    end
  end else begin : gen_model
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
`ifdef SYNTHESIS
        rdata_q <= mem_q[raddr_i];
`else
        rdata_q <= (we_i && waddr_i == raddr_i) ? 'x : mem_q[raddr_i];
`endif
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
