// Single-port RAM wrapper, one access per cycle, read data one cycle later.
// Arrays over 4,096 bits map to 256 x 64 macros in synthesis.
module swl_ram_1rw #(
    parameter  int unsigned Depth = 256,
    parameter  int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic req_i,
    input logic we_i,
    input logic [AddrW-1:0] addr_i,
    input logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  // Macros replace large arrays in synthesis only; simulation keeps the model
`ifdef SYNTHESIS
  localparam bit MapMacros = 1'b1;
`else
  localparam bit MapMacros = 1'b0;
`endif

  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 64;
  localparam bit UseMacro = (Depth * Width > 4096) && (Depth % MacroDepth == 0)
      && (Width % MacroWidth == 0);

  if (MapMacros && UseMacro) begin : gen_macro
    localparam int unsigned Rows = Depth / MacroDepth;
    localparam int unsigned Cols = Width / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Rows-1:0][Width-1:0] row_rdata;

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_sel;
      assign row_sel = (Rows == 1) || (addr_i[AddrW-1-:RowW] == RowW'(r));
      for (genvar c = 0; c < Cols; c++) begin : gen_col
        fakeram_256x64 u_macro (
            .clk(clk_i),
            .ce_in(req_i && row_sel),
            .we_in(we_i),
            .addr_in(addr_i[7:0]),
            .wd_in(wdata_i[c*MacroWidth+:MacroWidth]),
            .rd_out(row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    if (Rows == 1) begin : gen_one_row
      assign rdata_o = row_rdata[0];
    end else begin : gen_rows
      logic [RowW-1:0] row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          row_q <= addr_i[AddrW-1-:RowW];
        end
      end

      assign rdata_o = row_rdata[row_q];
    end
  end else begin : gen_model
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule
