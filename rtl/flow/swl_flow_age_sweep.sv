// Aging sweeper. Every interval we read one age entry, in way and slot order,
// age it or clear its hit mark, and write it back unless a request of the
// write stage touched the slot after our read. An entry at its tenant's age
// limit becomes a removal request. The sweep parity flips after the last slot.
module swl_flow_age_sweep
  import swl_flow_pkg::*;
#(
    parameter  flow_build_e Build = FlowLarge,
    parameter  flow_cfg_t   Cfg   = flow_cfg(Build),
    localparam int unsigned T     = Cfg.num_tenants,
    localparam int unsigned D     = Cfg.way_depth,
    localparam int unsigned IdxW  = $clog2(D)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic enable_i,
    input interval_t interval_i,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,

    // Read port, after the reads of copies
    input logic [Ways-1:0] read_busy_i,
    output logic read_valid_o,
    output way_t read_way_o,
    output logic [IdxW-1:0] read_index_o,
    input age_entry_t [Ways-1:0] read_data_i,

    // Writes of the cycle before the previous one and of the previous cycle,
    // for bypass
    input logic [Ways-1:0] older_we_i,
    input logic [Ways-1:0][IdxW-1:0] older_index_i,
    input age_entry_t [Ways-1:0] older_data_i,
    input logic [Ways-1:0] prev_we_i,
    input logic [Ways-1:0][IdxW-1:0] prev_index_i,
    input age_entry_t [Ways-1:0] prev_data_i,

    // Request in the write stage: a mark or a write age operation
    input logic stage_valid_i,
    input logic stage_write_i,
    input way_t stage_way_i,
    input logic [IdxW-1:0] stage_index_i,
    input write_seq_t write_count_i,

    // Mark buffer
    input logic marked_i,
    input tenant_t marked_tenant_i,
    output logic drop_mark_o,
    input logic buffer_full_i,

    // Visit write, below the write age operations on the port
    output logic write_valid_o,
    output way_t write_way_o,
    output logic [IdxW-1:0] write_index_o,
    output age_entry_t write_data_o,

    input logic removal_room_i,
    output logic removal_valid_o,
    output removal_t removal_o,

    // Sweep position: slots before it, and the slot itself once read, count
    // as visited in this sweep
    output way_t pos_way_o,
    output logic [IdxW-1:0] pos_index_o,
    output logic pos_read_o,
    output logic parity_o
);

  `include "swl_assert.svh"

  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam interval_t MinInterval = interval_t'(MinSweepInterval);

  typedef enum logic [1:0] {
    VisitIdle   = 2'd0,
    VisitData   = 2'd1,
    VisitDecide = 2'd2,
    VisitCommit = 2'd3
  } visit_e;

  visit_e stage_q;
  way_t pos_way_q;
  logic [IdxW-1:0] pos_index_q;
  logic parity_q;
  interval_t timer_q;
  age_entry_t entry_q;
  age_entry_t next_q;
  logic write_q;
  logic remove_q;
  write_seq_t seq_q;
  logic cancel_q;

  interval_t interval;
  logic start;
  logic touched;
  logic port_busy;
  logic hold;
  logic commit;
  logic done;
  logic last_slot;

  assign interval = (interval_i < MinInterval) ? MinInterval : interval_i;
  assign last_slot = (pos_way_q == way_t'(Ways - 1)) && (pos_index_q == IdxW'(D - 1));

  // Visit start
  assign start = (stage_q == VisitIdle) && enable_i && (timer_q == '0) && removal_room_i &&
      !read_busy_i[pos_way_q];

  assign read_valid_o = start;
  assign read_way_o = pos_way_q;
  assign read_index_o = pos_index_q;

  // Read data with the writes of the edge before
  function automatic age_entry_t bypass(
      age_entry_t data, logic [Ways-1:0] we, logic [Ways-1:0][IdxW-1:0] index,
      age_entry_t [Ways-1:0] wdata, way_t way, logic [IdxW-1:0] slot);
    return (we[way] && index[way] == slot) ? wdata[way] : data;
  endfunction

  // New entry and removal
  age_entry_t seen;
  age_entry_t current;
  age_entry_t next;
  logic bypassed;
  logic remove;

  assign bypassed = prev_we_i[pos_way_q] && (prev_index_i[pos_way_q] == pos_index_q);
  assign seen = bypassed ? prev_data_i[pos_way_q] : entry_q;

  // A mark still waiting in the buffer arrived before our read point, so we
  // take the entry as marked and drop the buffered mark when we commit
  always_comb begin
    current = seen;
    if (marked_i) begin
      current = '{valid: 1'b1, tenant: marked_tenant_i, hit: 1'b1, age: '0, parity: 1'b0};
    end
  end

  function automatic age_t aged(logic hit, logic entry_parity, age_t age, logic parity);
    if (hit) begin
      return '0;
    end
    if (entry_parity != parity && age != '1) begin
      return age + age_t'(1);
    end
    return age;
  endfunction

  function automatic logic expired(age_entry_t entry, logic parity,
                                   flow_tenant_cfg_t [T-1:0] tenant_cfg);
    age_t limit;
    limit = '0;
    if (int'(entry.tenant) < T) begin
      limit = tenant_cfg[TenantIdxW'(entry.tenant)].age_limit;
    end
    return entry.valid && !entry.hit && (limit != '0) && (aged(entry.hit, entry.parity, entry.age, parity) >= limit);
  endfunction

  always_comb begin
    next = current;
    next.age = aged(current.hit, current.parity, current.age, parity_q);
    if (current.hit || current.parity != parity_q) begin
      next.hit = 1'b0;
      next.parity = parity_q;
    end
  end

  // The bypass match arrives late from the write flops, whose index nets are
  // heavily loaded, so we decide the removal for both entries and let the
  // match select. A buffered mark counts as a hit and never removes.
  assign remove = !marked_i && (bypassed ? expired(prev_data_i[pos_way_q], parity_q, tenant_cfg_i)
                                         : expired(entry_q, parity_q, tenant_cfg_i));

  // Commit
  //
  // Any request in the write stage after our read point that names the slot
  // cancels the visit, because its state is newer than ours. A write age
  // operation to another slot of the way only delays the commit, and so does
  // a full mark buffer, because a mark that loses the port to us would find
  // no entry.
  assign touched = stage_valid_i && (stage_way_i == pos_way_q) && (stage_index_i == pos_index_q);
  assign port_busy = stage_valid_i && stage_write_i && (stage_way_i == pos_way_q);
  assign hold = !cancel_q && !touched && write_q && (port_busy || buffer_full_i);
  assign done = (stage_q == VisitCommit) && !hold;
  assign commit = done && !cancel_q && !touched;

  assign write_valid_o = commit && write_q;
  assign drop_mark_o = commit;
  assign write_way_o = pos_way_q;
  assign write_index_o = pos_index_q;
  assign write_data_o = next_q;

  assign removal_valid_o = commit && remove_q;
  assign removal_o = '{
          way: pos_way_q,
          index: index_t'(pos_index_q),
          tenant: next_q.tenant,
          write_seq: seq_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= VisitIdle;
      pos_way_q <= '0;
      pos_index_q <= '0;
      parity_q <= 1'b0;
      timer_q <= '0;
      cancel_q <= 1'b0;
    end else begin
      if (start) begin
        timer_q <= interval - interval_t'(1);
      end else if (timer_q != '0) begin
        timer_q <= timer_q - interval_t'(1);
      end

      unique case (stage_q)
        VisitIdle: begin
          if (start) begin
            stage_q <= VisitData;
          end
        end
        VisitData: begin
          stage_q  <= VisitDecide;
          cancel_q <= 1'b0;
        end
        VisitDecide: begin
          stage_q  <= VisitCommit;
          cancel_q <= touched;
        end
        VisitCommit: begin
          cancel_q <= cancel_q || touched;
          if (done) begin
            stage_q <= VisitIdle;
            pos_index_q <= pos_index_q + IdxW'(1);
            if (pos_index_q == IdxW'(D - 1)) begin
              pos_way_q <= pos_way_q + way_t'(1);
            end
            if (last_slot) begin
              parity_q <= !parity_q;
            end
          end
        end
        default: stage_q <= VisitIdle;
      endcase
    end
  end

  // Visit data, not reset. The read missed the writes of the two cycles
  // before it returned.
  age_entry_t read_older;

  assign read_older = bypass(
      read_data_i[pos_way_q], older_we_i, older_index_i, older_data_i, pos_way_q, pos_index_q
  );

  always_ff @(posedge clk_i) begin
    if (stage_q == VisitData) begin
      entry_q <= bypass(read_older, prev_we_i, prev_index_i, prev_data_i, pos_way_q, pos_index_q);
    end
    if (stage_q == VisitDecide) begin
      next_q <= next;
      write_q <= current.valid && (next != seen);
      remove_q <= remove;
      seq_q <= write_count_i;
    end
  end

  assign pos_way_o = pos_way_q;
  assign pos_index_o = pos_index_q;
  assign pos_read_o = (stage_q == VisitDecide) || (stage_q == VisitCommit);
  assign parity_o = parity_q;

  `SWL_ASSERT(RemovalHasRoom, removal_valid_o |-> removal_room_i)
  `SWL_ASSERT(ReadNotBusy, read_valid_o |-> !read_busy_i[read_way_o])
  `SWL_ASSERT_KNOWN(VisitKnown, (stage_q == VisitCommit) ? {next_q, write_q, remove_q} : '0)

endmodule
