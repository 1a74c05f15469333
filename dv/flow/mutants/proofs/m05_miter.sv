// The aging sweeper against its copy with the m05 mutant, from a common reset
module m05_miter
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowSmall,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants,
    localparam int unsigned D = Cfg.way_depth,
    localparam int unsigned IdxW = $clog2(D)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input interval_t interval_i,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input logic [Ways-1:0] read_busy_i,
    input age_entry_t [Ways-1:0] read_data_i,
    input logic [Ways-1:0] prev_we_i,
    input logic [Ways-1:0][IdxW-1:0] prev_index_i,
    input age_entry_t [Ways-1:0] prev_data_i,
    input logic [Ways-1:0] older_we_i,
    input logic [Ways-1:0][IdxW-1:0] older_index_i,
    input age_entry_t [Ways-1:0] older_data_i,
    input logic stage_valid_i,
    input logic stage_write_i,
    input way_t stage_way_i,
    input logic [IdxW-1:0] stage_index_i,
    input write_seq_t write_count_i,
    input logic marked_i,
    input tenant_t marked_tenant_i,
    input logic buffer_full_i,
    input logic removal_room_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle, where the flops without reset start alike
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (u_gold.entry_q == u_gate.entry_q);
      assume (u_gold.next_q == u_gate.next_q);
      assume (u_gold.write_q == u_gate.write_q);
      assume (u_gold.remove_q == u_gate.remove_q);
      assume (u_gold.seq_q == u_gate.seq_q);
    end
  end

  logic [1:0] read_valid;
  way_t [1:0] read_way;
  logic [1:0][IdxW-1:0] read_index;
  logic [1:0] drop_mark;
  logic [1:0] write_valid;
  way_t [1:0] write_way;
  logic [1:0][IdxW-1:0] write_index;
  age_entry_t [1:0] write_data;
  logic [1:0] removal_valid;
  removal_t [1:0] removal;
  way_t [1:0] pos_way;
  logic [1:0][IdxW-1:0] pos_index;
  logic [1:0] pos_read;
  logic [1:0] parity;

  swl_flow_age_sweep_gold #(
      .Build(Build)
  ) u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .interval_i(interval_i),
      .tenant_cfg_i(tenant_cfg_i),
      .read_busy_i(read_busy_i),
      .read_valid_o(read_valid[0]),
      .read_way_o(read_way[0]),
      .read_index_o(read_index[0]),
      .read_data_i(read_data_i),
      .prev_we_i(prev_we_i),
      .prev_index_i(prev_index_i),
      .prev_data_i(prev_data_i),
      .older_we_i(older_we_i),
      .older_index_i(older_index_i),
      .older_data_i(older_data_i),
      .stage_valid_i(stage_valid_i),
      .stage_write_i(stage_write_i),
      .stage_way_i(stage_way_i),
      .stage_index_i(stage_index_i),
      .write_count_i(write_count_i),
      .marked_i(marked_i),
      .marked_tenant_i(marked_tenant_i),
      .drop_mark_o(drop_mark[0]),
      .buffer_full_i(buffer_full_i),
      .write_valid_o(write_valid[0]),
      .write_way_o(write_way[0]),
      .write_index_o(write_index[0]),
      .write_data_o(write_data[0]),
      .removal_room_i(removal_room_i),
      .removal_valid_o(removal_valid[0]),
      .removal_o(removal[0]),
      .pos_way_o(pos_way[0]),
      .pos_index_o(pos_index[0]),
      .pos_read_o(pos_read[0]),
      .parity_o(parity[0])
  );

  swl_flow_age_sweep_gate #(
      .Build(Build)
  ) u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(enable_i),
      .interval_i(interval_i),
      .tenant_cfg_i(tenant_cfg_i),
      .read_busy_i(read_busy_i),
      .read_valid_o(read_valid[1]),
      .read_way_o(read_way[1]),
      .read_index_o(read_index[1]),
      .read_data_i(read_data_i),
      .prev_we_i(prev_we_i),
      .prev_index_i(prev_index_i),
      .prev_data_i(prev_data_i),
      .older_we_i(older_we_i),
      .older_index_i(older_index_i),
      .older_data_i(older_data_i),
      .stage_valid_i(stage_valid_i),
      .stage_write_i(stage_write_i),
      .stage_way_i(stage_way_i),
      .stage_index_i(stage_index_i),
      .write_count_i(write_count_i),
      .marked_i(marked_i),
      .marked_tenant_i(marked_tenant_i),
      .drop_mark_o(drop_mark[1]),
      .buffer_full_i(buffer_full_i),
      .write_valid_o(write_valid[1]),
      .write_way_o(write_way[1]),
      .write_index_o(write_index[1]),
      .write_data_o(write_data[1]),
      .removal_room_i(removal_room_i),
      .removal_valid_o(removal_valid[1]),
      .removal_o(removal[1]),
      .pos_way_o(pos_way[1]),
      .pos_index_o(pos_index[1]),
      .pos_read_o(pos_read[1]),
      .parity_o(parity[1])
  );

  // Same outputs in every cycle
  always_comb begin
    assert (read_valid[0] == read_valid[1]);
    assert (read_way[0] == read_way[1]);
    assert (read_index[0] == read_index[1]);
    assert (drop_mark[0] == drop_mark[1]);
    assert (write_valid[0] == write_valid[1]);
    assert (write_way[0] == write_way[1]);
    assert (write_index[0] == write_index[1]);
    assert (write_data[0] == write_data[1]);
    assert (removal_valid[0] == removal_valid[1]);
    assert (removal[0] == removal[1]);
    assert (pos_way[0] == pos_way[1]);
    assert (pos_index[0] == pos_index[1]);
    assert (pos_read[0] == pos_read[1]);
    assert (parity[0] == parity[1]);
  end

  // The same state, with the cancel flag equal where the commit reads it
  always_comb begin
    assert (u_gold.stage_q == u_gate.stage_q);
    assert (u_gold.pos_way_q == u_gate.pos_way_q);
    assert (u_gold.pos_index_q == u_gate.pos_index_q);
    assert (u_gold.parity_q == u_gate.parity_q);
    assert (u_gold.timer_q == u_gate.timer_q);
    assert (u_gold.entry_q == u_gate.entry_q);
    assert (u_gold.next_q == u_gate.next_q);
    assert (u_gold.write_q == u_gate.write_q);
    assert (u_gold.remove_q == u_gate.remove_q);
    assert (u_gold.seq_q == u_gate.seq_q);
    if (u_gold.stage_q == 2'd3) begin
      assert (u_gold.cancel_q == u_gate.cancel_q);
    end
  end

endmodule
