// Proof harness of swl_update at 16 update contexts and two tenants, with a
// memory and scheduler that answer only what was asked
module swl_update_formal
  import swl_lpm_pkg::*;
#(
    parameter int unsigned Contexts = 16,
    localparam cfg_t Cfg = '{
        num_tenants: 2,
        num_banks: 16,
        bank_words: 1024,
        num_ctx: 32,
        num_reads: 32,
        axi_data_w: 256,
        beats_per_bucket: 2,
        num_uctx: Contexts,
        budget_max: 4
    },
    localparam int unsigned DataW = Cfg.axi_data_w,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic s_update_tvalid_i,
    input update_cmd_t s_update_tdata_i,
    input logic m_update_tready_i,
    input tenant_cfg_t [1:0] tenant_cfg_i,
    input bank_cfg_t [1:0][1:0] bank_cfg_i,
    input logic upd_rd_ready_i,
    input logic upd_data_valid_i,
    input update_data_t upd_data_i,
    input logic fw_ready_i,
    input logic epoch_rsp_valid_i,
    input update_status_e epoch_rsp_status_i,
    input logic m_axi_awready_i,
    input logic m_axi_wready_i,
    input logic m_axi_bvalid_i,
    input uctx_t m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i
);

  logic started_q = 1'b0;
  logic s_update_tready;
  logic m_update_tvalid;
  update_rsp_t m_update_tdata;
  logic upd_rd_valid;
  update_read_t upd_rd;
  logic fw_valid;
  filter_write_t fw;
  logic epoch_req_valid;
  tenant_t epoch_req_tenant;
  logic m_axi_awvalid;
  uctx_t m_axi_awid;
  addr_t m_axi_awaddr;
  logic m_axi_wvalid;
  logic [DataW-1:0] m_axi_wdata;
  logic [StrbW-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;
  err_event_t update_err;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Reads, writes and switches outstanding, one of each per context at most
  logic [Contexts-1:0] read_open_q;
  logic [Contexts-1:0] addr_open_q;
  logic [Contexts-1:0] data_open_q;
  logic epoch_answered_q;
  logic [$clog2(Contexts)-1:0] read_ctx;
  logic [$clog2(Contexts)-1:0] data_ctx;
  logic [$clog2(Contexts)-1:0] aw_ctx;
  logic [$clog2(Contexts)-1:0] b_ctx;
  logic w_ctx_known_q;
  logic [$clog2(Contexts)-1:0] w_ctx_q;

  assign read_ctx = upd_rd.uctx[$clog2(Contexts)-1:0];
  assign data_ctx = upd_data_i.uctx[$clog2(Contexts)-1:0];
  assign aw_ctx = m_axi_awid[$clog2(Contexts)-1:0];
  assign b_ctx = m_axi_bid_i[$clog2(Contexts)-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q <= '0;
      addr_open_q <= '0;
      data_open_q <= '0;
      epoch_answered_q <= 1'b0;
      w_ctx_known_q <= 1'b0;
    end else begin
      if (upd_rd_valid && upd_rd_ready_i) begin
        read_open_q[read_ctx] <= 1'b1;
      end
      if (upd_data_valid_i) begin
        read_open_q[data_ctx] <= 1'b0;
      end
      if (m_axi_awvalid && m_axi_awready_i) begin
        addr_open_q[aw_ctx] <= 1'b1;
        w_ctx_known_q <= 1'b1;
        w_ctx_q <= aw_ctx;
      end
      if (m_axi_wvalid && m_axi_wready_i && m_axi_wlast) begin
        data_open_q[w_ctx_q] <= 1'b1;
      end
      if (m_axi_bvalid_i && m_axi_bready) begin
        addr_open_q[b_ctx] <= 1'b0;
        data_open_q[b_ctx] <= 1'b0;
      end
      epoch_answered_q <= epoch_rsp_valid_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!upd_data_valid_i || ((32'(upd_data_i.uctx) < Contexts) && read_open_q[data_ctx]));
      assume (!m_axi_bvalid_i || ((32'(m_axi_bid_i) < Contexts) && addr_open_q[b_ctx] &&
                                  data_open_q[b_ctx]));
      assume (!epoch_rsp_valid_i || (epoch_req_valid && !epoch_answered_q));
    end
  end

  swl_update #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s_update_tvalid_i(s_update_tvalid_i),
      .s_update_tready_o(s_update_tready),
      .s_update_tdata_i(s_update_tdata_i),
      .m_update_tvalid_o(m_update_tvalid),
      .m_update_tready_i(m_update_tready_i),
      .m_update_tdata_o(m_update_tdata),
      .tenant_cfg_i(tenant_cfg_i),
      .bank_cfg_i(bank_cfg_i),
      .upd_rd_valid_o(upd_rd_valid),
      .upd_rd_ready_i(upd_rd_ready_i),
      .upd_rd_o(upd_rd),
      .upd_data_valid_i(upd_data_valid_i),
      .upd_data_i(upd_data_i),
      .fw_valid_o(fw_valid),
      .fw_ready_i(fw_ready_i),
      .fw_o(fw),
      .adm_valid_i(1'b0),
      .adm_i('0),
      .decision_valid_i(1'b0),
      .decision_i('0),
      .epoch_req_valid_o(epoch_req_valid),
      .epoch_req_tenant_o(epoch_req_tenant),
      .epoch_rsp_valid_i(epoch_rsp_valid_i),
      .epoch_rsp_status_i(epoch_rsp_status_i),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o(m_axi_awid),
      .m_axi_awaddr_o(m_axi_awaddr),
      .m_axi_wvalid_o(m_axi_wvalid),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_wdata_o(m_axi_wdata),
      .m_axi_wstrb_o(m_axi_wstrb),
      .m_axi_wlast_o(m_axi_wlast),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .update_err_o(update_err)
  );

  // Two responses, and a response after a bucket write, must be reachable
  logic answered_q;
  logic written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answered_q <= 1'b0;
      written_q  <= 1'b0;
    end else begin
      if (m_update_tvalid && m_update_tready_i) begin
        answered_q <= 1'b1;
      end
      if (m_axi_bvalid_i && m_axi_bready) begin
        written_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (answered_q && m_update_tvalid && m_update_tready_i);
      cover (written_q && m_update_tvalid && m_update_tready_i && (m_update_tdata.status == UpdOk));
    end
  end

endmodule
