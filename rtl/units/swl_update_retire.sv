// Retirement queue of the update engine. Every command takes an entry in
// command order at start. Filter words leave in command order per tenant, so
// a command's word goes out once its own writes and the earlier words of its
// tenant are done, whatever other tenants are waiting for. Responses leave
// from the head in global command order, each after its command's filter
// word, and the head also holds an EPOCH_SWITCH request until it is answered.
// A starting DELETE also learns here which entries its turn waits for: the
// FILTER_WRITEs and EPOCH_SWITCHes of its tenant and the ADDs whose route may
// nest with its own.
module swl_update_retire
  import swl_lpm_pkg::*;
#(
    parameter  cfg_t        Cfg   = CfgLarge,
    parameter  int unsigned Depth = 64,
    parameter  int unsigned NestW = 16,
    parameter  int unsigned FailW = 8,
    localparam int unsigned T     = Cfg.num_tenants,
    localparam int unsigned IdxW  = $clog2(Depth),
    localparam int unsigned SeqW  = IdxW + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry at the tail, in command order
    input logic push_valid_i,
    output logic push_ready_o,
    output logic [IdxW-1:0] push_idx_o,
    input tag_t push_tag_i,
    input tenant_t push_tenant_i,
    input update_op_e push_op_i,
    input logic push_filter_i,
    input filter_write_t push_fw_i,
    input update_status_e push_status_i,
    input update_step_e push_step_i,
    input logic push_done_i,
    input family_e push_family_i,
    input logic [NestW-1:0] push_prefix_i,
    input logic [NestW-1:0] push_mask_i,
    output logic [SeqW-1:0] push_seq_o,

    // Entries that a DELETE in the check stage must see past their filter
    // step before its turn, and the entries passing that step in this cycle
    input tenant_t probe_tenant_i,
    input family_e probe_family_i,
    input logic [NestW-1:0] probe_prefix_i,
    input logic [NestW-1:0] probe_mask_i,
    output logic [Depth-1:0] probe_nest_o,
    output logic [Depth-1:0] filter_pass_o,

    // Commands finished by their update context
    input logic [2:0] done_valid_i,
    input logic [2:0][IdxW-1:0] done_idx_i,
    input update_status_e [2:0] done_status_i,
    input update_step_e [2:0] done_step_i,

    // For the turns: commands per tenant past their filter word, those of
    // them that failed (any status), the filter output empty and an empty
    // admission cycle since the last filter write
    output logic [T-1:0][SeqW-1:0] filtered_seq_o,
    output logic [T-1:0][FailW-1:0] failed_o,
    output logic fw_idle_o,
    output logic fw_landed_o,

    // Epoch switch
    output logic epoch_req_valid_o,
    output tenant_t epoch_req_tenant_o,
    input logic epoch_rsp_valid_i,
    input update_status_e epoch_rsp_status_i,

    // Filter write
    output logic fw_valid_o,
    input logic fw_ready_i,
    output filter_write_t fw_o,

    // Response stream
    output logic m_update_tvalid_o,
    input logic m_update_tready_i,
    output update_rsp_t m_update_tdata_o,

    output err_event_t update_err_o,

    // Admission, for the empty cycle that lets a filter write land
    input logic adm_valid_i
);

  `include "swl_assert.svh"

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned TenantIdxW = $clog2(T);
  localparam int unsigned RspW = $bits(update_rsp_t);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;

  // Written at push, read at the filter pick and at the head
  typedef struct packed {
    tag_t tag;
    tenant_t tenant;
    update_op_e op;
    logic filter;
    filter_write_t fw;
    seq_t seq;
    family_e family;
    logic [NestW-1:0] prefix;
    logic [NestW-1:0] mask;
  } entry_t;

  entry_t [Depth-1:0] entry_q;
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] done_q;
  logic [Depth-1:0] filtered_q;
  logic [Depth-1:0] ready_q;
  update_status_e [Depth-1:0] status_q;
  update_step_e [Depth-1:0] step_q;

  idx_t head_q;
  idx_t tail_q;
  logic [CountW-1:0] count_q;
  logic epoch_req_q;
  err_event_t err_q;
  logic fw_valid_q;
  filter_write_t fw_q;
  idx_t fw_idx_q;
  logic fw_landed_q;
  seq_t [T-1:0] pushed_seq_q;
  seq_t [T-1:0] filtered_seq_q;
  logic [T-1:0][FailW-1:0] failed_q;

  logic push;
  logic push_counted;
  logic head_valid;
  update_status_e head_status;
  update_step_e head_step;
  logic head_is_epoch;
  logic rsp_ready;
  logic retire;
  logic epoch_done;
  update_rsp_t rsp;

  logic [Depth-1:0] in_order;
  logic [Depth-1:0] needs_fw;
  logic [Depth-1:0] pick_req;
  logic pick_valid;
  idx_t pick_idx;

  logic [Depth-1:0] pick_gnt;
  logic [Depth-1:0][T-1:0] tenant_hot;
  logic [Depth-1:0] any_failed;
  logic [T-1:0] pick_tenant;
  logic [T-1:0] pick_failed;
  filter_write_t pick_word;

  // The head reads only some fields of the entry
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pick_fw;

  assign push = push_valid_i && push_ready_o;
  assign push_ready_o = (count_q != CountW'(Depth));
  assign push_idx_o = tail_q;
  assign push_counted = (32'(push_tenant_i) < T);
  assign push_seq_o = push_counted ? pushed_seq_q[push_tenant_i[TenantIdxW-1:0]] : '0;

  // Oldest entry of its tenant not yet past its filter word. A tenant of T or
  // above counts nowhere and never has a word.
  for (genvar i = 0; i < Depth; i++) begin : gen_in_order
    tenant_idx_t tenant;

    assign tenant = entry_q[i].tenant[TenantIdxW-1:0];
    assign in_order[i] = (32'(entry_q[i].tenant) >= T) || (entry_q[i].seq == filtered_seq_q[tenant]);
    assign needs_fw[i] = entry_q[i].filter && (status_q[i] == UpdOk);
    assign tenant_hot[i] = (32'(entry_q[i].tenant) < T) ? (T'(1) << tenant) : '0;
    assign any_failed[i] = (status_q[i] != UpdOk);
  end

  // Entries a DELETE's turn waits for. Routes are compared on their top NestW
  // bits only, masked to the shorter length, which finds every nesting pair
  // and a few more. The entry pushed in this cycle is compared from the push
  // inputs.
  for (genvar i = 0; i < Depth; i++) begin : gen_probe
    logic own;
    logic push_here;
    logic [NestW-1:0] prefix;
    logic [NestW-1:0] mask;
    update_op_e op;
    family_e family;
    tenant_t tenant;

    assign push_here = push && (tail_q == idx_t'(i));
    assign prefix = push_here ? push_prefix_i : entry_q[i].prefix;
    assign mask = push_here ? push_mask_i : entry_q[i].mask;
    assign op = push_here ? push_op_i : entry_q[i].op;
    assign family = push_here ? push_family_i : entry_q[i].family;
    assign tenant = push_here ? push_tenant_i : entry_q[i].tenant;
    assign own = (push_here || (valid_q[i] && !filtered_q[i])) && (tenant == probe_tenant_i);
    assign probe_nest_o[i] = own && ((op inside {OpFilterWrite, OpEpochSwitch}) ||
        ((op == OpAdd) && (family == probe_family_i) &&
         (((prefix ^ probe_prefix_i) & mask & probe_mask_i) == '0)));
  end

  // Filter pick, one entry per cycle. The ready vector is registered for
  // timing, so an entry picked in the previous cycle is masked by its
  // filtered bit, and the next entry of a tenant comes a cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
    end else begin
      ready_q <= valid_q & done_q & ~filtered_q & in_order;
    end
  end

  // A word is picked only into an empty filter register, which keeps
  // fw_ready off the arbiter path. The Bloom unit takes at most one word
  // every two cycles, so nothing is lost.
  assign pick_req = ready_q & ~filtered_q & (~needs_fw | {Depth{!fw_valid_q}});

  swl_update_arb #(
      .N(Depth)
  ) u_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(pick_req),
      .advance_i(pick_valid),
      .gnt_valid_o(pick_valid),
      .gnt_o(pick_gnt),
      .gnt_idx_o(pick_idx)
  );

  // Fields of the picked entry, selected by the one-hot grant, which comes
  // earlier than its index
  always_comb begin
    pick_tenant = '0;
    pick_failed = '0;
    pick_word   = '0;
    for (int i = 0; i < Depth; i++) begin
      if (pick_gnt[i]) begin
        pick_tenant = pick_tenant | tenant_hot[i];
        pick_failed = pick_failed | (any_failed[i] ? tenant_hot[i] : '0);
        pick_word   = pick_word | entry_q[i].fw;
      end
    end
  end

  assign pick_fw = |(pick_gnt & needs_fw);

  // Filter write, held in a register until the Bloom unit takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_valid_q  <= 1'b0;
      fw_landed_q <= 1'b1;
    end else begin
      if (pick_fw) begin
        fw_valid_q <= 1'b1;
      end else if (fw_ready_i) begin
        fw_valid_q <= 1'b0;
      end

      if (fw_valid_q && fw_ready_i) begin
        fw_landed_q <= 1'b0;
      end else if (!adm_valid_i) begin
        fw_landed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_fw) begin
      fw_q <= pick_word;
      fw_idx_q <= pick_idx;
    end
  end

  assign fw_valid_o = fw_valid_q;
  assign fw_o = fw_q;
  assign fw_idle_o = !fw_valid_q;
  assign fw_landed_o = fw_landed_q;

  // Head: the response leaves once the filter word has been taken
  assign head_valid = (count_q != '0);
  assign head = entry_q[head_q];
  assign head_status = status_q[head_q];
  assign head_step = step_q[head_q];
  assign head_is_epoch = (head.op == OpEpochSwitch);
  assign retire = head_valid && filtered_q[head_q] && !(fw_valid_q && (fw_idx_q == head_q)) &&
      rsp_ready;

  // Epoch switch, once every earlier command has retired
  assign epoch_req_valid_o = epoch_req_q;
  assign epoch_req_tenant_o = head.tenant;
  assign epoch_done = epoch_req_q && epoch_rsp_valid_i;

  always_comb begin
    rsp = '0;
    rsp.tag = head.tag;
    rsp.tenant = head.tenant;
    rsp.status = head_status;
    rsp.step = head_step;
  end

  swl_fifo #(
      .Depth(2),
      .Width(RspW)
  ) u_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(retire),
      .in_ready_o(rsp_ready),
      .in_data_i(rsp),
      .out_valid_o(m_update_tvalid_o),
      .out_ready_i(m_update_tready_i),
      .out_data_o(m_update_tdata_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Pointers and head state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      epoch_req_q <= 1'b0;
      err_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + IdxW'(1);
      end
      if (retire) begin
        head_q <= head_q + IdxW'(1);
      end
      count_q <= count_q + CountW'(push) - CountW'(retire);

      if (epoch_done) begin
        epoch_req_q <= 1'b0;
      end else if (head_valid && head_is_epoch && !done_q[head_q] && !epoch_req_q) begin
        epoch_req_q <= 1'b1;
      end

      err_q.valid  <= retire && (head_status != UpdOk);
      err_q.tenant <= head.tenant;
    end
  end

  // Entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      done_q <= '0;
      filtered_q <= '0;
      for (int i = 0; i < Depth; i++) begin
        status_q[i] <= UpdOk;
        step_q[i]   <= UpdStepNone;
      end
    end else begin
      // The whole-vector update goes first, so that a push clears its bit
      filtered_q <= filtered_q | pick_gnt;
      if (retire) begin
        valid_q[head_q] <= 1'b0;
      end
      if (push) begin
        valid_q[tail_q]    <= 1'b1;
        done_q[tail_q]     <= push_done_i;
        filtered_q[tail_q] <= 1'b0;
        status_q[tail_q]   <= push_status_i;
        step_q[tail_q]     <= push_step_i;
      end
      for (int p = 0; p < 3; p++) begin
        if (done_valid_i[p]) begin
          done_q[done_idx_i[p]]   <= 1'b1;
          status_q[done_idx_i[p]] <= done_status_i[p];
          step_q[done_idx_i[p]]   <= done_step_i[p];
        end
      end
      if (epoch_done) begin
        done_q[head_q]   <= 1'b1;
        status_q[head_q] <= epoch_rsp_status_i;
        step_q[head_q]   <= (epoch_rsp_status_i == UpdOk) ? UpdStepNone : UpdStepSwitch;
      end
    end
  end

  // Payload, not reset
  always_ff @(posedge clk_i) begin
    if (push) begin
      entry_q[tail_q] <= '{
          tag: push_tag_i,
          tenant: push_tenant_i,
          op: push_op_i,
          filter: push_filter_i,
          fw: push_fw_i,
          seq: push_seq_o,
          family: push_family_i,
          prefix: push_prefix_i,
          mask: push_mask_i
      };
    end
  end

  assign update_err_o = err_q;

  // Commands pushed and past their filter word per tenant, and those past it
  // that failed, whatever the status. An entry's status is final once it is
  // done, so the failed responses count the same commands. The failed count
  // wraps and is only compared for equality with a sample that lags it by
  // fewer than 2 ** FailW commands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_seq_q   <= '0;
      filtered_seq_q <= '0;
      failed_q       <= '0;
    end else begin
      if (push && push_counted) begin
        pushed_seq_q[push_tenant_i[TenantIdxW-1:0]] <=
            pushed_seq_q[push_tenant_i[TenantIdxW-1:0]] + SeqW'(1);
      end
      for (int t = 0; t < T; t++) begin
        if (pick_tenant[t]) begin
          filtered_seq_q[t] <= filtered_seq_q[t] + SeqW'(1);
        end
        if (pick_failed[t]) begin
          failed_q[t] <= failed_q[t] + FailW'(1);
        end
      end
    end
  end

  assign filtered_seq_o = filtered_seq_q;
  assign failed_o = failed_q;
  assign filter_pass_o = pick_gnt;

  // Entries written by completions are in flight and not done
  for (genvar p = 0; p < 3; p++) begin : gen_done_check
    `SWL_ASSERT(DoneOnce, done_valid_i[p] |-> valid_q[done_idx_i[p]] && !done_q[done_idx_i[p]])
    for (genvar q = p + 1; q < 3; q++) begin : gen_pair
      `SWL_ASSERT(DonesDiffer,
                  done_valid_i[p] && done_valid_i[q] |-> done_idx_i[p] != done_idx_i[q])
    end
  end
  `SWL_ASSERT(PickInOrder,
              pick_valid |-> valid_q[pick_idx] && done_q[pick_idx] && in_order[pick_idx])
  `SWL_ASSERT(PickOnce, pick_valid |-> !filtered_q[pick_idx])
  `SWL_ASSERT(RetireFiltered, retire |-> done_q[head_q] && filtered_q[head_q])
  `SWL_ASSERT(ValidCount, $countones(valid_q) == 32'(count_q))
  `SWL_ASSERT(FailedInPicks, (pick_failed & ~pick_tenant) == '0)
  for (genvar t = 0; t < T; t++) begin : gen_count_check
    `SWL_ASSERT(FilteredBehindPushed, (pushed_seq_q[t] - filtered_seq_q[t]) <= SeqW'(Depth))
  end
  `SWL_ASSERT(EpochOnlyAtHead, epoch_req_q |-> head_valid && head_is_epoch && !done_q[head_q])
  `SWL_ASSERT(RspOnlyWhenAsked, epoch_rsp_valid_i |-> epoch_req_q)
  `SWL_ASSERT_HANDSHAKE(EpochHeld, epoch_req_valid_o, epoch_rsp_valid_i, epoch_req_tenant_o)
  `SWL_ASSERT_HANDSHAKE(FwStable, fw_valid_o, fw_ready_i, fw_o)
  `SWL_ASSERT_HANDSHAKE(RspStable, m_update_tvalid_o, m_update_tready_i, m_update_tdata_o)
  `SWL_ASSERT_KNOWN(OutputsKnown, {fw_valid_o, m_update_tvalid_o, epoch_req_valid_o})

endmodule
