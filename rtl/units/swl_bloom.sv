module swl_bloom
  import swl_lpm_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic hashed_valid_i,
  input  hashed_t hashed_i,

  // Filter writes from the update engine
  input  logic fw_valid_i,
  output logic fw_ready_o,
  input  filter_write_t fw_i,
  output logic hold_req_o,

  output logic cand_valid_o,
  output cand_t cand_o
);

endmodule
