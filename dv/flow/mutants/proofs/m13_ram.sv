// Two-port RAM for the m13 proof. Both copies read the miter's free data,
// the group RAM and the parent RAM each their own.
module swl_ram_1r1w
  import swl_flow_cmd_pkg::*;
#(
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

  if (Width == $bits(node_group_t)) begin : gen_groups
    assign rdata_o = m13_miter.group_rdata_i;
  end else begin : gen_parents
    assign rdata_o = m13_miter.parent_rdata_i;
  end

  logic unused_inputs;

  assign unused_inputs = ^{clk_i, we_i, waddr_i, wdata_i, re_i, raddr_i};

endmodule
