// Update engine. Not built yet: it takes no command, sends no response and
// leaves the write channels idle.
module swl_update
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned DataW = Cfg.axi_data_w,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Command and response streams
    input logic s_update_tvalid_i,
    output logic s_update_tready_o,
    input update_cmd_t s_update_tdata_i,
    output logic m_update_tvalid_o,
    input logic m_update_tready_i,
    output update_rsp_t m_update_tdata_o,

    // Configuration, for the command checks
    input tenant_cfg_t [T-1:0] tenant_cfg_i,
    input bank_cfg_t [T-1:0][1:0] bank_cfg_i,

    // Bucket reads through the probe scheduler, data from the read tracker
    output logic upd_rd_valid_o,
    input logic upd_rd_ready_i,
    output update_read_t upd_rd_o,
    input logic upd_data_valid_i,
    input update_data_t upd_data_i,

    // Filter writes into the Bloom banks
    output logic fw_valid_o,
    input logic fw_ready_i,
    output filter_write_t fw_o,

    // Lookups admitted and decided, for the DELETE fence
    input logic adm_valid_i,
    input lookup_t adm_i,
    input logic decision_valid_i,
    input decision_t decision_i,

    // Epoch switch, served by the register file: the request is held until
    // the response pulse
    output logic epoch_req_valid_o,
    output tenant_t epoch_req_tenant_o,
    input logic epoch_rsp_valid_i,
    input update_status_e epoch_rsp_status_i,

    // AXI4 manager, write channels
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output uctx_t m_axi_awid_o,
    output addr_t m_axi_awaddr_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    output logic [DataW-1:0] m_axi_wdata_o,
    output logic [StrbW-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    input uctx_t m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,

    // Command retired with an error
    output err_event_t update_err_o
);

  assign s_update_tready_o = 1'b0;
  assign m_update_tvalid_o = 1'b0;
  assign m_update_tdata_o = '0;
  assign upd_rd_valid_o = 1'b0;
  assign upd_rd_o = '0;
  assign fw_valid_o = 1'b0;
  assign fw_o = '0;
  assign epoch_req_valid_o = 1'b0;
  assign epoch_req_tenant_o = '0;
  assign m_axi_awvalid_o = 1'b0;
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = '0;
  assign m_axi_wvalid_o = 1'b0;
  assign m_axi_wdata_o = '0;
  assign m_axi_wstrb_o = '0;
  assign m_axi_wlast_o = 1'b0;
  assign update_err_o = '0;

  // BREADY rises with the other readies, one edge after the internal reset
  logic bready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready_o = bready_q;

  logic unused_inputs;

  assign unused_inputs = ^{
    s_update_tvalid_i,
    s_update_tdata_i,
    m_update_tready_i,
    tenant_cfg_i,
    bank_cfg_i,
    upd_rd_ready_i,
    upd_data_valid_i,
    upd_data_i,
    fw_ready_i,
    adm_valid_i,
    adm_i,
    decision_valid_i,
    decision_i,
    epoch_rsp_valid_i,
    epoch_rsp_status_i,
    m_axi_awready_i,
    m_axi_wready_i,
    m_axi_bvalid_i,
    m_axi_bid_i,
    m_axi_bresp_i
  };

endmodule
