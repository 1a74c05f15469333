module swl_probe_sched
  import swl_lpm_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  localparam int unsigned T = Cfg.num_tenants,
  localparam int unsigned IdW = $clog2(Cfg.num_reads)
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Key store write at admission
  input  logic adm_valid_i,
  input  lookup_t adm_i,

  input  logic round_valid_i,
  output logic round_ready_o,
  input  round_req_t round_i,

  // Overflow hops, always taken
  input  logic ovf_valid_i,
  input  overflow_req_t ovf_i,

  // Update engine reads
  input  logic upd_rd_valid_i,
  output logic upd_rd_ready_o,
  input  update_read_t upd_rd_i,

  input  matrix_t matrix_i,
  input  bank_cfg_t [T-1:0][1:0] bank_cfg_i,
  input  tenant_cfg_t [T-1:0] tenant_cfg_i,
  input  weight_t update_weight_i,

  // Read tracker slots
  input  logic slot_avail_i,
  input  rslot_t slot_id_i,
  output logic slot_take_o,
  output logic slot_wr_valid_o,
  output rslot_t slot_wr_id_o,
  output rslot_entry_t slot_wr_o,

  // AXI4 read address
  output logic m_axi_arvalid_o,
  input  logic m_axi_arready_i,
  output addr_t m_axi_araddr_o,
  output logic [IdW-1:0] m_axi_arid_o,

  output logic issue_valid_o,
  output issue_t issue_o
);

endmodule
