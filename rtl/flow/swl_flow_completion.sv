// Each tenant keeps its oldest results in a front of three flop entries and
// the rest in a linked list in one result RAM, with a free list of entries and
// next pointers in flops. A result goes straight into its tenant's front when
// the list is empty, and a refill arbiter moves list heads into fronts with
// room. Each cycle we send the front head of one tenant, round robin among
// those whose credits exceed the results they already have on the way out.
module swl_flow_completion
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    parameter flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    // Lookup results in pipeline order
    input logic result_valid_i,
    input table_result_t result_i,

    // Result credits
    input logic credit_valid_i,
    output logic credit_ready_o,
    input tenant_t credit_tenant_i,
    input logic [CreditW-1:0] credit_count_i,

    // Result stream
    output logic m_result_tvalid_o,
    input logic m_result_tready_i,
    output flow_result_t m_result_tdata_o,

    // Result buffer releases to admission
    output logic release_valid_o,
    output tenant_t release_tenant_o,

    // Credit state and statistics
    output credit_count_t [T-1:0] credits_o,
    output logic [T-1:0] credit_stall_o,
    output logic credit_overflow_o,
    output tenant_t credit_overflow_tenant_o
);

  `include "swl_assert.svh"

  localparam int unsigned B = Cfg.result_entries;
  localparam int unsigned IdW = $clog2(B);
  localparam int unsigned ListCountW = $clog2(B + 1);
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned CreditMax = (1 << CreditCountW) - 1;
  localparam int unsigned CreditSumW = CreditCountW + 1;

  // Three front entries cover the refill loop. A pop is seen by the refill
  // arbiter a cycle later and the RAM returns the entry a cycle after that,
  // so a tenant with a long list still sends one result every cycle.
  localparam int unsigned FrontDepth = 3;
  localparam int unsigned FrontPtrW = 2;
  localparam int unsigned FrontCountW = 2;

  // The output skid holds the results chosen and not yet sent
  localparam int unsigned OutSlots = 2;
  localparam int unsigned ReservedW = 2;

  typedef logic [IdW-1:0] id_t;
  typedef logic [ListCountW-1:0] list_count_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [FrontPtrW-1:0] front_ptr_t;
  typedef logic [FrontCountW-1:0] front_count_t;
  typedef logic [ReservedW-1:0] reserved_t;

  typedef struct packed {
    lookup_status_e status;
    action_t action;
    tag_t tag;
  } stored_t;

  function automatic front_ptr_t front_next(front_ptr_t ptr);
    return (ptr == front_ptr_t'(FrontDepth - 1)) ? '0 : ptr + front_ptr_t'(1);
  endfunction

  // Result arrival

  tenant_idx_t arrive_index;
  stored_t arrive_entry;
  logic [T-1:0] arrive;
  logic [T-1:0] direct;
  logic [T-1:0] append;
  logic append_any;
  logic alloc_valid;
  id_t alloc_id;

  list_count_t [T-1:0] list_count_q;
  front_count_t [T-1:0] front_count_q;

  assign arrive_index = result_i.tenant[TenantIdxW-1:0];
  assign arrive_entry.status = result_i.status;
  assign arrive_entry.action = result_i.action;
  assign arrive_entry.tag = result_i.tag;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      arrive[t] = result_valid_i && (arrive_index == tenant_idx_t'(t));
      direct[t] = arrive[t] && (list_count_q[t] == '0) &&
          (front_count_q[t] < front_count_t'(FrontDepth));
      append[t] = arrive[t] && !direct[t];
    end
  end

  assign append_any = (append != '0);

  // Refill choice

  logic [T-1:0] refill_req;
  logic refill_valid;
  logic [T-1:0] refill;
  tenant_idx_t refill_index;
  id_t [T-1:0] head_q;
  id_t [T-1:0] tail_q;
  id_t refill_id;
  id_t refill_next;
  id_t next_q[B];

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      refill_req[t] = (list_count_q[t] != '0) && (front_count_q[t] < front_count_t'(FrontDepth));
    end
  end

  swl_rr_arb #(
      .N(T)
  ) u_refill_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(refill_req),
      .advance_i(refill_valid),
      .gnt_valid_o(refill_valid),
      .gnt_o(refill),
      .gnt_idx_o(refill_index)
  );

  assign refill_id   = head_q[refill_index];
  assign refill_next = next_q[refill_id];

  // Result RAM and its free list

  stored_t land_entry;
  list_count_t free_count;

  swl_free_list #(
      .Depth(B)
  ) u_free_list (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(append_any),
      .alloc_id_o(alloc_id),
      .release_valid_i({1'b0, refill_valid}),
      .release_id_i({id_t'(0), refill_id}),
      .free_count_o(free_count)
  );

  swl_ram_1r1w #(
      .Depth(B),
      .Width($bits(stored_t))
  ) u_result_ram (
      .clk_i(clk_i),
      .we_i(append_any),
      .waddr_i(alloc_id),
      .wdata_i(arrive_entry),
      .re_i(refill_valid),
      .raddr_i(refill_id),
      .rdata_o(land_entry)
  );

  // Lists

  list_count_t [T-1:0] list_count_d;
  id_t [T-1:0] head_d;
  id_t [T-1:0] tail_d;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      list_count_d[t] = list_count_q[t] + list_count_t'(append[t]) - list_count_t'(refill[t]);
      head_d[t] = head_q[t];
      tail_d[t] = tail_q[t];
      if (append[t] && (list_count_q[t] == list_count_t'(refill[t]))) begin
        head_d[t] = alloc_id;
      end else if (refill[t]) begin
        head_d[t] = refill_next;
      end
      if (append[t]) begin
        tail_d[t] = alloc_id;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_count_q <= '0;
      head_q <= '0;
      tail_q <= '0;
    end else begin
      list_count_q <= list_count_d;
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

  // Links are not reset, since a pointer is read only behind the entry that
  // wrote it
  always_ff @(posedge clk_i) begin
    if (append_any && (list_count_q[arrive_index] != '0)) begin
      next_q[tail_q[arrive_index]] <= alloc_id;
    end
  end

  // Refill landing, a cycle after the RAM read

  logic land_valid_q;
  tenant_idx_t land_index_q;
  front_ptr_t land_slot_q;
  front_ptr_t [T-1:0] front_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_valid_q <= 1'b0;
      land_index_q <= '0;
      land_slot_q  <= '0;
    end else begin
      land_valid_q <= refill_valid;
      land_index_q <= refill_index;
      land_slot_q  <= front_wr_q[refill_index];
    end
  end

  // Fronts

  stored_t [T-1:0][FrontDepth-1:0] front_data_q;
  logic [T-1:0][FrontDepth-1:0] front_full_q;
  logic [T-1:0][FrontDepth-1:0] front_full_d;
  front_ptr_t [T-1:0] front_rd_q;
  front_ptr_t [T-1:0] front_rd_d;
  front_ptr_t [T-1:0] front_wr_d;
  front_count_t [T-1:0] front_count_d;
  logic [T-1:0] head_valid;
  logic [T-1:0] pop;

  // Selects below loop over the entries, so the unused pointer value 3 reads
  // nothing instead of passing the end of an array
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      head_valid[t] = 1'b0;
      for (int unsigned s = 0; s < FrontDepth; s++) begin
        head_valid[t] |= front_full_q[t][s] && (front_rd_q[t] == front_ptr_t'(s));
      end
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      front_full_d[t] = front_full_q[t];
      front_rd_d[t] = front_rd_q[t];
      front_wr_d[t] = front_wr_q[t];
      front_count_d[t] = front_count_q[t] + front_count_t'(direct[t] || refill[t]) -
          front_count_t'(pop[t]);
      if (pop[t]) begin
        front_full_d[t][front_rd_q[t]] = 1'b0;
        front_rd_d[t] = front_next(front_rd_q[t]);
      end
      if (direct[t]) begin
        front_full_d[t][front_wr_q[t]] = 1'b1;
      end
      if (land_valid_q && (land_index_q == tenant_idx_t'(t))) begin
        front_full_d[t][land_slot_q] = 1'b1;
      end
      if (direct[t] || refill[t]) begin
        front_wr_d[t] = front_next(front_wr_q[t]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_full_q  <= '0;
      front_rd_q    <= '0;
      front_wr_q    <= '0;
      front_count_q <= '0;
    end else begin
      front_full_q  <= front_full_d;
      front_rd_q    <= front_rd_d;
      front_wr_q    <= front_wr_d;
      front_count_q <= front_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < T; t++) begin
      if (direct[t]) begin
        front_data_q[t][front_wr_q[t]] <= arrive_entry;
      end
      if (land_valid_q && (land_index_q == tenant_idx_t'(t))) begin
        front_data_q[t][land_slot_q] <= land_entry;
      end
    end
  end

  // Output choice. Readiness comes from flops only, the credit part from
  // flags that tell whether the counter exceeds each possible reserved count.

  credit_count_t [T-1:0] credit_q;
  reserved_t [T-1:0] reserved_q;
  logic [T-1:0][OutSlots:0] credit_above_q;
  logic [T-1:0] out_ready;
  logic out_valid;
  logic [T-1:0] out_grant;
  tenant_idx_t out_index;
  logic skid_ready;
  logic pick;
  flow_result_t pick_result;
  stored_t pick_entry;

  logic [T-1:0] credit_free;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      credit_free[t] = 1'b0;
      for (int unsigned k = 0; k <= OutSlots; k++) begin
        credit_free[t] |= credit_above_q[t][k] && (reserved_q[t] == reserved_t'(k));
      end
      out_ready[t] = head_valid[t] && credit_free[t];
    end
  end

  swl_rr_arb #(
      .N(T)
  ) u_out_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(out_ready),
      .advance_i(pick),
      .gnt_valid_o(out_valid),
      .gnt_o(out_grant),
      .gnt_idx_o(out_index)
  );

  assign pick = out_valid && skid_ready;
  assign pop  = pick ? out_grant : '0;

  always_comb begin
    pick_entry = '0;
    for (int unsigned t = 0; t < T; t++) begin
      for (int unsigned s = 0; s < FrontDepth; s++) begin
        if (out_grant[t] && (front_rd_q[t] == front_ptr_t'(s))) begin
          pick_entry |= front_data_q[t][s];
        end
      end
    end
  end

  always_comb begin
    pick_result = '0;
    pick_result.action = pick_entry.action;
    pick_result.status = pick_entry.status;
    pick_result.tenant = tenant_t'(out_index);
    pick_result.tag = pick_entry.tag;
  end

  swl_skid #(
      .Width($bits(flow_result_t))
  ) u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(pick),
      .in_ready_o(skid_ready),
      .in_data_i(pick_result),
      .out_valid_o(m_result_tvalid_o),
      .out_ready_i(m_result_tready_i),
      .out_data_o(m_result_tdata_o)
  );

  logic handshake;
  tenant_idx_t sent_index;
  logic [T-1:0] sent;

  assign handshake = m_result_tvalid_o && m_result_tready_i;
  assign sent_index = m_result_tdata_o.tenant[TenantIdxW-1:0];
  assign release_valid_o = handshake;
  assign release_tenant_o = m_result_tdata_o.tenant;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      sent[t] = handshake && (sent_index == tenant_idx_t'(t));
    end
  end

  // Credit transfers. A transfer is counted in its own cycle, so that it nets
  // against a handshake of that cycle as the interface specifies.
  logic credit_known;
  logic credit_take;
  tenant_idx_t credit_index;

  assign credit_ready_o = ready_i;

  if (T < MaxTenants) begin : gen_credit_check
    assign credit_known = (credit_tenant_i < tenant_t'(T));
  end else begin : gen_no_credit_check
    assign credit_known = 1'b1;
  end

  assign credit_take  = credit_valid_i && ready_i && credit_known;
  assign credit_index = credit_tenant_i[TenantIdxW-1:0];

  // Counters. A transfer and a handshake of one tenant in the same cycle are
  // netted before saturation. Both outcomes of the handshake are formed first
  // and TREADY only selects.
  logic [CreditSumW-1:0] credit_sum;
  logic [CreditSumW-1:0] credit_sum_less;
  logic credit_over;
  logic credit_over_less;
  credit_count_t credit_new;
  credit_count_t credit_new_less;
  credit_count_t [T-1:0] credit_keep;
  credit_count_t [T-1:0] credit_less;
  credit_count_t [T-1:0] credit_d;
  logic [T-1:0][OutSlots:0] credit_above_d;
  reserved_t [T-1:0] reserved_d;
  logic overflow;

  assign credit_sum = CreditSumW'(credit_q[credit_index]) + CreditSumW'(credit_count_i);
  assign credit_sum_less = credit_sum - CreditSumW'(1);
  assign credit_over = (credit_sum > CreditSumW'(CreditMax));
  assign credit_over_less = (credit_sum_less > CreditSumW'(CreditMax));
  assign credit_new = credit_over ? credit_count_t'(CreditMax) : credit_sum[CreditCountW-1:0];
  assign credit_new_less = credit_over_less ? credit_count_t'(CreditMax) :
      credit_sum_less[CreditCountW-1:0];
  assign overflow = credit_take && (sent[credit_index] ? credit_over_less : credit_over);

  // Flags of the transfer's tenant, formed without the adder, because the
  // sum exceeds a small k unless both addends are small. The counter after
  // a handshake is sum - 1, which exceeds k when the sum exceeds k + 1 or
  // is zero (the wrap of the netted counter). The flags of the other tenants
  // come from their flops alone, in the same way.
  localparam int unsigned LowW = 2;
  logic [T-1:0] credit_high;
  logic sum_small;
  logic [LowW:0] sum_low;
  logic [OutSlots+1:0] sum_above;
  logic sum_zero;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      credit_high[t] = (credit_q[t][CreditCountW-1:LowW] != '0);
    end
  end

  assign sum_small = !credit_high[credit_index] && (credit_count_i[CreditW-1:LowW] == '0);
  assign sum_low = (LowW + 1)'(credit_q[credit_index][LowW-1:0]) + (LowW + 1)'(credit_count_i[LowW-1:0]);
  assign sum_zero = sum_small && (sum_low == '0);

  always_comb begin
    for (int unsigned k = 0; k <= OutSlots + 1; k++) begin
      sum_above[k] = !sum_small || (sum_low > (LowW + 1)'(k));
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      credit_keep[t] = credit_q[t];
      credit_less[t] = credit_q[t] - credit_count_t'(1);
      if (credit_take && (credit_index == tenant_idx_t'(t))) begin
        credit_keep[t] = credit_new;
        credit_less[t] = credit_new_less;
      end
      credit_d[t] = sent[t] ? credit_less[t] : credit_keep[t];
      for (int unsigned k = 0; k <= OutSlots; k++) begin
        if (credit_take && (credit_index == tenant_idx_t'(t))) begin
          credit_above_d[t][k] = sent[t] ? (sum_above[k+1] || sum_zero) : sum_above[k];
        end else begin
          credit_above_d[t][k] = sent[t] ?
              ((credit_q[t] > credit_count_t'(k + 1)) || (credit_q[t] == '0)) :
              (credit_q[t] > credit_count_t'(k));
        end
      end
      reserved_d[t] = reserved_q[t] + reserved_t'(pop[t]) - reserved_t'(sent[t]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
      credit_above_q <= '0;
      reserved_q <= '0;
      credit_overflow_o <= 1'b0;
      credit_overflow_tenant_o <= '0;
    end else begin
      credit_q <= credit_d;
      credit_above_q <= credit_above_d;
      reserved_q <= reserved_d;
      credit_overflow_o <= overflow;
      if (overflow) begin
        credit_overflow_tenant_o <= credit_tenant_i;
      end
    end
  end

  assign credits_o = credit_q;

  // Stall while a result waits and every credit is spoken for
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      credit_stall_o[t] = ((front_count_q[t] != '0) || (list_count_q[t] != '0)) && !credit_free[t];
    end
  end

  // Assertions

`ifndef SYNTHESIS
  logic [ListCountW+TenantIdxW:0] listed_sum;

  always_comb begin
    listed_sum = '0;
    for (int unsigned t = 0; t < T; t++) begin
      listed_sum += (ListCountW + TenantIdxW + 1)'(list_count_q[t]);
    end
  end

  `SWL_ASSERT(
      EntriesBalance,
      listed_sum + (ListCountW + TenantIdxW + 1)'(free_count) == (ListCountW + TenantIdxW + 1)'(B))
`endif

  `SWL_ASSERT_HANDSHAKE(ResultHeld, m_result_tvalid_o, m_result_tready_i, m_result_tdata_o)
  `SWL_ASSERT_KNOWN(ResultValidKnown, m_result_tvalid_o)
  `SWL_ASSERT_KNOWN(ResultKnown, m_result_tvalid_o ? m_result_tdata_o : '0)
  `SWL_ASSERT_KNOWN(ArrivalValidKnown, result_valid_i)
  `SWL_ASSERT_KNOWN(CreditValidKnown, credit_valid_i)
  `SWL_ASSERT(EntryFree, append_any |-> alloc_valid)
  `SWL_ASSERT(LandKnown, land_valid_q |-> !$isunknown(land_entry))
  `SWL_ASSERT(SentWithCredit, handshake |-> credit_q[sent_index] != '0)
  `SWL_ASSERT(SentWasReserved, handshake |-> reserved_q[sent_index] != '0)
  `SWL_ASSERT(ReservedFits, pick |-> reserved_q[out_index] < reserved_t'(OutSlots))
  `SWL_ASSERT(NoResultBeforeReady, !ready_i |-> !result_valid_i)
  if (T < MaxTenants) begin : gen_arrival_check
    `SWL_ASSERT(ArrivalInRange, result_valid_i |-> result_i.tenant < tenant_t'(T))
  end
  for (genvar t = 0; t < T; t++) begin : gen_list_check
    `SWL_ASSERT(LandIntoEmpty,
                land_valid_q && land_index_q == tenant_idx_t'(t) |-> !front_full_q[t][land_slot_q])
    `SWL_ASSERT(ReservedCovered, credit_q[t] >= credit_count_t'(reserved_q[t]))
    `SWL_ASSERT(CreditFlagMatches, credit_free[t] == (credit_q[t] > credit_count_t'(reserved_q[t])))
  end

endmodule
