module swl_read_tracker
  import swl_lpm_pkg::*;
#(
  parameter cfg_t Cfg = CfgLarge,
  localparam int unsigned T = Cfg.num_tenants,
  localparam int unsigned IdW = $clog2(Cfg.num_reads),
  localparam int unsigned DataW = Cfg.axi_data_w
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Slot free list
  output logic slot_avail_o,
  output rslot_t slot_id_o,
  input  logic slot_take_i,

  // Slot table write at primary issue
  input  logic slot_wr_valid_i,
  input  rslot_t slot_wr_id_i,
  input  rslot_entry_t slot_wr_i,

  // AXI4 read data
  input  logic m_axi_rvalid_i,
  output logic m_axi_rready_o,
  input  logic [IdW-1:0] m_axi_rid_i,
  input  logic [DataW-1:0] m_axi_rdata_i,
  input  logic [1:0] m_axi_rresp_i,
  input  logic m_axi_rlast_i,

  input  tenant_cfg_t [T-1:0] tenant_cfg_i,

  output logic ovf_valid_o,
  output overflow_req_t ovf_o,

  output logic outcome_valid_o,
  output outcome_t outcome_o,

  output logic upd_data_valid_o,
  output update_data_t upd_data_o,

  output err_event_t read_resp_err_o,
  output err_event_t window_err_o
);

endmodule
