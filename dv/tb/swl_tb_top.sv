// Top-level testbench wrapper: flat ports sized for the large build
module swl_tb_top #(
  parameter int Build = 0
) (
  input  logic clk_i,
  input  logic rst_ni,

  input  logic s_lookup_tvalid_i,
  output logic s_lookup_tready_o,
  input  logic [159:0] s_lookup_tdata_i,
  output logic [15:0] ingress_space_o,

  output logic m_result_tvalid_o,
  input  logic m_result_tready_i,
  output logic [63:0] m_result_tdata_o,

  input  logic credit_valid_i,
  output logic credit_ready_o,
  input  logic [3:0] credit_tenant_i,
  input  logic [7:0] credit_count_i,

  input  logic s_update_tvalid_i,
  output logic s_update_tready_o,
  input  logic [383:0] s_update_tdata_i,
  output logic m_update_tvalid_o,
  input  logic m_update_tready_i,
  output logic [31:0] m_update_tdata_o,

  output logic m_axi_arvalid_o,
  input  logic m_axi_arready_i,
  output logic [8:0] m_axi_arid_o,
  output logic [39:0] m_axi_araddr_o,
  output logic [7:0] m_axi_arlen_o,
  output logic [2:0] m_axi_arsize_o,
  output logic [1:0] m_axi_arburst_o,
  output logic [3:0] m_axi_arcache_o,
  output logic [2:0] m_axi_arprot_o,
  input  logic m_axi_rvalid_i,
  output logic m_axi_rready_o,
  input  logic [8:0] m_axi_rid_i,
  input  logic [511:0] m_axi_rdata_i,
  input  logic [1:0] m_axi_rresp_i,
  input  logic m_axi_rlast_i,

  output logic m_axi_awvalid_o,
  input  logic m_axi_awready_i,
  output logic [4:0] m_axi_awid_o,
  output logic [39:0] m_axi_awaddr_o,
  output logic [7:0] m_axi_awlen_o,
  output logic [2:0] m_axi_awsize_o,
  output logic [1:0] m_axi_awburst_o,
  output logic [3:0] m_axi_awcache_o,
  output logic [2:0] m_axi_awprot_o,
  output logic m_axi_wvalid_o,
  input  logic m_axi_wready_i,
  output logic [511:0] m_axi_wdata_o,
  output logic [63:0] m_axi_wstrb_o,
  output logic m_axi_wlast_o,
  input  logic m_axi_bvalid_i,
  output logic m_axi_bready_o,
  input  logic [4:0] m_axi_bid_i,
  input  logic [1:0] m_axi_bresp_i,

  input  logic psel_i,
  input  logic penable_i,
  input  logic pwrite_i,
  input  logic [15:0] paddr_i,
  input  logic [31:0] pwdata_i,
  input  logic [3:0] pstrb_i,
  input  logic [2:0] pprot_i,
  output logic [31:0] prdata_o,
  output logic pready_o,
  output logic pslverr_o,

  output logic irq_o,

  // Internal valids of the lookup path, for the latency test
  output logic [7:0] stage_valid_o
);
  /* verilator coverage_off */

  import swl_lpm_pkg::*;

  localparam cfg_t Cfg = build_cfg(build_e'(Build));
  localparam int unsigned T = Cfg.num_tenants;
  localparam int unsigned NB = Cfg.num_banks;
  localparam int unsigned IdW = $clog2(Cfg.num_reads);
  localparam int unsigned DataW = Cfg.axi_data_w;
  localparam int unsigned StrbW = DataW / 8;

  logic [T-1:0] ingress_space;
  logic [IdW-1:0] arid;
  logic [DataW-1:0] wdata;
  logic [StrbW-1:0] wstrb;
  lookup_req_t lookup_req;
  result_t result;
  update_cmd_t update_cmd;
  update_rsp_t update_rsp;

  assign lookup_req = lookup_req_t'(s_lookup_tdata_i);
  assign update_cmd = update_cmd_t'(s_update_tdata_i);
  assign m_result_tdata_o = 64'(result);
  assign m_update_tdata_o = 32'(update_rsp);
  assign ingress_space_o = 16'(ingress_space);
  assign m_axi_arid_o = 9'(arid);
  assign m_axi_wdata_o = 512'(wdata);
  assign m_axi_wstrb_o = 64'(wstrb);

  // A netlist has the build fixed and no parameter
`ifdef SWL_NETLIST
  swl_lpm dut (
`else
  swl_lpm #(
    .Build(swl_lpm_pkg::build_e'(Build))
  ) dut (
`endif
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .s_lookup_tvalid_i(s_lookup_tvalid_i),
    .s_lookup_tready_o(s_lookup_tready_o),
    .s_lookup_tdata_i(lookup_req),
    .ingress_space_o(ingress_space),
    .m_result_tvalid_o(m_result_tvalid_o),
    .m_result_tready_i(m_result_tready_i),
    .m_result_tdata_o(result),
    .credit_valid_i(credit_valid_i),
    .credit_ready_o(credit_ready_o),
    .credit_tenant_i(credit_tenant_i),
    .credit_count_i(credit_count_i),
    .s_update_tvalid_i(s_update_tvalid_i),
    .s_update_tready_o(s_update_tready_o),
    .s_update_tdata_i(update_cmd),
    .m_update_tvalid_o(m_update_tvalid_o),
    .m_update_tready_i(m_update_tready_i),
    .m_update_tdata_o(update_rsp),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_arid_o(arid),
    .m_axi_araddr_o(m_axi_araddr_o),
    .m_axi_arlen_o(m_axi_arlen_o),
    .m_axi_arsize_o(m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arcache_o(m_axi_arcache_o),
    .m_axi_arprot_o(m_axi_arprot_o),
    .m_axi_rvalid_i(m_axi_rvalid_i),
    .m_axi_rready_o(m_axi_rready_o),
    .m_axi_rid_i(m_axi_rid_i[IdW-1:0]),
    .m_axi_rdata_i(m_axi_rdata_i[DataW-1:0]),
    .m_axi_rresp_i(m_axi_rresp_i),
    .m_axi_rlast_i(m_axi_rlast_i),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_awid_o(m_axi_awid_o),
    .m_axi_awaddr_o(m_axi_awaddr_o),
    .m_axi_awlen_o(m_axi_awlen_o),
    .m_axi_awsize_o(m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awcache_o(m_axi_awcache_o),
    .m_axi_awprot_o(m_axi_awprot_o),
    .m_axi_wvalid_o(m_axi_wvalid_o),
    .m_axi_wready_i(m_axi_wready_i),
    .m_axi_wdata_o(wdata),
    .m_axi_wstrb_o(wstrb),
    .m_axi_wlast_o(m_axi_wlast_o),
    .m_axi_bvalid_i(m_axi_bvalid_i),
    .m_axi_bready_o(m_axi_bready_o),
    .m_axi_bid_i(m_axi_bid_i),
    .m_axi_bresp_i(m_axi_bresp_i),
    .psel_i(psel_i),
    .penable_i(penable_i),
    .pwrite_i(pwrite_i),
    .paddr_i(paddr_i),
    .pwdata_i(pwdata_i),
    .pstrb_i(pstrb_i),
    .pprot_i(pprot_i),
    .prdata_o(prdata_o),
    .pready_o(pready_o),
    .pslverr_o(pslverr_o),
    .irq_o(irq_o)
  );

  // Lookup path stages: admission, hash, filter, round, outcome, decision
`ifdef SWL_NETLIST
  assign stage_valid_o = '0;
`else
  assign stage_valid_o = {
    2'b00,
    dut.decision_valid,
    dut.outcome_valid,
    dut.round_valid,
    dut.cand_valid,
    dut.hashed_valid,
    dut.adm_valid
  };
`endif

  // Filter backdoor
  // A call from C++ posts one word, and the bank selected by the generate
  // loop below stores it on the posting event. The simulation model array of
  // each bank is written directly, so this works without the update engine.
  int unsigned load_bank;
  int unsigned load_word;
  logic [63:0] load_data;
  int unsigned load_count = 0;

  export "DPI-C" function tb_filter_load;
  function automatic void tb_filter_load(input int unsigned bank, input int unsigned word,
                                         input longint unsigned data);
    load_bank = bank;
    load_word = word;
    load_data = data;
    load_count = load_count + 1;
  endfunction

`ifdef SWL_NETLIST
  // The netlist keeps the banks in macros, whose models take the word
  always @(load_count) swl_gls_pkg::post(load_bank, load_word, load_data);
`else
  for (genvar j = 0; j < NB; j++) begin : gen_load
    always @(load_count) begin
      if (load_bank == j) begin
        dut.u_bloom.gen_bank[j].u_ram.gen_model.mem_q[load_word] = load_data;
      end
    end
  end
`endif

  /* verilator coverage_on */
endmodule
