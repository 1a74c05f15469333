// Retirement queue of the update engine. Every command takes an entry in
// command order and leaves from the head once it is done, writing its filter
// word and sending its response in the same cycle. The head also hands a
// DELETE or a spare-bucket ADD its turn to write, after the tenant's lookup
// fence for a DELETE, and holds an EPOCH_SWITCH request until it is answered.
module swl_update_retire
  import swl_lpm_pkg::*;
#(
    parameter  cfg_t        Cfg   = CfgLarge,
    parameter  int unsigned Depth = 64,
    localparam int unsigned T     = Cfg.num_tenants,
    localparam int unsigned IdxW  = $clog2(Depth)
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
    input uctx_t push_uctx_i,

    // Commands finished by their update context
    input logic [1:0] done_valid_i,
    input logic [1:0][IdxW-1:0] done_idx_i,
    input update_status_e [1:0] done_status_i,
    input update_step_e [1:0] done_step_i,

    // Commands whose writes wait for their turn
    input logic turn_valid_i,
    input logic [IdxW-1:0] turn_idx_i,
    output logic go_valid_o,
    output uctx_t go_uctx_o,

    // DELETE fence
    output logic flip_valid_o,
    output tenant_t flip_tenant_o,
    input logic [T-1:0] drained_i,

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

  typedef enum logic [1:0] {
    HeadReady = 2'd0,
    HeadFence = 2'd1,
    HeadWork  = 2'd2
  } head_state_e;

  // Written at push, read at the head
  typedef struct packed {
    tag_t tag;
    tenant_t tenant;
    update_op_e op;
    logic filter;
    filter_write_t fw;
    uctx_t uctx;
  } entry_t;

  entry_t [Depth-1:0] entry_q;
  logic [Depth-1:0] done_q;
  logic [Depth-1:0] turn_q;
  update_status_e [Depth-1:0] status_q;
  update_step_e [Depth-1:0] step_q;

  logic [IdxW-1:0] head_q;
  logic [IdxW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  head_state_e head_state_q;
  logic epoch_req_q;
  err_event_t err_q;

  logic push;
  logic head_valid;
  entry_t head;
  logic head_done;
  logic head_turn;
  update_status_e head_status;
  update_step_e head_step;
  logic head_is_delete;
  logic head_is_epoch;
  logic needs_fw;
  logic rsp_ready;
  logic [1:0] rsp_count;
  logic fw_landed_q;
  logic retire;
  logic epoch_done;
  update_rsp_t rsp;

  assign push = push_valid_i && push_ready_o;
  assign push_ready_o = (count_q != CountW'(Depth));
  assign push_idx_o = tail_q;

  // Head
  assign head_valid = (count_q != '0);
  assign head = entry_q[head_q];
  assign head_done = done_q[head_q];
  assign head_turn = turn_q[head_q];
  assign head_status = status_q[head_q];
  assign head_step = step_q[head_q];
  assign head_is_delete = (head.op == OpDelete);
  assign head_is_epoch = (head.op == OpEpochSwitch);
  assign needs_fw = head.filter && (head_status == UpdOk);

  // Turn: a DELETE waits until every earlier response has been sent and a
  // cycle without an admission has followed the last filter write, then flips
  // its tenant's generation and waits for the old one to drain. The Bloom
  // unit writes a filter word only in an empty cycle, and a lookup admitted
  // before that cycle can still test the old word, so it must be fenced.
  assign flip_valid_o = head_valid && (head_state_q == HeadReady) && head_turn && head_is_delete &&
      (rsp_count == '0) && fw_landed_q;
  assign flip_tenant_o = head.tenant;
  assign go_valid_o = head_valid && head_turn &&
      (((head_state_q == HeadReady) && !head_is_delete) ||
       ((head_state_q == HeadFence) && drained_i[head.tenant[TenantIdxW-1:0]]));
  assign go_uctx_o = head.uctx;

  // Epoch switch
  assign epoch_req_valid_o = epoch_req_q;
  assign epoch_req_tenant_o = head.tenant;
  assign epoch_done = epoch_req_q && epoch_rsp_valid_i;

  // Filter write and response leave together
  assign fw_valid_o = head_valid && head_done && needs_fw && rsp_ready;
  assign fw_o = head.fw;
  assign retire = head_valid && head_done && rsp_ready && (!needs_fw || fw_ready_i);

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
      .count_o(rsp_count)
  );

  // Pointers and head state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      head_state_q <= HeadReady;
      epoch_req_q <= 1'b0;
      err_q <= '0;
      fw_landed_q <= 1'b1;
    end else begin
      if (push) begin
        tail_q <= tail_q + IdxW'(1);
      end
      if (retire) begin
        head_q <= head_q + IdxW'(1);
      end
      count_q <= count_q + CountW'(push) - CountW'(retire);

      unique case (head_state_q)
        HeadReady: begin
          if (flip_valid_o) begin
            head_state_q <= HeadFence;
          end else if (go_valid_o) begin
            head_state_q <= HeadWork;
          end
        end
        HeadFence: begin
          if (go_valid_o) begin
            head_state_q <= HeadWork;
          end
        end
        HeadWork: begin
          if (retire) begin
            head_state_q <= HeadReady;
          end
        end
        default: head_state_q <= HeadReady;
      endcase

      if (epoch_done) begin
        epoch_req_q <= 1'b0;
      end else if (head_valid && head_is_epoch && !head_done && !epoch_req_q) begin
        epoch_req_q <= 1'b1;
      end

      if (fw_valid_o && fw_ready_i) begin
        fw_landed_q <= 1'b0;
      end else if (!adm_valid_i) begin
        fw_landed_q <= 1'b1;
      end

      err_q.valid  <= retire && (head_status != UpdOk);
      err_q.tenant <= head.tenant;
    end
  end

  // Entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      turn_q <= '0;
      for (int i = 0; i < Depth; i++) begin
        status_q[i] <= UpdOk;
        step_q[i]   <= UpdStepNone;
      end
    end else begin
      if (push) begin
        done_q[tail_q]   <= push_done_i;
        turn_q[tail_q]   <= 1'b0;
        status_q[tail_q] <= push_status_i;
        step_q[tail_q]   <= push_step_i;
      end
      for (int p = 0; p < 2; p++) begin
        if (done_valid_i[p]) begin
          done_q[done_idx_i[p]]   <= 1'b1;
          turn_q[done_idx_i[p]]   <= 1'b0;
          status_q[done_idx_i[p]] <= done_status_i[p];
          step_q[done_idx_i[p]]   <= done_step_i[p];
        end
      end
      if (turn_valid_i) begin
        turn_q[turn_idx_i] <= 1'b1;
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
          uctx: push_uctx_i
      };
    end
  end

  assign update_err_o = err_q;

  // Entries written by completions are in flight and not done
  for (genvar p = 0; p < 2; p++) begin : gen_done_check
    `SWL_ASSERT(DoneOnce, done_valid_i[p] |-> !done_q[done_idx_i[p]])
  end
  `SWL_ASSERT(DonesDiffer, &done_valid_i |-> done_idx_i[0] != done_idx_i[1])
  `SWL_ASSERT(TurnNotDone, turn_valid_i |-> !done_q[turn_idx_i] && !turn_q[turn_idx_i])
  `SWL_ASSERT(TurnOnlyForWriters, head_valid && head_turn |-> head.op inside {OpAdd, OpDelete})
  `SWL_ASSERT(EpochOnlyAtHead, epoch_req_q |-> head_valid && head_is_epoch && !head_done)
  `SWL_ASSERT(RspOnlyWhenAsked, epoch_rsp_valid_i |-> epoch_req_q)
  `SWL_ASSERT(FenceOnlyForDelete, head_state_q == HeadFence |-> head_valid && head_is_delete)
  `SWL_ASSERT_HANDSHAKE(EpochHeld, epoch_req_valid_o, epoch_rsp_valid_i, epoch_req_tenant_o)
  `SWL_ASSERT_HANDSHAKE(FwStable, fw_valid_o, fw_ready_i, fw_o)
  `SWL_ASSERT_HANDSHAKE(RspStable, m_update_tvalid_o, m_update_tready_i, m_update_tdata_o)
  `SWL_ASSERT_KNOWN(OutputsKnown, {fw_valid_o, m_update_tvalid_o, epoch_req_valid_o, go_valid_o,
                                   flip_valid_o})

endmodule
