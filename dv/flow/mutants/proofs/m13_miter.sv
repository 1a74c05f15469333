// The cuckoo search against its copy with the m13 mutant, from a common reset
module m13_miter
  import swl_flow_pkg::*;
  import swl_flow_cmd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input occupant_t new_i,
    input slot_loc_t [Ways-1:0] start_slot_i,
    input node_key_t [Ways-1:0] start_node_i,
    input logic pass_ready_i,
    input logic result_valid_i,
    input pass_result_t result_i,
    input logic write_ready_i,
    input node_group_t group_rdata_i,
    input occupant_t parent_rdata_i,
    input logic meta_in_ready_i,
    input logic meta_out_valid_i,
    input node_meta_t meta_out_data_i,
    input logic [$clog2(MetaDepth+1)-1:0] meta_count_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle, where the flops without reset start alike
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
      assume (u_gold.new_q == u_gate.new_q);
      assume (u_gold.start_slot_q == u_gate.start_slot_q);
      assume (u_gold.start_node_q == u_gate.start_node_q);
      assume (u_gold.group_q == u_gate.group_q);
      assume (u_gold.next_q == u_gate.next_q);
      assume (u_gold.chain_level_q == u_gate.chain_level_q);
      assume (u_gold.free_slot_q == u_gate.free_slot_q);
      assume (u_gold.own_slot_q == u_gate.own_slot_q);
      assume (u_gold.own_occupant_q == u_gate.own_occupant_q);
      assume (u_gold.chain_slot_q == u_gate.chain_slot_q);
      assume (u_gold.chain_id_q == u_gate.chain_id_q);
      assume (u_gold.found_o == u_gate.found_o);
      assume (u_gold.moves_o == u_gate.moves_o);
      assume (u_gold.placed_o == u_gate.placed_o);
    end
  end

  logic [1:0] busy;
  logic [1:0] pass_valid;
  pipe_slot_t [1:0] pass;
  logic [1:0] write_valid;
  cmd_write_t [1:0] write;
  logic [1:0] done;
  logic [1:0] found;
  moves_t [1:0] moves;
  slot_loc_t [1:0] placed;

  swl_flow_cmd_search_gold u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .new_i(new_i),
      .start_slot_i(start_slot_i),
      .start_node_i(start_node_i),
      .pass_ready_i(pass_ready_i),
      .result_valid_i(result_valid_i),
      .result_i(result_i),
      .write_ready_i(write_ready_i),
      .busy_o(busy[0]),
      .pass_valid_o(pass_valid[0]),
      .pass_o(pass[0]),
      .write_valid_o(write_valid[0]),
      .write_o(write[0]),
      .done_o(done[0]),
      .found_o(found[0]),
      .moves_o(moves[0]),
      .placed_o(placed[0])
  );

  swl_flow_cmd_search_gate u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_i),
      .new_i(new_i),
      .start_slot_i(start_slot_i),
      .start_node_i(start_node_i),
      .pass_ready_i(pass_ready_i),
      .result_valid_i(result_valid_i),
      .result_i(result_i),
      .write_ready_i(write_ready_i),
      .busy_o(busy[1]),
      .pass_valid_o(pass_valid[1]),
      .pass_o(pass[1]),
      .write_valid_o(write_valid[1]),
      .write_o(write[1]),
      .done_o(done[1]),
      .found_o(found[1]),
      .moves_o(moves[1]),
      .placed_o(placed[1])
  );

  // Same outputs, RAM inputs and FIFO inputs in every cycle
  always_comb begin
    assert (u_gold.u_meta.in_valid_i == u_gate.u_meta.in_valid_i);
    assert (u_gold.u_meta.out_ready_i == u_gate.u_meta.out_ready_i);
    if (u_gold.u_meta.in_valid_i) begin
      assert (u_gold.u_meta.in_data_i == u_gate.u_meta.in_data_i);
    end
    assert (busy[0] == busy[1]);
    assert (pass_valid[0] == pass_valid[1]);
    assert (pass[0] == pass[1]);
    assert (write_valid[0] == write_valid[1]);
    assert (write[0] == write[1]);
    assert (done[0] == done[1]);
    assert (found[0] == found[1]);
    assert (moves[0] == moves[1]);
    assert (placed[0] == placed[1]);
    assert (u_gold.u_groups.we_i == u_gate.u_groups.we_i);
    assert (u_gold.u_groups.re_i == u_gate.u_groups.re_i);
    if (u_gold.u_groups.we_i) begin
      assert (u_gold.u_groups.waddr_i == u_gate.u_groups.waddr_i);
      assert (u_gold.u_groups.wdata_i == u_gate.u_groups.wdata_i);
    end
    if (u_gold.u_groups.re_i) begin
      assert (u_gold.u_groups.raddr_i == u_gate.u_groups.raddr_i);
    end
    assert (u_gold.u_parents.we_i == u_gate.u_parents.we_i);
    assert (u_gold.u_parents.re_i == u_gate.u_parents.re_i);
    if (u_gold.u_parents.we_i) begin
      assert (u_gold.u_parents.waddr_i == u_gate.u_parents.waddr_i);
      assert (u_gold.u_parents.wdata_i == u_gate.u_parents.wdata_i);
    end
    if (u_gold.u_parents.re_i) begin
      assert (u_gold.u_parents.raddr_i == u_gate.u_parents.raddr_i);
    end
  end

  // The same state, but for the group count before the first search
  always_comb begin
    assert (u_gold.state_q == u_gate.state_q);
    assert (u_gold.epoch_q == u_gate.epoch_q);
    assert (u_gold.level_one_q == u_gate.level_one_q);
    assert (u_gold.outstanding_q == u_gate.outstanding_q);
    assert (u_gold.parent_count_q == u_gate.parent_count_q);
    assert (u_gold.group_write_ptr_q == u_gate.group_write_ptr_q);
    assert (u_gold.group_read_ptr_q == u_gate.group_read_ptr_q);
    assert (u_gold.group_read_pending_q == u_gate.group_read_pending_q);
    assert (u_gold.group_valid_q == u_gate.group_valid_q);
    assert (u_gold.group_left_q == u_gate.group_left_q);
    assert (u_gold.next_valid_q == u_gate.next_valid_q);
    assert (u_gold.step_q == u_gate.step_q);
    assert (u_gold.new_q == u_gate.new_q);
    assert (u_gold.start_slot_q == u_gate.start_slot_q);
    assert (u_gold.start_node_q == u_gate.start_node_q);
    assert (u_gold.group_q == u_gate.group_q);
    assert (u_gold.next_q == u_gate.next_q);
    assert (u_gold.chain_level_q == u_gate.chain_level_q);
    assert (u_gold.free_slot_q == u_gate.free_slot_q);
    assert (u_gold.own_slot_q == u_gate.own_slot_q);
    assert (u_gold.own_occupant_q == u_gate.own_occupant_q);
    assert (u_gold.chain_slot_q == u_gate.chain_slot_q);
    assert (u_gold.chain_id_q == u_gate.chain_id_q);
    assert (u_gold.found_o == u_gate.found_o);
    assert (u_gold.moves_o == u_gate.moves_o);
    assert (u_gold.placed_o == u_gate.placed_o);
    assert ((u_gold.group_count_q == u_gate.group_count_q) ||
            (u_gold.state_q == 2'd0 && u_gold.group_count_q == '0 && u_gate.group_count_q == '1));
  end

endmodule
