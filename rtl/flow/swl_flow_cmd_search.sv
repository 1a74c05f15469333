// Breadth-first cuckoo search of the head INSERT and the writes of its moves.
// Nodes are passed in search order: the four level-1 occupants first, then
// the children of each processed node as one group from the search RAM, and
// results are processed in the order they return, which is the same order.
// When a node has a free candidate, the chain is written from the free end
// back to the new key, reading the ancestors' occupants from the parent RAM.
module swl_flow_cmd_search
  import swl_flow_pkg::*;
  import swl_flow_cmd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input occupant_t new_i,
    input slot_loc_t [Ways-1:0] start_slot_i,
    input node_key_t [Ways-1:0] start_node_i,
    output logic busy_o,

    output logic pass_valid_o,
    input logic pass_ready_i,
    output pipe_slot_t pass_o,

    input logic result_valid_i,
    input pass_result_t result_i,

    output logic write_valid_o,
    input logic write_ready_i,
    output cmd_write_t write_o,

    output logic done_o,
    output logic found_o,
    output moves_t moves_o,
    output slot_loc_t placed_o
);

  `include "swl_assert.svh"

  typedef enum logic [1:0] {
    SearchIdle  = 2'd0,
    SearchRun   = 2'd1,
    SearchChain = 2'd2
  } search_state_e;

  search_state_e state_q, state_d;
  logic epoch_q;
  occupant_t new_q;
  slot_loc_t [Ways-1:0] start_slot_q;
  node_key_t [Ways-1:0] start_node_q;
  logic [Ways-1:0] level_one_q, level_one_d;
  logic [NodeCountW-1:0] outstanding_q, outstanding_d;
  logic [ParentIdW-1:0] parent_count_q;

  // Group issue
  logic [GroupAddrW-1:0] group_write_ptr_q;
  logic [GroupAddrW-1:0] group_read_ptr_q;
  logic [GroupAddrW:0] group_count_q;
  logic group_read_pending_q;
  logic group_valid_q;
  node_group_t group_q;
  logic next_valid_q;
  node_group_t next_q;
  logic group_last;
  node_group_t group_rdata;
  logic [Children-1:0] group_left_q;
  logic group_read;
  logic group_write;
  node_group_t group_wdata;

  // Node selection for the next pass
  logic issue_level_one;
  logic issue_group;
  way_t level_one_way;
  logic [$clog2(Children)-1:0] child;
  node_key_t issue_node;
  node_meta_t issue_meta;
  logic meta_ready;
  logic issue;

  // Result processing
  logic meta_valid;
  node_meta_t meta;
  logic current;
  logic [Ways-1:0] on_chain;
  logic [Ways-1:0] free;
  logic [Ways-1:0] occupied;
  logic found;
  way_t free_way;
  logic [$clog2(Children+1)-1:0] child_count;
  occupant_t own_occupant;

  // Chain of moves
  moves_t chain_level_q;
  moves_t step_q;
  slot_loc_t free_slot_q;
  slot_loc_t own_slot_q;
  occupant_t own_occupant_q;
  slot_loc_t [Ancestors-1:0] chain_slot_q;
  logic [Ancestors-1:0][ParentIdW-1:0] chain_id_q;
  logic parent_write;
  logic parent_read;
  logic [ParentIdW-1:0] parent_raddr;
  occupant_t parent_rdata;
  occupant_t mover;
  slot_loc_t destination;
  slot_loc_t source;

  function automatic slot_loc_t chain_slot(moves_t level, moves_t depth,
                                           slot_loc_t [Ancestors-1:0] ancestor, slot_loc_t own);
    slot_loc_t slot;
    slot = own;
    for (int a = 0; a < Ancestors; a++) begin
      if (level != depth && level == moves_t'(a + 1)) begin
        slot = ancestor[a];
      end
    end
    return slot;
  endfunction

  // Level 1 issue order
  always_comb begin
    level_one_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (level_one_q[w]) begin
        level_one_way = way_t'(w);
      end
    end
  end

  always_comb begin
    child = '0;
    for (int c = Children - 1; c >= 0; c--) begin
      if (group_left_q[c]) begin
        child = c[$clog2(Children)-1:0];
      end
    end
  end

  assign issue_level_one = (state_q == SearchRun) && (level_one_q != '0);
  assign issue_group = (state_q == SearchRun) && (level_one_q == '0) && group_valid_q;

  always_comb begin
    issue_meta = '0;
    issue_meta.epoch = epoch_q;
    if (issue_level_one) begin
      issue_node = start_node_q[level_one_way];
      issue_meta.level = moves_t'(1);
      issue_meta.own = start_slot_q[level_one_way];
    end else begin
      issue_node = group_q.node[0];
      issue_meta.own = group_q.slot[0];
      for (int c = 1; c < Children; c++) begin
        if (child == c[$clog2(Children)-1:0]) begin
          issue_node = group_q.node[c];
          issue_meta.own = group_q.slot[c];
        end
      end
      issue_meta.level = group_q.level;
      issue_meta.ancestor = group_q.ancestor;
      issue_meta.ancestor_id = group_q.ancestor_id;
    end
  end

  assign pass_valid_o = (issue_level_one || issue_group) && meta_ready;
  assign issue = pass_valid_o && pass_ready_i;

  always_comb begin
    cmd_tag_t tag;
    tag = '0;
    tag.kind = TagSearch;
    tag.epoch = epoch_q;
    pass_o = '0;
    pass_o.kind = SlotPassKey;
    pass_o.tenant = issue_node.tenant;
    pass_o.key = issue_node.key;
    pass_o.pass_tag = pass_tag_t'(tag);
    pass_o.age_op = AgeMark;
  end

  // Node records of passes in flight, popped by every search result
  swl_fifo #(
      .Depth(MetaDepth),
      .Width($bits(node_meta_t))
  ) u_meta (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(issue),
      .in_ready_o(meta_ready),
      .in_data_i(issue_meta),
      .out_valid_o(meta_valid),
      .out_ready_i(result_valid_i),
      .out_data_o(meta),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Candidates of the node that returned
  assign current = result_valid_i && (state_q == SearchRun) && (meta.epoch == epoch_q);

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      slot_loc_t candidate;
      candidate.way = way_t'(w);
      candidate.index = result_i.index[w];
      on_chain[w] = (candidate == meta.own);
      for (int a = 0; a < Ancestors; a++) begin
        if (moves_t'(a + 1) < meta.level && candidate == meta.ancestor[a]) begin
          on_chain[w] = 1'b1;
        end
      end
      free[w] = !on_chain[w] && !result_i.entry[w].valid;
      occupied[w] = !on_chain[w] && result_i.entry[w].valid;
    end
  end

  always_comb begin
    free_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (free[w]) begin
        free_way = way_t'(w);
      end
    end
  end

  assign found = current && (free != '0);
  assign own_occupant = '{
          tenant: result_i.entry[meta.own.way].tenant,
          key: result_i.entry[meta.own.way].key,
          action: result_i.entry[meta.own.way].action
      };

  // Children, packed in way order
  always_comb begin
    int unsigned n;
    group_wdata = '0;
    group_wdata.level = meta.level + moves_t'(1);
    group_wdata.ancestor = meta.ancestor;
    group_wdata.ancestor_id = meta.ancestor_id;
    for (int a = 0; a < Ancestors; a++) begin
      if (meta.level == moves_t'(a + 1)) begin
        group_wdata.ancestor[a] = meta.own;
        group_wdata.ancestor_id[a] = parent_count_q;
      end
    end
    n = 0;
    for (int w = 0; w < Ways; w++) begin
      if (occupied[w] && n < Children) begin
        group_wdata.valid[n] = 1'b1;
        group_wdata.slot[n]  = '{way: way_t'(w), index: result_i.index[w]};
        group_wdata.node[n]  = '{tenant: result_i.entry[w].tenant, key: result_i.entry[w].key};
        n++;
      end
    end
    child_count = n[$clog2(Children+1)-1:0];
  end

  assign group_write  = current && !found && (meta.level < moves_t'(MaxMoves)) && (occupied != '0);
  assign parent_write = group_write;

  // The search runs dry when its last node returns without children. A group
  // write always adds at least one node, so this needs no count of them. The
  // count itself takes one of its neighbours, each formed from the flops, so
  // that no adder follows the child count.
  logic last_node;
  logic [Children:0][NodeCountW-1:0] outstanding_next;
  logic [NodeCountW-1:0] outstanding_result;

  assign last_node = (outstanding_q == NodeCountW'(1)) && !group_write;

  always_comb begin
    for (int c = 0; c <= Children; c++) begin
      outstanding_next[c] = outstanding_q + NodeCountW'(c) - NodeCountW'(1);
    end
    outstanding_result = outstanding_next[0];
    for (int c = 1; c <= Children; c++) begin
      if (group_write && child_count == ($clog2(Children + 1))'(c)) begin
        outstanding_result = outstanding_next[c];
      end
    end
  end

  swl_ram_1r1w #(
      .Depth(GroupEntries),
      .Width($bits(node_group_t))
  ) u_groups (
      .clk_i(clk_i),
      .we_i(group_write),
      .waddr_i(group_write_ptr_q),
      .wdata_i(group_wdata),
      .re_i(group_read),
      .raddr_i(group_read_ptr_q),
      .rdata_o(group_rdata)
  );

  // The next group is read while the current one is passed, so that groups
  // follow each other without a gap. A read lands in the current group when
  // that is free or finishing, otherwise in the next one.
  assign group_read = (state_q == SearchRun) && !next_valid_q && !group_read_pending_q
      && (group_count_q != '0);
  assign group_last = issue && issue_group && ((group_left_q & ~(Children'(1) << child)) == '0);

  // Occupants of nodes with children, for the moves
  swl_ram_1r1w #(
      .Depth(ParentEntries),
      .Width($bits(occupant_t))
  ) u_parents (
      .clk_i(clk_i),
      .we_i(parent_write),
      .waddr_i(parent_count_q),
      .wdata_i(own_occupant),
      .re_i(parent_read),
      .raddr_i(parent_raddr),
      .rdata_o(parent_rdata)
  );

  // Search state
  always_comb begin
    state_d = state_q;
    level_one_d = level_one_q;
    outstanding_d = outstanding_q;
    if (start_i) begin
      state_d = SearchRun;
      level_one_d = '1;
      outstanding_d = NodeCountW'(Ways);
    end
    if (issue && issue_level_one) begin
      level_one_d[level_one_way] = 1'b0;
    end
    if (current) begin
      outstanding_d = outstanding_result;
      if (found) begin
        state_d = SearchChain;
      end else if (last_node) begin
        state_d = SearchIdle;
      end
    end
    if (state_q == SearchChain && write_valid_o && write_ready_i && step_q == '0) begin
      state_d = SearchIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SearchIdle;
      epoch_q <= 1'b0;
      level_one_q <= '0;
      outstanding_q <= '0;
      parent_count_q <= '0;
      group_write_ptr_q <= '0;
      group_read_ptr_q <= '0;
      group_count_q <= '0;
      group_read_pending_q <= 1'b0;
      group_valid_q <= 1'b0;
      group_left_q <= '0;
      next_valid_q <= 1'b0;
    end else begin
      state_q <= state_d;
      level_one_q <= level_one_d;
      outstanding_q <= outstanding_d;

      // A new search starts empty under a new epoch, so results of the passes
      // the last search left in the pipeline are dropped
      if (start_i) begin
        epoch_q <= !epoch_q;
        parent_count_q <= '0;
        group_write_ptr_q <= '0;
        group_read_ptr_q <= '0;
        group_count_q <= '0;
        group_read_pending_q <= 1'b0;
        group_valid_q <= 1'b0;
        group_left_q <= '0;
        next_valid_q <= 1'b0;
      end else begin
        if (group_write) begin
          parent_count_q <= parent_count_q + ParentIdW'(1);
          group_write_ptr_q <= group_write_ptr_q + GroupAddrW'(1);
        end
        if (group_read) begin
          group_read_ptr_q <= group_read_ptr_q + GroupAddrW'(1);
        end
        group_count_q <= group_count_q + (GroupAddrW + 1)'(group_write)
            - (GroupAddrW + 1)'(group_read);
        group_read_pending_q <= group_read;
        if (group_read_pending_q && (!group_valid_q || group_last)) begin
          group_valid_q <= 1'b1;
          group_left_q  <= group_rdata.valid;
        end else if (group_read_pending_q) begin
          next_valid_q <= 1'b1;
          if (issue && issue_group) begin
            group_left_q <= group_left_q & ~(Children'(1) << child);
          end
        end else if (group_last) begin
          group_valid_q <= next_valid_q;
          group_left_q  <= next_valid_q ? next_q.valid : '0;
          next_valid_q  <= 1'b0;
        end else if (issue && issue_group) begin
          group_left_q <= group_left_q & ~(Children'(1) << child);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      new_q <= new_i;
      start_slot_q <= start_slot_i;
      start_node_q <= start_node_i;
    end
    if (group_read_pending_q && (!group_valid_q || group_last)) begin
      group_q <= group_rdata;
    end else if (group_read_pending_q) begin
      next_q <= group_rdata;
    end else if (group_last) begin
      group_q <= next_q;
    end
  end

  // Moves from the free end. Step L writes the found node's occupant into the
  // free slot, step j (L > j > 0) the occupant of chain node j into the slot
  // of node j + 1, and step 0 the new key into the level-1 slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (found) begin
      step_q <= meta.level;
    end else if (state_q == SearchChain && write_valid_o && write_ready_i && step_q != '0) begin
      step_q <= step_q - moves_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (found) begin
      chain_level_q <= meta.level;
      free_slot_q <= '{way: free_way, index: result_i.index[free_way]};
      own_slot_q <= meta.own;
      own_occupant_q <= own_occupant;
      chain_slot_q <= meta.ancestor;
      chain_id_q <= meta.ancestor_id;
    end
  end

  // The occupant of the ancestor one step up is read a cycle ahead of its write
  always_comb begin
    parent_read  = 1'b0;
    parent_raddr = '0;
    if (found && meta.level > moves_t'(1)) begin
      parent_read = 1'b1;
      for (int a = 0; a < Ancestors; a++) begin
        if (meta.level == moves_t'(a + 2)) begin
          parent_raddr = meta.ancestor_id[a];
        end
      end
    end else if (state_q == SearchChain && write_valid_o && write_ready_i
                 && step_q > moves_t'(1)) begin
      parent_read = 1'b1;
      for (int a = 0; a < Ancestors; a++) begin
        if (step_q == moves_t'(a + 2)) begin
          parent_raddr = chain_id_q[a];
        end
      end
    end
  end

  always_comb begin
    if (step_q == chain_level_q) begin
      mover = own_occupant_q;
      destination = free_slot_q;
      source = own_slot_q;
    end else if (step_q != '0) begin
      mover = parent_rdata;
      destination = chain_slot(step_q + moves_t'(1), chain_level_q, chain_slot_q, own_slot_q);
      source = chain_slot(step_q, chain_level_q, chain_slot_q, own_slot_q);
    end else begin
      mover = new_q;
      destination = chain_slot(moves_t'(1), chain_level_q, chain_slot_q, own_slot_q);
      source = destination;
    end
  end

  assign write_valid_o = (state_q == SearchChain);

  always_comb begin
    write_o = '0;
    write_o.move = (step_q != '0);
    write_o.slot.kind = SlotWrite;
    write_o.slot.tenant = mover.tenant;
    write_o.slot.key = mover.key;
    write_o.slot.action = mover.action;
    write_o.slot.way = destination.way;
    write_o.slot.index = destination.index;
    write_o.slot.write_valid = 1'b1;
    write_o.slot.age_op = (step_q != '0) ? AgeCopy : AgeFresh;
    write_o.slot.src_way = source.way;
    write_o.slot.src_index = source.index;
  end

  // Outcome, registered a cycle after the search ends to keep the result
  // compare out of the commit path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= current && (found || last_node);
    end
  end

  always_ff @(posedge clk_i) begin
    if (current) begin
      found_o  <= found;
      moves_o  <= meta.level;
      placed_o <= chain_slot(moves_t'(1), meta.level, meta.ancestor, meta.own);
    end
  end

  assign busy_o = (state_q != SearchIdle) || done_o;

  // Count of the assertions below
  logic [NodeCountW-1:0] outstanding_sum;

  assign outstanding_sum = outstanding_q - NodeCountW'(1) + (group_write ? NodeCountW'(child_count) : '0);

  // Fields the search does not use
  logic unused_fields;

  assign unused_fields = ^{result_i.pass_tag, result_i.kind, result_i.tenant, result_i.key,
                           result_i.match, group_q.valid};

  `SWL_ASSERT(StartWhenIdle, start_i |-> state_q == SearchIdle)
  `SWL_ASSERT(MetaWithResult, result_valid_i |-> meta_valid)
  `SWL_ASSERT(NextBehindCurrent, next_valid_q |-> group_valid_q)
  `SWL_ASSERT(GroupRoom, group_write |-> group_count_q < (GroupAddrW + 1)'(GroupEntries))
  `SWL_ASSERT(ParentRoom, parent_write |-> parent_count_q != '1)
  `SWL_ASSERT(ResultOutstanding, current |-> outstanding_q != '0)
  `SWL_ASSERT(GroupHasChildren, group_write |-> child_count != '0)
  `SWL_ASSERT(LastNodeEmpties, current |-> (last_node == (outstanding_d == '0)))
  `SWL_ASSERT(OutstandingCount, current |-> outstanding_d == outstanding_sum)
  `SWL_ASSERT(ChainWriteTaken, write_valid_o |-> write_ready_i)
  `SWL_ASSERT(OwnSlotHoldsNode, current |-> result_i.entry[meta.own.way].valid)

endmodule
