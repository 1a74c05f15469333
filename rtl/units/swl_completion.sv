// Result completion. Every admitted context is appended to its tenant's order
// list, and its decision is turned into a result (with the default route of
// the lookup's bank for a miss) and kept until the context reaches the head of
// the list. Each cycle we pick one tenant in round-robin order among those
// whose head is decided and which hold a credit, and send its head result on
// the result stream in admission order. A head picked in the cycle after its
// decision goes straight to the output register, ahead of results of other
// tenants that wait there.
module swl_completion
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,

    // Order list append at admission
    input logic adm_valid_i,
    input lookup_t adm_i,

    input logic decision_valid_i,
    input decision_t decision_i,

    input logic [T-1:0][1:0][1:0] default_valid_i,
    input nexthop_t [T-1:0][1:0][1:0] default_nexthop_i,

    // Result credits
    input logic credit_valid_i,
    output logic credit_ready_o,
    input tenant_t credit_tenant_i,
    input logic [CreditW-1:0] credit_count_i,

    // Result stream
    output logic m_result_tvalid_o,
    input logic m_result_tready_i,
    output result_t m_result_tdata_o,

    output logic sent_valid_o,
    output ctx_t sent_ctx_o,

    output err_event_t credit_overflow_o,

    // Per tenant: the order list holds a lookup, to admission's early turns
    output logic [T-1:0] listed_o,

    // Per tenant: the head result is decided and no credit is left
    output logic [T-1:0] credit_stall_o
);

  `include "swl_assert.svh"

  localparam int unsigned C = Cfg.num_ctx;
  localparam int unsigned IdW = $clog2(C);
  localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned CreditMax = (1 << CreditCountW) - 1;
  localparam int unsigned CreditSumW = CreditCountW + 1;

  // Results chosen and not yet sent live in the read stage, the spare FIFO
  // and the output register, so a tenant has at most three reserved credits.
  localparam int unsigned OutSlots = 3;
  localparam int unsigned SpareDepth = 2;
  localparam int unsigned SpareCountW = $clog2(SpareDepth + 1);
  localparam int unsigned ReservedW = $clog2(OutSlots + 1);
  localparam int unsigned ColumnW = CtxColumnW;
  localparam int unsigned Columns = 1 << ColumnW;
  localparam int unsigned Rows = C / Columns;
  localparam int unsigned RowW = $clog2(Rows);

  typedef logic [IdW-1:0] id_t;
  typedef logic [TenantIdxW-1:0] tenant_idx_t;
  typedef logic [CreditCountW-1:0] credit_t;
  typedef logic [ReservedW-1:0] reserved_t;

  typedef struct packed {
    tag_t tag;
    tenant_t tenant;
    family_e family;
    logic bank;
  } admitted_t;

  typedef struct packed {
    tag_t tag;
    tenant_t tenant;
    family_e family;
    logic default_valid;
    nexthop_t default_nexthop;
  } info_t;

  typedef struct packed {
    id_t ctx;
    result_t result;
  } out_entry_t;

  // Admissions are registered as they enter, so that the admitted context
  // number drives only this copy, and a lookup is appended one cycle after
  // its broadcast. Its decision comes many cycles later.
  logic append_valid;
  id_t adm_id;
  id_t decision_id;
  tenant_idx_t adm_index;
  admitted_t adm_info;
  info_t info;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      append_valid <= 1'b0;
    end else begin
      append_valid <= adm_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (adm_valid_i) begin
      adm_id <= adm_i.ctx[IdW-1:0];
      adm_index <= adm_i.tenant[TenantIdxW-1:0];
      adm_info.tag <= adm_i.tag;
      adm_info.tenant <= adm_i.tenant;
      adm_info.family <= adm_i.family;
      adm_info.bank <= adm_i.bank;
    end
  end

  assign decision_id = decision_i.ctx[IdW-1:0];

  // Lookup information, written at append and read with the decision. The
  // default route of the lookup's bank is looked up here rather than at the
  // decision, which leaves the RAM output a short path. A bank in use cannot
  // be written, so the route is the one in force at the decision.
  info_t append_info;

  always_comb begin
    append_info.tag = adm_info.tag;
    append_info.tenant = adm_info.tenant;
    append_info.family = adm_info.family;
    append_info.default_valid = 1'b0;
    append_info.default_nexthop = '0;
    for (int unsigned t = 0; t < T; t++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned f = 0; f < 2; f++) begin
          if ((adm_index == tenant_idx_t'(t)) && (adm_info.bank == b[0]) &&
              (adm_info.family == family_e'(f))) begin
            append_info.default_valid |= default_valid_i[t][b][f];
            append_info.default_nexthop |= default_nexthop_i[t][b][f];
          end
        end
      end
    end
  end

  swl_ram_1r1w #(
      .Depth(C),
      .Width($bits(info_t))
  ) u_info_ram (
      .clk_i(clk_i),
      .we_i(append_valid),
      .waddr_i(adm_id),
      .wdata_i(append_info),
      .re_i(decision_valid_i),
      .raddr_i(decision_id),
      .rdata_o(info)
  );

  // Result forming

  logic decision_valid_q;
  decision_t decision_q;
  id_t decision_id_q;
  result_t result_wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_valid_q <= 1'b0;
    end else begin
      decision_valid_q <= decision_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decision_valid_i) begin
      decision_q <= decision_i;
    end
  end

  assign decision_id_q = decision_q.ctx[IdW-1:0];

  always_comb begin
    result_wdata = '0;
    result_wdata.tag = info.tag;
    result_wdata.tenant = info.tenant;
    result_wdata.family = info.family;
    unique case (decision_q.status)
      StatusHit: begin
        result_wdata.status  = StatusHit;
        result_wdata.length  = decision_q.length;
        result_wdata.nexthop = decision_q.nexthop;
      end
      StatusError: begin
        result_wdata.status = StatusError;
      end
      default: begin
        if (info.default_valid) begin
          result_wdata.status  = StatusDefault;
          result_wdata.nexthop = info.default_nexthop;
        end else begin
          result_wdata.status = StatusMiss;
        end
      end
    endcase
  end

  // Decided flags, read only when a refill brings a context up to next. Both
  // writes land one cycle late from a registered row and column decode, so
  // that no flop drives all the flags, and the refill bypasses a decision that
  // has not landed yet. An admission lands long before its refill.
  logic [C-1:0] decided_q;
  logic [Rows-1:0] clear_row_q;
  logic [Columns-1:0] clear_column_q;
  logic [Rows-1:0] set_row_q;
  logic [Columns-1:0] set_column_q;
  logic set_valid_q;
  id_t set_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_row_q <= '0;
      clear_column_q <= '0;
      set_row_q <= '0;
      set_column_q <= '0;
      set_valid_q <= 1'b0;
      set_id_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Rows; r++) begin
        clear_row_q[r] <= append_valid && (adm_id[IdW-1:ColumnW] == RowW'(r));
        set_row_q[r]   <= decision_valid_i && (decision_id[IdW-1:ColumnW] == RowW'(r));
      end
      for (int unsigned c = 0; c < Columns; c++) begin
        clear_column_q[c] <= (adm_id[ColumnW-1:0] == ColumnW'(c));
        set_column_q[c]   <= (decision_id[ColumnW-1:0] == ColumnW'(c));
      end
      set_valid_q <= decision_valid_i;
      set_id_q <= decision_id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Rows; r++) begin
        for (int unsigned c = 0; c < Columns; c++) begin
          if (set_row_q[r] && set_column_q[c]) begin
            decided_q[r*Columns+c] <= 1'b1;
          end else if (clear_row_q[r] && clear_column_q[c]) begin
            decided_q[r*Columns+c] <= 1'b0;
          end
        end
      end
    end
  end

  // Order lists. Each tenant keeps its head and the entry after it in flops,
  // each with its decided flag, and the links behind them sit in a RAM. A pop
  // reads the link of the new head, and the tenant's next entry is taken from
  // the read data one cycle later, so a tenant can be picked again in that
  // cycle.
  logic [T-1:0] head_valid_q;
  logic [T-1:0] head_done_q;
  id_t [T-1:0] head_q;
  logic [T-1:0] next_valid_q;
  logic [T-1:0] next_done_q;
  id_t [T-1:0] next_q;
  id_t [T-1:0] tail_q;
  logic [T-1:0] head_valid_d;
  logic [T-1:0] head_done_d;
  id_t [T-1:0] head_d;
  logic [T-1:0] next_valid_d;
  logic [T-1:0] next_done_d;
  id_t [T-1:0] next_d;
  id_t [T-1:0] tail_d;
  logic refill_valid_q;
  tenant_idx_t refill_tenant_q;
  logic refill_valid_d;
  tenant_idx_t refill_tenant_d;
  id_t [T-1:0] next_now;
  logic [T-1:0] next_done_now;
  id_t link_rdata;
  logic refill_done;
  logic link_write;
  logic link_read;

  assign refill_done = ctx_flag_read(
      MaxCtx'(decided_q), ctx_t'(link_rdata)
  ) || (set_valid_q && (set_id_q == link_rdata)) ||
      (decision_valid_i && (decision_id == link_rdata));

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      if (refill_valid_q && (refill_tenant_q == tenant_idx_t'(t))) begin
        next_now[t] = link_rdata;
        next_done_now[t] = refill_done;
      end else begin
        next_now[t] = next_q[t];
        next_done_now[t] = next_done_q[t] || (decision_valid_i && (decision_id == next_q[t]));
      end
    end
  end

  assign link_write = append_valid && head_valid_q[adm_index];

  // Tenant choice. A tenant whose list was empty when its lookup was appended
  // is marked and picked ahead of the round robin once. The round robin sees
  // only the unmarked ready tenants, so that after a marked pick the next one
  // goes to an unmarked tenant whenever one is ready. Readiness comes from
  // flops only, the credit part from flags that tell whether the counter
  // exceeds each possible reserved count.

  credit_t [T-1:0] credit_q;
  reserved_t [T-1:0] reserved_q;
  logic [T-1:0][OutSlots:0] credit_above_q;
  logic [T-1:0] ready;
  logic [T-1:0] plain_ready;
  logic grant_valid;
  logic [T-1:0] grant;
  tenant_idx_t grant_index;
  logic [T-1:0] rr_grant;
  tenant_idx_t rr_index;
  logic [T-1:0] early_q;
  logic [T-1:0] early_d;
  logic early_last_q;
  logic [T-1:0] early_ready;
  logic early_valid;
  logic plain_valid;
  logic [T-1:0] early_grant;
  tenant_idx_t early_index;
  logic use_early;
  logic room;
  logic pick;
  logic [T-1:0] pop;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      ready[t] = head_valid_q[t] && head_done_q[t] && credit_above_q[t][reserved_q[t]];
    end
  end

  assign early_ready = ready & early_q;
  assign plain_ready = ready & ~early_q;
  assign use_early = early_valid && !(early_last_q && plain_valid);
  assign grant = use_early ? early_grant : rr_grant;
  assign grant_index = use_early ? early_index : rr_index;
  assign grant_valid = early_valid || plain_valid;
  assign pick = grant_valid && room;
  assign pop = pick ? grant : '0;

  swl_rr_arb #(
      .N(T)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(plain_ready),
      .advance_i(pick && !use_early),
      .gnt_valid_o(plain_valid),
      .gnt_o(rr_grant),
      .gnt_idx_o(rr_index)
  );

  swl_rr_arb #(
      .N(T)
  ) u_early_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(early_ready),
      .advance_i(pick && use_early),
      .gnt_valid_o(early_valid),
      .gnt_o(early_grant),
      .gnt_idx_o(early_index)
  );

  always_comb begin
    early_d = early_q;
    for (int unsigned t = 0; t < T; t++) begin
      if (append_valid && (adm_index == tenant_idx_t'(t)) && !head_valid_q[t]) begin
        early_d[t] = 1'b1;
      end
      if (pop[t]) begin
        early_d[t] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= '0;
      early_last_q <= 1'b0;
    end else begin
      early_q <= early_d;
      if (pick) begin
        early_last_q <= ((grant & early_q) != '0);
      end
    end
  end

  // List update. Every tenant forms its state after a pop and without one
  // before the grant is known, and the grant only selects. The RAM addresses
  // are taken from the granted tenant by an AND-OR over the grant bits.
  logic [T-1:0] next_last;
  logic [T-1:0] link_wanted;
  id_t pick_head;
  id_t pick_next;

  always_comb begin
    pick_head = '0;
    pick_next = '0;
    for (int unsigned t = 0; t < T; t++) begin
      next_last[t]   = (next_now[t] == tail_q[t]);
      link_wanted[t] = next_valid_q[t] && !next_last[t];
      if (grant[t]) begin
        pick_head |= head_q[t];
        pick_next |= next_now[t];
      end
    end
  end

  assign link_read = ((pop & link_wanted) != '0);

  // The RAM is read whenever some tenant has a link to fetch, which keeps the
  // grant off the read enable. Only a read by a pop is used.
  logic link_fetch;

  assign link_fetch = (link_wanted != '0);

  swl_ram_1r1w #(
      .Depth(C),
      .Width(IdW)
  ) u_link_ram (
      .clk_i(clk_i),
      .we_i(link_write),
      .waddr_i(tail_q[adm_index]),
      .wdata_i(adm_id),
      .re_i(link_fetch),
      .raddr_i(pick_next),
      .rdata_o(link_rdata)
  );

  always_comb begin
    head_valid_d = head_valid_q;
    head_done_d = head_done_q;
    head_d = head_q;
    next_valid_d = next_valid_q;
    next_done_d = next_done_now;
    next_d = next_now;
    tail_d = tail_q;
    refill_valid_d = link_read;
    refill_tenant_d = grant_index;

    for (int unsigned t = 0; t < T; t++) begin
      logic append;

      append = append_valid && (adm_index == tenant_idx_t'(t));

      if (decision_valid_i && head_valid_q[t] && (decision_id == head_q[t])) begin
        head_done_d[t] = 1'b1;
      end

      if (pop[t]) begin
        if (next_valid_q[t]) begin
          head_d[t] = next_now[t];
          head_done_d[t] = next_done_now[t];
          if (next_last[t]) begin
            next_valid_d[t] = append;
            next_done_d[t] = 1'b0;
            next_d[t] = adm_id;
          end
        end else begin
          head_valid_d[t] = append;
          head_done_d[t] = 1'b0;
          head_d[t] = adm_id;
        end
      end else if (append) begin
        if (!head_valid_q[t]) begin
          head_valid_d[t] = 1'b1;
          head_done_d[t] = 1'b0;
          head_d[t] = adm_id;
        end else if (!next_valid_q[t]) begin
          next_valid_d[t] = 1'b1;
          next_done_d[t] = 1'b0;
          next_d[t] = adm_id;
        end
      end

      if (append) begin
        tail_d[t] = adm_id;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      head_done_q <= '0;
      head_q <= '0;
      next_valid_q <= '0;
      next_done_q <= '0;
      next_q <= '0;
      tail_q <= '0;
      refill_valid_q <= 1'b0;
      refill_tenant_q <= '0;
    end else begin
      head_valid_q <= head_valid_d;
      head_done_q <= head_done_d;
      head_q <= head_d;
      next_valid_q <= next_valid_d;
      next_done_q <= next_done_d;
      next_q <= next_d;
      tail_q <= tail_d;
      refill_valid_q <= refill_valid_d;
      refill_tenant_q <= refill_tenant_d;
    end
  end

  // Result read. A result written in the cycle of its read is taken from the
  // write port, because the RAM returns unknown data for that case.
  result_t result_rdata;
  logic read_valid_q;
  id_t read_id_q;
  logic read_bypass_q;
  result_t bypass_result_q;
  out_entry_t read_entry;
  logic pick_decided;
  logic direct;
  logic [T-1:0] direct_free;

  swl_ram_1r1w #(
      .Depth(C),
      .Width($bits(result_t))
  ) u_result_ram (
      .clk_i(clk_i),
      .we_i(decision_valid_q),
      .waddr_i(decision_id_q),
      .wdata_i(result_wdata),
      .re_i(pick),
      .raddr_i(pick_head),
      .rdata_o(result_rdata)
  );

  assign pick_decided = decision_valid_q && (decision_id_q == pick_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pick && !direct;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick) begin
      read_id_q <= pick_head;
      read_bypass_q <= pick_decided;
      bypass_result_q <= result_wdata;
    end
  end

  assign read_entry.ctx = read_id_q;
  assign read_entry.result = read_bypass_q ? bypass_result_q : result_rdata;

  // Output register with a spare FIFO behind it

  logic out_valid_q;
  out_entry_t out_q;
  logic handshake;
  logic out_free;
  logic spare_valid;
  out_entry_t spare_head;
  logic [SpareCountW-1:0] spare_count;
  logic spare_push;
  logic spare_in_ready;
  logic spare_pop;
  logic read_to_out;
  logic [SpareCountW:0] occupancy;

  assign handshake = out_valid_q && m_result_tready_i;
  assign out_free = !out_valid_q || handshake;

  // Straight to the output register, skipping the read stage, when the pick
  // is the result formed in this cycle. Only results of one tenant must keep
  // their order, so it may pass those of others, which then wait in the
  // spare FIFO. The pick's room check leaves space for them.
  assign direct = pick && pick_decided && out_free && direct_free[grant_index];
  assign spare_pop = out_free && spare_valid && !direct;
  assign read_to_out = out_free && !spare_valid && read_valid_q && !direct;
  assign spare_push = read_valid_q && !read_to_out;
  assign occupancy = (SpareCountW + 1)'(out_valid_q) + (SpareCountW + 1)'(spare_count) +
      (SpareCountW + 1)'(read_valid_q);
  assign room = (occupancy < (SpareCountW + 1)'(OutSlots));

  swl_fifo #(
      .Depth(SpareDepth),
      .Width($bits(out_entry_t))
  ) u_spare (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(spare_push),
      .in_ready_o(spare_in_ready),
      .in_data_i(read_entry),
      .out_valid_o(spare_valid),
      .out_ready_i(spare_pop),
      .out_data_o(spare_head),
      .count_o(spare_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= spare_valid || read_valid_q || direct;
    end
  end

  always_ff @(posedge clk_i) begin
    if (spare_pop) begin
      out_q <= spare_head;
    end else if (read_to_out) begin
      out_q <= read_entry;
    end else if (direct) begin
      out_q.ctx <= decision_id_q;
      out_q.result <= result_wdata;
    end
  end

  assign m_result_tvalid_o = out_valid_q;
  assign m_result_tdata_o = out_q.result;
  assign sent_valid_o = handshake;
  assign sent_ctx_o = ctx_t'(out_q.ctx);
  assign listed_o = head_valid_q;

  // Credits. A counter is checked against the results already chosen for its
  // tenant and taken only at the handshake, so saturation sees the same
  // count as the consumer.
  logic credit_ready_q;
  logic credit_valid_q;
  tenant_t credit_tenant_q;
  logic [CreditW-1:0] credit_count_q;
  logic credit_known;
  logic credit_take;
  tenant_idx_t credit_index;
  tenant_idx_t out_index;
  logic [CreditSumW-1:0] credit_sum;
  credit_t credit_sum_less;
  logic credit_over;
  credit_t credit_new;
  credit_t credit_new_less;
  credit_t [T-1:0] credit_keep;
  credit_t [T-1:0] credit_less;
  logic [T-1:0] sent_tenant;
  credit_t [T-1:0] credit_d;
  reserved_t [T-1:0] reserved_d;
  logic [T-1:0][OutSlots:0] credit_above_d;

  if (T < MaxTenants) begin : gen_credit_check
    assign credit_known = (credit_tenant_q < tenant_t'(T));
  end else begin : gen_no_credit_check
    assign credit_known = 1'b1;
  end

  // Credit transfers are registered on entry and counted one cycle later

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_valid_q <= 1'b0;
    end else begin
      credit_valid_q <= credit_valid_i && credit_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (credit_valid_i && credit_ready_q) begin
      credit_tenant_q <= credit_tenant_i;
      credit_count_q  <= credit_count_i;
    end
  end

  assign credit_ready_o = credit_ready_q;
  assign credit_take = credit_valid_q && credit_known;
  assign credit_index = credit_tenant_q[TenantIdxW-1:0];
  assign out_index = out_q.result.tenant[TenantIdxW-1:0];

  // No earlier result of the tenant is left behind a direct one: nothing in
  // the read stage or the spare FIFO, at most the output register, which
  // leaves in that cycle
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      direct_free[t] = (reserved_q[t] == '0) ||
          ((reserved_q[t] == reserved_t'(1)) && out_valid_q && (out_index == tenant_idx_t'(t)));
    end
  end

  // Every counter is formed with and without a result sent from its tenant,
  // and the handshake only selects, which keeps TREADY and the output tenant
  // off the adders. A registered transfer arrived a cycle before this
  // cycle's handshake, so it saturates first and the handshake then takes
  // one from the saturated value.
  assign credit_sum = CreditSumW'(credit_q[credit_index]) + CreditSumW'(credit_count_q);
  assign credit_sum_less = credit_t'(CreditSumW'(credit_q[credit_index]) +
                                     CreditSumW'(credit_count_q) - CreditSumW'(1));
  assign credit_over = (credit_sum > CreditSumW'(CreditMax));
  assign credit_new = credit_over ? credit_t'(CreditMax) : credit_sum[CreditCountW-1:0];
  assign credit_new_less = credit_over ? credit_t'(CreditMax - 1) : credit_sum_less;

  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      sent_tenant[t] = handshake && (out_index == tenant_idx_t'(t));
      credit_keep[t] = credit_q[t];
      credit_less[t] = credit_q[t] - credit_t'(1);
      if (credit_take && (credit_index == tenant_idx_t'(t))) begin
        credit_keep[t] = credit_new;
        credit_less[t] = credit_new_less;
      end
      credit_d[t] = sent_tenant[t] ? credit_less[t] : credit_keep[t];
    end
  end

  always_comb begin
    reserved_d = reserved_q;
    if (handshake) begin
      reserved_d[out_index] = reserved_q[out_index] - reserved_t'(1);
    end
    for (int unsigned t = 0; t < T; t++) begin
      if (pop[t]) begin
        reserved_d[t] = reserved_d[t] + reserved_t'(1);
      end
    end
  end

  // The flags see the new counter, so a credit can be used in the next cycle
  always_comb begin
    for (int unsigned t = 0; t < T; t++) begin
      for (int unsigned k = 0; k <= OutSlots; k++) begin
        credit_above_d[t][k] = sent_tenant[t] ? (credit_less[t] > credit_t'(k)) :
            (credit_keep[t] > credit_t'(k));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_ready_q <= 1'b0;
      credit_q <= '0;
      credit_above_q <= '0;
      reserved_q <= '0;
      credit_overflow_o <= '0;
    end else begin
      credit_ready_q <= 1'b1;
      credit_q <= credit_d;
      credit_above_q <= credit_above_d;
      reserved_q <= reserved_d;
      credit_overflow_o.valid <= credit_take && credit_over;
      if (credit_take && credit_over) begin
        credit_overflow_o.tenant <= credit_tenant_q;
      end
    end
  end

  // Fields that completion does not use
  logic unused_inputs;

  assign unused_inputs = ^{adm_i.ctx, adm_i.enabled, adm_i.key, decision_i.ctx};

  // Assertions

  `SWL_ASSERT_HANDSHAKE(ResultHeld, m_result_tvalid_o, m_result_tready_i, m_result_tdata_o)
  `SWL_ASSERT_KNOWN(ResultValidKnown, m_result_tvalid_o)
  `SWL_ASSERT_KNOWN(ResultKnown, m_result_tvalid_o ? {out_q.ctx, m_result_tdata_o} : '0)
  `SWL_ASSERT_KNOWN(CreditReadyKnown, credit_ready_o)
  `SWL_ASSERT_KNOWN(DecisionValidKnown, decision_valid_i)
  `SWL_ASSERT_KNOWN(AdmValidKnown, adm_valid_i)
  `SWL_ASSERT(ResultReservedZero, m_result_tvalid_o |-> m_result_tdata_o.reserved == '0)
  `SWL_ASSERT(DecisionStatus, decision_valid_i |-> decision_i.status != StatusMiss)
  `SWL_ASSERT(DecisionNotAdmitted, decision_valid_i && append_valid |-> decision_id != adm_id)
  `SWL_ASSERT(ReadKnown, read_valid_q && !read_bypass_q |-> !$isunknown(result_rdata))
  `SWL_ASSERT(LinkKnown, refill_valid_q |-> !$isunknown(link_rdata))
  `SWL_ASSERT(LinkNotWrittenWhenRead, link_read && link_write |-> pick_next != tail_q[adm_index])
  `SWL_ASSERT(SpareHasRoom, spare_push |-> spare_in_ready)
  `SWL_ASSERT(DirectAlone, direct |-> !spare_pop && !read_to_out)
  `SWL_ASSERT(DirectLeavesRoom, direct && read_valid_q |-> spare_in_ready)
  `SWL_ASSERT(OccupancyInRange, occupancy <= (SpareCountW + 1)'(OutSlots))
  `SWL_ASSERT(SentWithCredit, handshake |-> credit_q[out_index] != '0)
  `SWL_ASSERT(SentWasReserved, handshake |-> reserved_q[out_index] != '0)
  `SWL_ASSERT(ReserveInRange, pick |-> reserved_q[grant_index] < reserved_t'(OutSlots))
  if (T < MaxTenants) begin : gen_adm_check
    `SWL_ASSERT(AdmTenantInRange, adm_valid_i |-> adm_i.tenant < tenant_t'(T))
  end
`ifndef SYNTHESIS
  // Decided flags without the write delay
  logic [C-1:0] sim_decided_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sim_decided_q <= '0;
    end else begin
      if (append_valid) begin
        sim_decided_q[adm_id] <= 1'b0;
      end
      if (decision_valid_i) begin
        sim_decided_q[decision_id] <= 1'b1;
      end
    end
  end

  `SWL_ASSERT(DecisionOnce, decision_valid_i |-> !sim_decided_q[decision_id])
  `SWL_ASSERT(
      RefillDoneMatches,
      refill_valid_q |-> refill_done == (sim_decided_q[link_rdata] || (decision_valid_i && decision_id == link_rdata)))
  for (genvar t = 0; t < T; t++) begin : gen_done_check
    `SWL_ASSERT(HeadDoneMatches, head_valid_q[t] |-> head_done_q[t] == sim_decided_q[head_q[t]])
    `SWL_ASSERT(NextDoneMatches,
                next_valid_q[t] && !(refill_valid_q &&
                refill_tenant_q == tenant_idx_t'(t)) |-> next_done_q[t] == sim_decided_q[next_q[t]])
  end
`endif

  `SWL_ASSERT(EarlyOnlyWithHead, (early_q & ~head_valid_q) == '0)
  `SWL_ASSERT(EarlyNotTwice, pick && use_early && early_last_q |-> (ready & ~early_q) == '0)
  `SWL_ASSERT(PlainPickUnmarked, pick && !use_early |-> (grant & early_q) == '0)
`ifndef SYNTHESIS
  // Two marked tenants are never chosen one after the other while an
  // unmarked tenant is ready
  logic sim_marked_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sim_marked_last_q <= 1'b0;
    end else if (pick) begin
      sim_marked_last_q <= ((grant & early_q) != '0);
    end
  end

  `SWL_ASSERT(MarkedPicksApart,
              pick && ((grant & early_q) != '0) && sim_marked_last_q |-> (ready & ~early_q) == '0)
`endif
  for (genvar t = 0; t < T; t++) begin : gen_list_check
    `SWL_ASSERT(NextNeedsHead, next_valid_q[t] |-> head_valid_q[t])
    `SWL_ASSERT(RefillHasNext,
                refill_valid_q && refill_tenant_q == tenant_idx_t'(t) |-> next_valid_q[t])
    `SWL_ASSERT(ReservedCovered, credit_q[t] >= credit_t'(reserved_q[t]))
    `SWL_ASSERT(CreditFlagMatches,
                credit_above_q[t][reserved_q[t]] == (credit_q[t] > credit_t'(reserved_q[t])))
  end

  // Statistics: head decided with every credit taken
  for (genvar t = 0; t < T; t++) begin : gen_stall
    assign credit_stall_o[t] = head_valid_q[t] && head_done_q[t] &&
        (credit_q[t] == credit_t'(reserved_q[t]));
  end

endmodule
