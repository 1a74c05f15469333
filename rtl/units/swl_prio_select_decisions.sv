// Decision output of priority select. A decision from outcome processing is
// registered straight to the output. Lookups decided at arrival (no candidate
// or disabled) set a pending bit of their context instead, pass a two-entry
// queue and leave in cycles without an outcome decision, so they need no
// queue that could overflow. Pending bits are taken in round-robin order over
// the groups of 32 contexts and within each group, which bounds their wait.
// Under a steady stream of outcome decisions we ask the read tracker to skip
// one R beat for each of them, which opens a free cycle here six cycles later.
module swl_prio_select_decisions
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    localparam int unsigned C = Cfg.num_ctx
) (
    input logic clk_i,
    input logic rst_ni,

    // Decision found by outcome processing
    input logic outcome_valid_i,
    input decision_t outcome_i,

    // Lookup decided at arrival, ERROR or DEFAULT
    input logic arrival_valid_i,
    input ctx_t arrival_ctx_i,
    input logic arrival_error_i,

    output logic decision_valid_o,
    output decision_t decision_o,

    // Hold RREADY low for one cycle
    output logic skip_beat_o
);

  `include "swl_assert.svh"

  localparam int unsigned CtxIdxW = $clog2(C);
  localparam int unsigned GroupW = 32;
  localparam int unsigned Groups = C / GroupW;
  localparam int unsigned GroupIdxW = $clog2(Groups);
  localparam int unsigned BitIdxW = $clog2(GroupW);
  localparam int unsigned ColumnW = 5;
  localparam int unsigned Columns = 1 << ColumnW;
  localparam int unsigned Rows = C / Columns;
  localparam int unsigned RowW = $clog2(Rows);

  typedef logic [CtxIdxW-1:0] ctx_idx_t;

  logic [C-1:0] pending_q;
  logic [C-1:0] pending_d;
  logic [C-1:0] error_q;
  ctx_idx_t arrival_idx;

  logic [Groups-1:0] group_any;
  logic group_valid;
  logic [Groups-1:0] group_gnt;
  logic [GroupIdxW-1:0] group_idx;
  logic [GroupW-1:0] group_bits;
  logic [BitIdxW-1:0] bit_idx;
  ctx_idx_t take_idx;
  logic take;
  logic hold_full;
  logic group_load;

  logic decision_valid_q;
  decision_t decision_q;
  decision_t pending_decision;

  // Pending decisions are taken by the level of this queue, which keeps the
  // late outcome decision off the pending bits
  localparam int unsigned HoldDepth = 2;
  localparam int unsigned HoldCountW = $clog2(HoldDepth + 1);

  decision_t [HoldDepth-1:0] hold_q;
  decision_t [HoldDepth-1:0] hold_d;
  logic [HoldCountW-1:0] hold_count_q;
  logic [HoldCountW-1:0] hold_kept;
  logic hold_pop;

  assign arrival_idx = arrival_ctx_i[CtxIdxW-1:0];

  // Pending arrival decisions. A round robin over the groups of 32 contexts
  // with a pending bit chooses a group into a register, and in the next cycle
  // the first pending context of that group at or after the group's pointer
  // leaves. The bits are read from the group by AND-OR, so no context number
  // selects out of a vector. The register keeps its group while the queue is
  // full, so that no group loses its turn to the outcome decisions. A group
  // can find its last bit taken by then, which costs a cycle.
  logic [Groups-1:0] group_q;
  logic group_valid_q;
  logic [GroupIdxW-1:0] group_idx_q;
  logic [GroupW-1:0] group_errors;
  logic [GroupW-1:0] group_from;
  logic [BitIdxW-1:0] group_pointer;
  logic [GroupW-1:0] take_bit;
  logic take_error;
  logic [Groups-1:0][BitIdxW-1:0] pointer_q;

  // Lowest set bit, by a prefix OR rather than the ripple of a subtraction
  function automatic logic [GroupW-1:0] lowest(logic [GroupW-1:0] vec);
    logic [GroupW-1:0] below;
    below = vec << 1;
    for (int unsigned span = 1; span < GroupW; span = span * 2) begin
      below = below | (below << span);
    end
    return vec & ~below;
  endfunction

  // First set bit at or after the pointer, wrapping round
  function automatic logic [GroupW-1:0] rotate_first(logic [GroupW-1:0] vec,
                                                     logic [GroupW-1:0] from);
    return (|(vec & from)) ? lowest(vec & from) : lowest(vec);
  endfunction

  for (genvar g = 0; g < Groups; g++) begin : gen_group
    assign group_any[g] = |pending_q[g*GroupW+:GroupW];
  end

  assign hold_full  = (hold_count_q == HoldCountW'(HoldDepth));
  assign group_load = !(group_valid_q && hold_full);

  swl_rr_arb #(
      .N(Groups)
  ) u_group_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(group_any),
      .advance_i(group_load),
      .gnt_valid_o(group_valid),
      .gnt_o(group_gnt),
      .gnt_idx_o(group_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      group_valid_q <= 1'b0;
      group_idx_q <= '0;
    end else if (group_load) begin
      group_q <= group_gnt;
      group_valid_q <= group_valid;
      group_idx_q <= group_idx;
    end
  end

  always_comb begin
    group_bits = '0;
    group_errors = '0;
    group_pointer = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      if (group_q[g]) begin
        group_bits |= pending_q[g*GroupW+:GroupW];
        group_errors |= error_q[g*GroupW+:GroupW];
        group_pointer |= pointer_q[g];
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < GroupW; i++) begin
      group_from[i] = (BitIdxW'(i) >= group_pointer);
    end
  end

  assign take_bit = rotate_first(group_bits, group_from);

  always_comb begin
    bit_idx = '0;
    for (int unsigned i = 0; i < GroupW; i++) begin
      if (take_bit[i]) begin
        bit_idx |= BitIdxW'(i);
      end
    end
  end

  assign take_error = ((take_bit & group_errors) != '0);
  assign take_idx = {group_idx_q, bit_idx};
  assign take = group_valid_q && (group_bits != '0) && !hold_full;

  // The pointer moves past the bit taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else begin
      for (int unsigned g = 0; g < Groups; g++) begin
        if (take && group_q[g]) begin
          pointer_q[g] <= bit_idx + BitIdxW'(1);
        end
      end
    end
  end

  // Arrivals land one cycle late from a registered row and column decode,
  // with a copy of the status per row, so that no flop drives every bit.
  logic [Rows-1:0] arrival_row_q;
  logic [Columns-1:0] arrival_column_q;
  logic [Rows-1:0] arrival_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_row_q <= '0;
      arrival_column_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Rows; r++) begin
        arrival_row_q[r] <= arrival_valid_i && (arrival_idx[CtxIdxW-1:ColumnW] == RowW'(r));
      end
      for (int unsigned c = 0; c < Columns; c++) begin
        arrival_column_q[c] <= (arrival_idx[ColumnW-1:0] == ColumnW'(c));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < Rows; r++) begin
      if (arrival_valid_i && (arrival_idx[CtxIdxW-1:ColumnW] == RowW'(r))) begin
        arrival_error_q[r] <= arrival_error_i;
      end
    end
  end

  always_comb begin
    pending_d = pending_q;
    for (int unsigned g = 0; g < Groups; g++) begin
      for (int unsigned i = 0; i < GroupW; i++) begin
        if (take && group_q[g] && take_bit[i]) begin
          pending_d[g*GroupW+i] = 1'b0;
        end
      end
    end
    for (int unsigned r = 0; r < Rows; r++) begin
      for (int unsigned c = 0; c < Columns; c++) begin
        if (arrival_row_q[r] && arrival_column_q[c]) begin
          pending_d[r*Columns+c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned r = 0; r < Rows; r++) begin
      for (int unsigned c = 0; c < Columns; c++) begin
        if (arrival_row_q[r] && arrival_column_q[c]) begin
          error_q[r*Columns+c] <= arrival_error_q[r];
        end
      end
    end
  end

  always_comb begin
    pending_decision = '0;
    pending_decision.ctx = ctx_t'(take_idx);
    pending_decision.status = take_error ? StatusError : StatusDefault;
  end

  // Queue of taken decisions, head in entry 0
  assign hold_pop = (hold_count_q != '0) && !outcome_valid_i;

  always_comb begin
    hold_d = hold_q;
    hold_kept = hold_count_q;
    if (hold_pop) begin
      for (int unsigned i = 0; i + 1 < HoldDepth; i++) begin
        hold_d[i] = hold_q[i+1];
      end
      hold_kept = hold_count_q - HoldCountW'(1);
    end
    if (take) begin
      hold_d[hold_kept] = pending_decision;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      hold_count_q <= '0;
    end else begin
      hold_q <= hold_d;
      hold_count_q <= hold_kept + HoldCountW'(take);
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_valid_q <= 1'b0;
    end else begin
      decision_valid_q <= outcome_valid_i || hold_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (outcome_valid_i) begin
      decision_q <= outcome_i;
    end else if (hold_pop) begin
      decision_q <= hold_q[0];
    end
  end

  assign decision_valid_o = decision_valid_q;
  assign decision_o = decision_q;

  // Beat skips. A request in cycle t keeps RREADY low in t + 2, and the beat
  // not taken then leaves no outcome decision in t + 6 (read tracker beat,
  // compare and resolve stages, outcome flop, then stage 1 here). We ask
  // while more decisions without reads are owed a cycle than there are
  // skips on their way, and only where outcome decisions hold them back. In
  // the large build that is a stream with outcome decisions in at least 12
  // of the last 16 cycles, where we ask on arrival, or a queue blocked for
  // four cycles running. In a sparser stream the gaps come by themselves,
  // and asking there would cost beats that no decision needs. With two
  // beats a bucket stage 1 seldom decides in two cycles running, so there
  // we wait for the queue to be blocked twice in a row. Requests spend
  // tokens of a small bucket, so a burst of such lookups can get its free
  // cycles back to back while the long-run cost stays at a quarter of the R
  // channel. The probe scheduler pays for every beat held back.
  localparam int unsigned SkipTrail = 6;
  localparam int unsigned SkipBurst = 4;
  localparam int unsigned SkipRefill = 4;
  localparam bit DenseAsk = (Cfg.beats_per_bucket == 1);
  localparam int unsigned DenseWindow = 16;
  localparam int unsigned DenseMin = 12;
  localparam int unsigned BlockedRun = DenseAsk ? 4 : 2;
  localparam int unsigned OwedW = CtxIdxW + 1;
  localparam int unsigned ComingW = $clog2(SkipTrail + 1);
  localparam int unsigned TokenW = $clog2(SkipBurst + 1);
  localparam int unsigned RefillW = $clog2(SkipRefill);
  localparam int unsigned DenseW = $clog2(DenseWindow + 1);

  logic [SkipTrail-1:0] skip_trail_q;
  logic skip_d;
  logic [BlockedRun-1:0] hold_blocked_q;
  logic [DenseWindow-1:0] stream_q;
  logic [DenseW-1:0] stream_count;
  logic dense_q;
  logic [OwedW-1:0] owed_q;
  logic [ComingW-1:0] skips_coming;
  logic [TokenW-1:0] tokens_q;
  logic [RefillW-1:0] refill_phase_q;
  logic refill;
  logic held_back;
  logic owed_more;

  always_comb begin
    skips_coming = '0;
    for (int unsigned i = 0; i < SkipTrail; i++) begin
      skips_coming += ComingW'(skip_trail_q[i]);
    end
  end

  always_comb begin
    stream_count = '0;
    for (int unsigned i = 0; i < DenseWindow; i++) begin
      stream_count += DenseW'(stream_q[i]);
    end
  end

  // Both compares come from flops and the arrival only selects
  assign owed_more = arrival_valid_i ? (owed_q >= OwedW'(skips_coming)) :
      (owed_q > OwedW'(skips_coming));
  assign held_back = (&hold_blocked_q) || (DenseAsk && dense_q);
  assign skip_d = (tokens_q != '0) && held_back && owed_more;
  assign refill = (refill_phase_q == '0);

  // The blocked and stream flags are one cycle old, so outcome_valid_i stays
  // off the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_blocked_q <= '0;
      stream_q <= '0;
      dense_q <= 1'b0;
      owed_q <= '0;
      skip_trail_q <= '0;
      tokens_q <= TokenW'(SkipBurst);
      refill_phase_q <= '0;
    end else begin
      hold_blocked_q <= BlockedRun'({hold_blocked_q, (hold_count_q != '0) && outcome_valid_i});
      stream_q <= {stream_q[DenseWindow-2:0], outcome_valid_i};
      dense_q <= (stream_count >= DenseW'(DenseMin));
      owed_q <= owed_q + OwedW'(arrival_valid_i) - OwedW'(hold_pop);
      skip_trail_q <= {skip_trail_q[SkipTrail-2:0], skip_d};
      refill_phase_q <= refill_phase_q + RefillW'(1);
      if (refill && !skip_d && tokens_q != TokenW'(SkipBurst)) begin
        tokens_q <= tokens_q + TokenW'(1);
      end else if (!refill && skip_d) begin
        tokens_q <= tokens_q - TokenW'(1);
      end
    end
  end

  assign skip_beat_o = skip_trail_q[0];

  if (Groups * GroupW != C) begin : gen_size_check
    $error("context count must be a multiple of 32");
  end

  `SWL_ASSERT_KNOWN(DecisionValidKnown, decision_valid_o)
  `SWL_ASSERT_KNOWN(DecisionKnown, decision_valid_o ? decision_o : '0)
  `SWL_ASSERT(ArrivalNotPending, arrival_valid_i |-> !pending_q[arrival_idx])
  `SWL_ASSERT(TakePending, take |-> pending_q[take_idx])
  `SWL_ASSERT(ArrivalNotDeciding,
              arrival_valid_i |-> !outcome_valid_i || outcome_i.ctx != arrival_ctx_i)
  `SWL_ASSERT(HoldInRange, hold_count_q <= HoldCountW'(HoldDepth))
  `SWL_ASSERT(HoldServed, hold_count_q != '0 && !outcome_valid_i |=> decision_valid_o)
  `SWL_ASSERT(GroupChosen, pending_q != '0 |-> group_valid)
  `SWL_ASSERT(GroupKept, group_valid_q && hold_full |=> $stable(group_q) && group_valid_q)
  `SWL_ASSERT_ONEHOT0(TakeOneHot, take_bit)
  `SWL_ASSERT(SkipWhileOwed, skip_d |-> arrival_valid_i || owed_q != '0)
  `SWL_ASSERT(TokensInRange, tokens_q <= TokenW'(SkipBurst))
  `SWL_ASSERT(OwedInRange, owed_q <= OwedW'(C))

`ifndef SYNTHESIS
  // Skips in any window of SkipWindow cycles
  localparam int unsigned SkipWindow = 64;
  localparam int unsigned SkipLimit = SkipBurst + SkipWindow / SkipRefill;
  logic [SkipWindow-1:0] skip_window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_window_q <= '0;
    end else begin
      skip_window_q <= {skip_window_q[SkipWindow-2:0], skip_d};
    end
  end

  `SWL_ASSERT(SkipsWithinWindow, $countones(skip_window_q) <= SkipLimit)

  // Wait bound. A pending context is taken within C + 1 cycles in which the
  // queue has room: its group is loaded at least once in every Groups loads,
  // and the group's pointer passes each of the other 31 bits at most once on
  // the way to it. A per-context counter costs too much in simulation, so a
  // few watchers each follow one pending context at a time, taking the next
  // arrival while they are free.
  localparam int unsigned Watchers = 4;
  localparam int unsigned WaitBound = C;

  logic arrival_valid_q;
  ctx_idx_t arrival_idx_q;
  logic [Watchers-1:0] watch_valid_q;
  ctx_idx_t [Watchers-1:0] watch_idx_q;
  int unsigned watch_wait_q[Watchers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_valid_q <= 1'b0;
      arrival_idx_q <= '0;
      watch_valid_q <= '0;
      watch_idx_q <= '0;
      for (int w = 0; w < Watchers; w++) begin
        watch_wait_q[w] <= 0;
      end
    end else begin
      logic assigned;
      arrival_valid_q <= arrival_valid_i;
      arrival_idx_q   <= arrival_idx;
      assigned = 1'b0;
      for (int w = 0; w < Watchers; w++) begin
        if (watch_valid_q[w] && !pending_q[watch_idx_q[w]]) begin
          watch_valid_q[w] <= 1'b0;
        end else if (watch_valid_q[w] && !hold_full && !(take && take_idx == watch_idx_q[w])) begin
          watch_wait_q[w] <= watch_wait_q[w] + 1;
        end else if (!watch_valid_q[w] && arrival_valid_q && !assigned) begin
          watch_valid_q[w] <= 1'b1;
          watch_idx_q[w]   <= arrival_idx_q;
          watch_wait_q[w]  <= 0;
          assigned = 1'b1;
        end
      end
    end
  end

  for (genvar w = 0; w < Watchers; w++) begin : gen_watch
    `SWL_ASSERT(PendingTakenInTime, watch_valid_q[w] |-> watch_wait_q[w] <= WaitBound)
    `SWL_ASSERT(WatchedPending,
                watch_valid_q[w] && !$past(watch_valid_q[w]) |-> pending_q[watch_idx_q[w]])
  end
`endif

endmodule
