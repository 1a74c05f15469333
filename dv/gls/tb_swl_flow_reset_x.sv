// Flow table netlist from unknown state: every control output known after reset
module tb_swl_flow_reset_x;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // Control outputs, in the order of the report line
  localparam int NumControls = 8;
  localparam string ControlNames[NumControls] = '{
      "s_lookup_tready",
      "m_result_tvalid",
      "credit_ready",
      "s_cmd_tready",
      "m_rsp_tvalid",
      "m_event_tvalid",
      "pready",
      "irq"
  };
  logic [NumControls-1:0] controls;

  logic s_lookup_tready, m_result_tvalid, credit_ready, s_cmd_tready, m_rsp_tvalid;
  logic m_event_tvalid, pready, irq;

  assign controls = {
    irq,
    pready,
    m_event_tvalid,
    m_rsp_tvalid,
    s_cmd_tready,
    credit_ready,
    m_result_tvalid,
    s_lookup_tready
  };

  // Every input idle and known
  swl_flow_tb_top #(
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
      .s_cmd_tvalid_i(1'b0),
      .s_cmd_tready_o(s_cmd_tready),
      .s_cmd_tdata_i('0),
      .m_rsp_tvalid_o(m_rsp_tvalid),
      .m_rsp_tready_i(1'b1),
      .m_rsp_tdata_o(),
      .m_event_tvalid_o(m_event_tvalid),
      .m_event_tready_i(1'b1),
      .m_event_tdata_o(),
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
