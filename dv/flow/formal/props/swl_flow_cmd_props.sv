// Commit order and turns, response order and pass freshness of swl_flow_cmd
module swl_flow_cmd_props
  import swl_flow_pkg::*;
  import swl_flow_cmd_pkg::*;
  import swl_flow_formal_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic s_cmd_tvalid_i,
    input logic s_cmd_tready_o,
    input flow_cmd_t s_cmd_tdata_i,
    input logic m_rsp_tvalid_o,
    input logic m_rsp_tready_i,
    input flow_rsp_t m_rsp_tdata_o,
    input logic slot_valid_o,
    input logic slot_ready_i,
    input pipe_slot_t slot_o,
    input logic removal_valid_i,
    input logic removal_ready_o,
    input removal_t removal_i,
    input logic event_valid_o,
    input flow_event_t event_o,
    // Engine state
    input logic [QueueIdxW-1:0] head_q,
    input logic [QueueIdxW-1:0] tail_q,
    input logic command_go,
    input logic head_needs_pass,
    input logic search_busy,
    input logic [$clog2(CmdQueueDepth+1)-1:0] outbox_count,
    input logic rsp_push,
    input logic removal_commit,
    input seq_t seq_q,
    input logic outbox_in_valid,
    input logic outbox_in_ready,
    input logic write_push,
    input slot_loc_t write_loc,
    input logic prefetch_pick,
    input logic [QueueIdxW-1:0] prefetch_entry,
    input logic skid_in_ready,
    input logic head_ready,
    input logic engine_free,
    input logic rsp_ready,
    input logic event_space_i,
    input logic event_pending_q,
    input logic removal_valid_q,
    input logic removal_drop_q,
    input pass_state_e removal_state_q,
    input logic removal_gone,
    input logic track_pick_i
);

  `include "swl_formal.svh"

  localparam int unsigned CountW = 20;
  localparam int unsigned Slots = Ways << 2;

  typedef logic [CountW-1:0] count_t;

  // Transfers at the edges of the unit
  logic accept;
  logic rsp_sent;
  logic write_taken;
  logic removal_accept;
  logic commit;

  assign accept = s_cmd_tvalid_i && s_cmd_tready_o;
  assign rsp_sent = m_rsp_tvalid_o && m_rsp_tready_i;
  assign write_taken = slot_valid_o && slot_ready_i && (slot_o.kind == SlotWrite);
  assign removal_accept = removal_valid_i && removal_ready_o;
  assign commit = command_go || removal_commit;

  // Commits, writes, and commands waiting for their response
  count_t commits_q;
  count_t pushed_q;
  count_t handed_q;
  count_t taken_q;
  count_t waiting_q;
  logic   rsp_seen_q;
  seq_t   rsp_seq_q;
  logic   event_seen_q;
  seq_t   event_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commits_q <= '0;
      pushed_q <= '0;
      handed_q <= '0;
      taken_q <= '0;
      waiting_q <= '0;
      rsp_seen_q <= 1'b0;
      rsp_seq_q <= '0;
      event_seen_q <= 1'b0;
      event_seq_q <= '0;
    end else begin
      commits_q <= commits_q + count_t'(rsp_push || removal_commit);
      pushed_q  <= pushed_q + count_t'(outbox_in_valid && outbox_in_ready);
      handed_q  <= handed_q + count_t'(write_push);
      taken_q   <= taken_q + count_t'(write_taken);
      waiting_q <= waiting_q + count_t'(accept) - count_t'(rsp_sent);
      if (rsp_sent) begin
        rsp_seen_q <= 1'b1;
        rsp_seq_q  <= m_rsp_tdata_o.seq;
      end
      if (event_valid_o) begin
        event_seen_q <= 1'b1;
        event_seq_q  <= event_o.seq;
      end
    end
  end

  // One tracked command, from its acceptance to its response, with the
  // number of responses owed ahead of it. A write to one of its candidates
  // after its last pass makes that pass stale.
  logic track_q;
  logic [QueueIdxW-1:0] track_entry_q;
  tag_t track_tag_q;
  tenant_t track_tenant_q;
  key_t track_key_q;
  count_t ahead_q;
  logic stale_q;
  logic track_issue;
  logic track_hit;
  logic track_sent;

  assign track_issue = track_q && prefetch_pick && skid_in_ready && (prefetch_entry == track_entry_q);
  assign track_hit = write_push && (write_loc.index == candidate(track_key_q, write_loc.way));
  assign track_sent = track_q && rsp_sent && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
      track_entry_q <= '0;
      ahead_q <= '0;
      stale_q <= 1'b0;
    end else if (!track_q) begin
      if (accept && track_pick_i) begin
        track_q <= 1'b1;
        track_entry_q <= tail_q;
        ahead_q <= waiting_q - count_t'(rsp_sent);
        stale_q <= 1'b1;
      end
    end else begin
      if (rsp_sent) begin
        if (ahead_q == '0) begin
          track_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - count_t'(1);
        end
      end
      if (track_issue) begin
        stale_q <= 1'b0;
      end else if (track_hit) begin
        stale_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!track_q && accept && track_pick_i) begin
      track_tag_q <= s_cmd_tdata_i.tag;
      track_tenant_q <= s_cmd_tdata_i.tenant;
      track_key_q <= s_cmd_tdata_i.key;
    end
  end

  // The last commit: its sequence number and the writes pushed for it, which
  // end when the next commit starts. A response or event leaves only once
  // admission has taken them, and no write of its commit follows it.
  logic   last_valid_q;
  seq_t   last_seq_q;
  count_t last_writes_q;
  logic   last_closed_q;
  logic   last_sent_q;
  logic   last_leaves;

  assign last_leaves = last_valid_q && ((rsp_sent && m_rsp_tdata_o.seq == last_seq_q) ||
      (event_valid_o && event_o.seq == last_seq_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_seq_q <= '0;
      last_writes_q <= '0;
      last_closed_q <= 1'b0;
      last_sent_q <= 1'b0;
    end else if (commit) begin
      last_valid_q <= 1'b1;
      last_seq_q <= seq_q;
      last_writes_q <= pushed_q + count_t'(outbox_in_valid && outbox_in_ready);
      last_closed_q <= 1'b0;
      last_sent_q <= 1'b0;
    end else begin
      if (!last_closed_q) begin
        last_writes_q <= pushed_q + count_t'(outbox_in_valid && outbox_in_ready);
      end
      if (last_leaves) begin
        last_sent_q   <= 1'b1;
        last_closed_q <= 1'b1;
      end
    end
  end

  // Removals, with the number of the last write to each slot. A removal
  // must not commit once a write numbered above its write_seq hit its slot.
  count_t [Slots-1:0] last_write_q;
  logic removal_q;
  slot_loc_t removal_loc_q;
  logic removal_hit_q;

  function automatic int unsigned slot_of(slot_loc_t loc);
    return int'({loc.way, loc.index[1:0]});
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_write_q <= '0;
      removal_q <= 1'b0;
      removal_hit_q <= 1'b0;
    end else begin
      if (write_push) begin
        last_write_q[slot_of(write_loc)] <= handed_q + count_t'(1);
      end
      if (removal_accept) begin
        removal_q <= 1'b1;
        removal_hit_q <= last_write_q[slot_of(
            '{way:removal_i.way, index:removal_i.index}
        )] > count_t'(removal_i.write_seq);
      end else begin
        if (removal_commit) begin
          removal_q <= 1'b0;
        end
        if (write_push && write_loc == removal_loc_q) begin
          removal_hit_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (removal_accept) begin
      removal_loc_q <= '{way: removal_i.way, index: removal_i.index};
    end
  end

  // Sides that could commit now. Each waits only for its own output space,
  // so a full response FIFO must not stop removals and a full event FIFO must
  // not stop commands.
  logic command_able;
  logic removal_able;

  assign command_able = head_ready && engine_free && rsp_ready;
  assign removal_able = removal_valid_q && !removal_drop_q && (removal_state_q == PassHave)
      && !removal_gone && engine_free && event_space_i && !event_pending_q;

  // A side that went first while the other could also commit
  logic command_ahead_q;
  logic removal_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_ahead_q <= 1'b0;
      removal_ahead_q <= 1'b0;
    end else begin
      if (removal_commit || !removal_valid_q) begin
        command_ahead_q <= 1'b0;
      end else if (command_go && removal_able) begin
        command_ahead_q <= 1'b1;
      end
      if (command_go) begin
        removal_ahead_q <= 1'b0;
      end else if (removal_commit && command_able) begin
        removal_ahead_q <= 1'b1;
      end
    end
  end

  // One commit at a time, each after the writes of the one before
  `SWL_PROVE(OneCommit, !(rsp_push && removal_commit))
  `SWL_PROVE(CommitQuiet,
             !commit || ((outbox_count == '0) && !search_busy && (pushed_q == handed_q)))
  `SWL_PROVE(CommitNumbered, !commit || (count_t'(seq_q) == commits_q))

  // A commit whenever one side can, and turns when both can
  `SWL_PROVE(CommitWhenAble, !(command_able || removal_able) || commit)
  `SWL_PROVE(RemovalTurn, !(command_ahead_q && removal_able) || !command_go)
  `SWL_PROVE(CommandTurn, !(removal_ahead_q && command_able) || !removal_commit)

  // Responses in command order, and each stream in sequence order
  `SWL_PROVE(RspOwed, !rsp_sent || (waiting_q != '0))
  `SWL_PROVE(
      RspInOrder,
      !track_sent || ((m_rsp_tdata_o.tag == track_tag_q) && (m_rsp_tdata_o.tenant == track_tenant_q)))
  `SWL_PROVE(RspSeqRising, !(rsp_sent && rsp_seen_q) || (m_rsp_tdata_o.seq > rsp_seq_q))
  `SWL_PROVE(EventSeqRising, !(event_valid_o && event_seen_q) || (event_o.seq > event_seq_q))
  `SWL_PROVE(OneLeaves, !(rsp_sent && event_valid_o) || (m_rsp_tdata_o.seq != event_o.seq))

  // A response or event after the writes of its commit
  `SWL_PROVE(LeavesAfterWrites, !last_leaves || (taken_q >= last_writes_q))
  `SWL_PROVE(NoWriteAfterLeaving,
             !(last_sent_q && !commit) || !(outbox_in_valid && outbox_in_ready))

  // A pass that a later write hit is made again, and such a removal dropped
  `SWL_PROVE(CommitFresh,
             !(track_q && command_go && (head_q == track_entry_q) && head_needs_pass) || !stale_q)
  `SWL_PROVE(RemovalDropped, !(removal_q && removal_commit) || !removal_hit_q)

endmodule
