// Netlist from unknown state: every control output known after reset
module tb_swl_reset_x;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // Control outputs, in the order of the report line
  localparam int NumControls = 12;
  localparam string ControlNames[NumControls] = '{
      "s_lookup_tready", "m_result_tvalid", "credit_ready", "s_update_tready", "m_update_tvalid",
      "m_axi_arvalid", "m_axi_rready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready",
      "pready", "irq"
  };
  logic [NumControls-1:0] controls;

  logic s_lookup_tready, m_result_tvalid, credit_ready, s_update_tready, m_update_tvalid;
  logic arvalid, rready, awvalid, wvalid, bready, pready, irq;

  assign controls = {
    irq, pready, bready, wvalid, awvalid, rready, arvalid,
    m_update_tvalid, s_update_tready, credit_ready, m_result_tvalid, s_lookup_tready
  };

  // Every input idle and known
  swl_tb_top #(
      .Build(2)
  ) u_top (
      .clk_i(clk),
      .rst_ni(rst_ni),
      .s_lookup_tvalid_i(1'b0),
      .s_lookup_tready_o(s_lookup_tready),
      .s_lookup_tdata_i('0),
      .ingress_space_o(),
      .m_result_tvalid_o(m_result_tvalid),
      .m_result_tready_i(1'b1),
      .m_result_tdata_o(),
      .credit_valid_i(1'b0),
      .credit_ready_o(credit_ready),
      .credit_tenant_i('0),
      .credit_count_i('0),
      .s_update_tvalid_i(1'b0),
      .s_update_tready_o(s_update_tready),
      .s_update_tdata_i('0),
      .m_update_tvalid_o(m_update_tvalid),
      .m_update_tready_i(1'b1),
      .m_update_tdata_o(),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(1'b0),
      .m_axi_arid_o(),
      .m_axi_araddr_o(),
      .m_axi_arlen_o(),
      .m_axi_arsize_o(),
      .m_axi_arburst_o(),
      .m_axi_arcache_o(),
      .m_axi_arprot_o(),
      .m_axi_rvalid_i(1'b0),
      .m_axi_rready_o(rready),
      .m_axi_rid_i('0),
      .m_axi_rdata_i('0),
      .m_axi_rresp_i('0),
      .m_axi_rlast_i(1'b0),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(1'b0),
      .m_axi_awid_o(),
      .m_axi_awaddr_o(),
      .m_axi_awlen_o(),
      .m_axi_awsize_o(),
      .m_axi_awburst_o(),
      .m_axi_awcache_o(),
      .m_axi_awprot_o(),
      .m_axi_wvalid_o(wvalid),
      .m_axi_wready_i(1'b0),
      .m_axi_wdata_o(),
      .m_axi_wstrb_o(),
      .m_axi_wlast_o(),
      .m_axi_bvalid_i(1'b0),
      .m_axi_bready_o(bready),
      .m_axi_bid_i('0),
      .m_axi_bresp_i('0),
      .psel_i(1'b0),
      .penable_i(1'b0),
      .pwrite_i(1'b0),
      .paddr_i('0),
      .pwdata_i('0),
      .pstrb_i('0),
      .pprot_i('0),
      .prdata_o(),
      .pready_o(pready),
      .pslverr_o(),
      .irq_o(irq)
  );

  int unknown_count = 0;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;

    // Sampled mid-cycle, away from the clock edge
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      for (int i = 0; i < NumControls; i++) begin
        if ($isunknown(controls[i])) begin
          unknown_count++;
          $error("%s is %b in cycle %0d after reset", ControlNames[i], controls[i], cycle);
        end
      end
    end

    $display("reset_x: %0d controls over %0d cycles after reset, %0d unknown", NumControls,
             CheckCycles, unknown_count);
    $finish;
  end

endmodule
