// Round output of priority select. A first round from an arrival goes straight
// to the output register, and a further round takes it when no arrival does.
// Arrivals that meet a stalled output wait in a small queue, and admission is
// held off before that queue can fill. Further rounds wait in a RAM queue with
// room for one round per context, so round_ready may stay low for any time.
module swl_prio_select_rounds
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge,
    parameter int unsigned Depth = 16,
    // Cycles from an admission to its first round at the latest
    parameter int unsigned FrontCycles = 7,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // First round of an arriving lookup
    input logic arrival_valid_i,
    input round_req_t arrival_i,

    // Further round found by outcome processing
    input logic next_valid_i,
    input round_req_t next_i,

    output logic round_valid_o,
    input logic round_ready_i,
    output round_req_t round_o,

    output logic hold_req_o
);

  `include "swl_assert.svh"

  localparam int unsigned C = Cfg.num_ctx;
  localparam int unsigned IdW = $clog2(C);
  localparam int unsigned StoreCountW = $clog2(C + 1);
  localparam int unsigned BufferDepth = 4;
  localparam int unsigned BufferPtrW = $clog2(BufferDepth);
  localparam int unsigned BufferCountW = $clog2(BufferDepth + 1);
  localparam int unsigned RoundW = $bits(round_req_t);

  // A hold pulse stops admission from the next cycle on, and every lookup
  // admitted up to this cycle can still arrive. Holding from this level on
  // leaves room for all of them.
  localparam int unsigned HoldLevel = Depth - FrontCycles - 1;

  logic out_valid_q;
  round_req_t out_q;
  logic out_free;
  logic load;
  round_req_t load_data;

  logic arrival_push;
  logic arrival_in_ready;
  logic arrival_queued;
  logic arrival_pop;
  round_req_t arrival_head;
  logic [CountW-1:0] arrival_count;

  logic next_push;
  round_req_t [BufferDepth-1:0] buffer_q;
  logic [BufferCountW-1:0] buffer_count_q;
  logic buffer_valid;
  logic buffer_pop;
  round_req_t buffer_head;

  logic [IdW-1:0] store_wr_ptr_q;
  logic [IdW-1:0] store_rd_ptr_q;
  logic [StoreCountW-1:0] store_count_q;
  logic store_read_q;
  logic store_write;
  logic store_read;
  logic store_bypass;
  logic store_idle;
  logic [RoundW-1:0] store_rdata;

  assign out_free   = !out_valid_q || round_ready_i;
  assign store_idle = (store_count_q == '0) && !store_read_q && !buffer_valid;

  // Output selection: an arrival, then a waiting arrival, then a further
  // round in the order found
  always_comb begin
    load = 1'b0;
    load_data = arrival_i;
    arrival_push = 1'b0;
    arrival_pop = 1'b0;
    buffer_pop = 1'b0;
    next_push = next_valid_i;
    if (out_free && arrival_valid_i) begin
      load = 1'b1;
    end else if (out_free && arrival_queued) begin
      load = 1'b1;
      load_data = arrival_head;
      arrival_pop = 1'b1;
    end else if (out_free && buffer_valid) begin
      load = 1'b1;
      load_data = buffer_head;
      buffer_pop = 1'b1;
    end else if (out_free && next_valid_i && store_idle) begin
      load = 1'b1;
      load_data = next_i;
      next_push = 1'b0;
    end else begin
      arrival_push = arrival_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q <= load_data;
    end
  end

  assign round_valid_o = out_valid_q;
  assign round_o = out_q;

  // Waiting arrivals
  swl_fifo #(
      .Depth(Depth),
      .Width(RoundW)
  ) u_arrivals (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(arrival_push),
      .in_ready_o(arrival_in_ready),
      .in_data_i(arrival_i),
      .out_valid_o(arrival_queued),
      .out_ready_i(arrival_pop),
      .out_data_o(arrival_head),
      .count_o(arrival_count)
  );

  // Waiting further rounds. A context has at most one round waiting, so the
  // RAM never fills. The four-entry buffer in front of it takes the RAM read and a round
  // that finds the RAM empty in the same cycle. Reads run ahead so that the
  // buffer is never empty while the RAM holds rounds, because a bubble that
  // found nothing to send would be lost.
  logic [BufferCountW:0] buffer_after_pop;

  assign buffer_after_pop = (BufferCountW + 1)'(buffer_count_q) - (BufferCountW + 1)'(buffer_pop) +
      (BufferCountW + 1)'(store_read_q);
  assign store_bypass = next_push && (store_count_q == '0) &&
      ((BufferCountW + 1)'(buffer_count_q) + (BufferCountW + 1)'(store_read_q) <
       (BufferCountW + 1)'(BufferDepth));
  assign store_write = next_push && !store_bypass;
  assign store_read = (store_count_q != '0) &&
      (buffer_after_pop < (BufferCountW + 1)'(BufferDepth));

  swl_ram_1r1w #(
      .Depth(C),
      .Width(RoundW)
  ) u_store (
      .clk_i(clk_i),
      .we_i(store_write),
      .waddr_i(store_wr_ptr_q),
      .wdata_i(next_i),
      .re_i(store_read),
      .raddr_i(store_rd_ptr_q),
      .rdata_o(store_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_wr_ptr_q <= '0;
      store_rd_ptr_q <= '0;
      store_count_q  <= '0;
      store_read_q   <= 1'b0;
    end else begin
      store_wr_ptr_q <= store_wr_ptr_q + IdW'(store_write);
      store_rd_ptr_q <= store_rd_ptr_q + IdW'(store_read);
      store_count_q  <= store_count_q + StoreCountW'(store_write) - StoreCountW'(store_read);
      store_read_q   <= store_read;
    end
  end

  // Buffer, a ring so that a pop moves only the read pointer. The RAM data is
  // older than a bypassed round.
  logic [BufferPtrW-1:0] buffer_rd_q;
  logic [BufferPtrW-1:0] buffer_wr_q;
  logic [BufferPtrW-1:0] bypass_slot;

  assign bypass_slot = buffer_wr_q + BufferPtrW'(store_read_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_count_q <= '0;
      buffer_rd_q <= '0;
      buffer_wr_q <= '0;
    end else begin
      buffer_count_q <= BufferCountW'(buffer_after_pop + (BufferCountW + 1)'(store_bypass));
      buffer_rd_q <= buffer_rd_q + BufferPtrW'(buffer_pop);
      buffer_wr_q <= bypass_slot + BufferPtrW'(store_bypass);
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_read_q) begin
      buffer_q[buffer_wr_q] <= round_req_t'(store_rdata);
    end
    if (store_bypass) begin
      buffer_q[bypass_slot] <= next_i;
    end
  end

  assign buffer_valid = (buffer_count_q != '0);
  assign buffer_head  = buffer_q[buffer_rd_q];

  // Bubble requests. Every waiting round asks for one, and while the arrival
  // queue is at the hold level we ask in every cycle to keep admission
  // stopped. The owed count waits meanwhile.
  localparam int unsigned OwedW = StoreCountW + 1;

  logic [OwedW-1:0] owed_q;
  logic hold_level;
  logic owed_paid;

  assign hold_level = (arrival_count >= CountW'(HoldLevel));
  assign owed_paid  = !hold_level && (owed_q != '0);
  assign hold_req_o = hold_level || (owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OwedW'(arrival_push) + OwedW'(next_push) - OwedW'(owed_paid);
    end
  end

  if (HoldLevel < 1 || HoldLevel >= Depth) begin : gen_depth_check
    $error("round queue too shallow for the front pipeline");
  end

  `SWL_ASSERT_HANDSHAKE(RoundStable, round_valid_o, round_ready_i, round_o)
  `SWL_ASSERT_KNOWN(RoundValidKnown, round_valid_o)
  `SWL_ASSERT_KNOWN(RoundKnown, round_valid_o ? round_o : '0)
  `SWL_ASSERT_KNOWN(HoldKnown, hold_req_o)
  `SWL_ASSERT(RoundNotEmpty, round_valid_o |-> round_o.slots != '0)
  `SWL_ASSERT(ArrivalQueueNoOverflow, arrival_push |-> arrival_in_ready)
  `SWL_ASSERT(
      BufferNoOverflow,
      buffer_after_pop + (BufferCountW + 1)'(store_bypass) <= (BufferCountW + 1)'(BufferDepth))
  `SWL_ASSERT(BufferReadyForBubble, (store_count_q != '0) || store_read_q |-> buffer_count_q != '0)
  `SWL_ASSERT(StoreNoOverflow, store_write |-> store_count_q < StoreCountW'(C))
  `SWL_ASSERT(StoreReadKnown, store_read_q |-> !$isunknown(store_rdata))
  `SWL_ASSERT(OwedNeverSaturates, owed_q < {OwedW{1'b1}} - OwedW'(1))
  `SWL_ASSERT(ArrivalNotLost, arrival_valid_i |-> load || arrival_push)
  `SWL_ASSERT(NextNotLost, next_valid_i |-> load || next_push)

endmodule
