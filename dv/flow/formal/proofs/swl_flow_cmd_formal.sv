// Proof harness of swl_flow_cmd. Passes come back in order a fixed number of
// cycles after admission takes them, with the candidates of their key and
// free table contents, and the search RAMs read free data. Keys are cut to
// KeyBits bits, tags to TagBits and actions to one bit, since the engine
// only compares and moves them.
module swl_flow_cmd_formal
  import swl_flow_pkg::*;
  import swl_flow_formal_pkg::*;
#(
    parameter int unsigned Tenants = 2,
    parameter int unsigned KeyBits = 3,
    parameter int unsigned TagBits = 3,
    parameter int unsigned Latency = 1,
    localparam flow_cfg_t Cfg = '{num_tenants: Tenants, way_depth: 1024, result_entries: 32},
    localparam int unsigned T = Tenants,
    localparam int unsigned EventDepth = 4,
    localparam int unsigned EventCountW = $clog2(EventDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic s_cmd_tvalid_i,
    input flow_cmd_t s_cmd_tdata_i,
    input logic m_rsp_tready_i,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input logic matrix_write_i,
    input logic slot_ready_i,
    input flow_entry_t [Ways-1:0] entry_i,
    input logic [Ways-1:0] match_i,
    input logic removal_valid_i,
    input removal_t removal_i,
    input logic event_pop_i,
    input logic [EventCountW-1:0] event_fill_i,
    input logic track_pick_i
);

  logic started_q = 1'b0;
  flow_cmd_t cmd;
  flow_entry_t [Ways-1:0] entry;
  logic cmd_tready;
  logic rsp_tvalid;
  flow_rsp_t rsp_tdata;
  logic slot_valid;
  pipe_slot_t slot;
  logic pass_valid;
  pass_result_t pass;
  logic removal_ready;
  logic event_valid;
  flow_event_t event_data;
  logic event_space;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  always_comb begin
    cmd = s_cmd_tdata_i;
    cmd.key = s_cmd_tdata_i.key & ~(key_t'('1) << KeyBits);
    cmd.tag = s_cmd_tdata_i.tag & ~(tag_t'('1) << TagBits);
    cmd.action = s_cmd_tdata_i.action & action_t'(1);
    entry = entry_i;
    for (int unsigned w = 0; w < Ways; w++) begin
      entry[w].key = entry_i[w].key & ~(key_t'('1) << KeyBits);
      entry[w].action = entry_i[w].action & action_t'(1);
    end
  end

  // Pipeline: each pass taken by admission returns Latency cycles later
  logic [Latency-1:0] pipe_valid_q;
  pipe_slot_t [Latency-1:0] pipe_q;
  logic slot_pass;

  assign slot_pass = slot_valid && slot_ready_i && (slot.kind != SlotWrite);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= Latency'({pipe_valid_q, slot_pass});
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_q <= (Latency * $bits(pipe_slot_t))'({pipe_q, slot});
  end

  always_comb begin
    pipe_slot_t done;
    done = pipe_q[Latency-1];
    pass_valid = pipe_valid_q[Latency-1];
    pass = '0;
    pass.pass_tag = done.pass_tag;
    pass.kind = done.kind;
    pass.tenant = done.tenant;
    pass.key = done.key;
    pass.entry = entry;
    pass.match = match_i;
    for (int unsigned w = 0; w < Ways; w++) begin
      pass.index[w] = (done.kind == SlotPassLoc) ? done.index : candidate(done.key, way_t'(w));
    end
  end

  // Event FIFO of the age unit, filled only by the engine. It leaves reset
  // with a free fill, so that a full FIFO is reached within the proof depth.
  logic [EventCountW-1:0] events_q;

  assign event_space = (events_q != EventDepth);

  always_comb begin
    assume (event_fill_i <= EventDepth);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= event_fill_i;
    end else begin
      events_q <= events_q + (event_valid ? 1 : 0) - ((event_pop_i && events_q != '0) ? 1 : 0);
    end
  end

  // Removals: held until taken, with a write_seq no later than the writes
  // admission has taken and no earlier than the last removal's, at the
  // candidate indices of the proof
  write_seq_t taken_q;
  write_seq_t removal_seq_q;
  logic removal_wait_q;
  removal_t removal_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      removal_seq_q <= '0;
      removal_wait_q <= 1'b0;
    end else begin
      if (slot_valid && slot_ready_i && slot.kind == SlotWrite) begin
        taken_q <= taken_q + write_seq_t'(1);
      end
      if (removal_valid_i && removal_ready) begin
        removal_seq_q <= removal_i.write_seq;
      end
      removal_wait_q <= removal_valid_i && !removal_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    removal_held_q <= removal_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (!removal_valid_i || (removal_i.write_seq <= taken_q));
      assume (!removal_valid_i || (removal_i.write_seq >= removal_seq_q));
      assume (!removal_wait_q || (removal_valid_i && removal_i == removal_held_q));
    end
    assume ((removal_i.index >> 2) == '0);
  end

  swl_flow_cmd #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .s_cmd_tvalid_i(s_cmd_tvalid_i),
      .s_cmd_tready_o(cmd_tready),
      .s_cmd_tdata_i(cmd),
      .m_rsp_tvalid_o(rsp_tvalid),
      .m_rsp_tready_i(m_rsp_tready_i),
      .m_rsp_tdata_o(rsp_tdata),
      .tenant_cfg_i(tenant_cfg_i),
      .matrix_write_i(matrix_write_i),
      .slot_valid_o(slot_valid),
      .slot_ready_i(slot_ready_i),
      .slot_o(slot),
      .pass_valid_i(pass_valid),
      .pass_i(pass),
      .removal_valid_i(removal_valid_i),
      .removal_ready_o(removal_ready),
      .removal_i(removal_i),
      .event_valid_o(event_valid),
      .event_o(event_data),
      .event_space_i(event_space),
      .entries_o(),
      .table_empty_o(),
      .idle_o(),
      .insert_o(),
      .insert_fail_o(),
      .delete_o(),
      .aged_o(),
      .stat_tenant_o(),
      .move_o(),
      .pass_o(),
      .depth_valid_o(),
      .depth_o()
  );

endmodule

// The tracked command is picked by the harness input
bind swl_flow_cmd swl_flow_cmd_props u_props (
    .track_pick_i(swl_flow_cmd_formal.track_pick_i),
    .*
);

// Search RAM macro with free read data
module fakeregfile_128x64 (
    input logic wclk,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    input logic rclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out
);
endmodule
