module swl_hash
  import swl_lpm_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  localparam int unsigned T = Cfg.num_tenants
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic adm_valid_i,
  input  lookup_t adm_i,

  input  matrix_t matrix_i,
  input  bank_cfg_t [T-1:0][1:0] bank_cfg_i,

  output logic hashed_valid_o,
  output hashed_t hashed_o
);

endmodule
