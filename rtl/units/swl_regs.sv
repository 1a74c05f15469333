module swl_regs
  import swl_lpm_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  localparam int unsigned T = Cfg.num_tenants
) (
  input  logic clk_i,
  input  logic rst_ni,

  // APB4
  input  logic psel_i,
  input  logic penable_i,
  input  logic pwrite_i,
  input  logic [ApbAddrW-1:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [3:0] pstrb_i,
  input  logic [2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic pready_o,
  output logic pslverr_o,

  // Configuration
  output logic engine_enable_o,
  output matrix_t matrix_o,
  output bank_cfg_t [T-1:0][1:0] bank_cfg_o,
  output tenant_cfg_t [T-1:0] tenant_cfg_o,
  output weight_t update_weight_o,

  // State from the datapath
  input  quota_t [T-1:0] guarantee_charged_i,
  input  quota_t shared_in_use_i,
  input  logic [T-1:0][1:0] bank_busy_i,
  input  logic idle_i,

  // Error causes
  input  err_event_t credit_overflow_i,
  input  err_event_t read_resp_err_i,
  input  err_event_t window_err_i,
  input  err_event_t bad_tenant_i,

  output logic irq_o
);

endmodule
