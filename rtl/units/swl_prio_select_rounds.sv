// Round output of priority select. A first round from an arrival goes straight
// to the output register, and a further round takes it only when no arrival
// does. Rounds that cannot leave wait in a small queue, and each queued round
// asks admission for one bubble so that an empty arrival cycle drains it.
module swl_prio_select_rounds
  import swl_lpm_pkg::*;
#(
    parameter  int unsigned Depth  = 16,
    localparam int unsigned PtrW   = $clog2(Depth),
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

  logic out_valid_q;
  round_req_t out_q;
  logic out_free;
  logic load;
  round_req_t load_data;

  round_req_t [Depth-1:0] queue_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic queue_valid;
  logic pop;
  logic push_arrival;
  logic push_next;
  logic [1:0] push_count;
  logic [PtrW-1:0] next_wr_ptr;

  logic [CountW-1:0] owed_q;
  logic [CountW-1:0] owed_d;

  assign out_free = !out_valid_q || round_ready_i;
  assign queue_valid = (count_q != '0);

  // Output selection: arrival, then the oldest queued round, then a new one
  always_comb begin
    load = 1'b0;
    load_data = arrival_i;
    pop = 1'b0;
    push_arrival = 1'b0;
    push_next = 1'b0;
    if (out_free) begin
      if (arrival_valid_i) begin
        load = 1'b1;
        push_next = next_valid_i;
      end else if (queue_valid) begin
        load = 1'b1;
        load_data = queue_q[rd_ptr_q];
        pop = 1'b1;
        push_next = next_valid_i;
      end else if (next_valid_i) begin
        load = 1'b1;
        load_data = next_i;
      end
    end else begin
      push_arrival = arrival_valid_i;
      push_next = next_valid_i;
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

  // Waiting rounds, up to two written per cycle while the output is stalled
  assign push_count = 2'(push_arrival) + 2'(push_next);
  assign next_wr_ptr = wr_ptr_q + PtrW'(push_arrival);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrW'(push_count);
      rd_ptr_q <= rd_ptr_q + PtrW'(pop);
      count_q  <= count_q + CountW'(push_count) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_arrival) begin
      queue_q[wr_ptr_q] <= arrival_i;
    end
    if (push_next) begin
      queue_q[next_wr_ptr] <= next_i;
    end
  end

  // Bubble requests, one per queued round
  assign owed_d = owed_q + CountW'(push_count) - CountW'(hold_req_o);
  assign hold_req_o = (owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_d;
    end
  end

  if (Depth != (1 << PtrW)) begin : gen_depth_check
    $error("round queue depth must be a power of two");
  end

  `SWL_ASSERT_HANDSHAKE(RoundStable, round_valid_o, round_ready_i, round_o)
  `SWL_ASSERT_KNOWN(RoundValidKnown, round_valid_o)
  `SWL_ASSERT_KNOWN(RoundKnown, round_valid_o ? round_o : '0)
  `SWL_ASSERT_KNOWN(HoldKnown, hold_req_o)
  `SWL_ASSERT(RoundNotEmpty, round_valid_o |-> round_o.slots != '0)
  `SWL_ASSERT(QueueNoOverflow, count_q + CountW'(push_count) - CountW'(pop) <= CountW'(Depth))
  `SWL_ASSERT(OwedInRange, owed_q <= count_q + CountW'(1))
  `SWL_ASSERT(ArrivalNotLost, arrival_valid_i |-> load || push_arrival)
  `SWL_ASSERT(NextNotLost, next_valid_i |-> load || push_next)

endmodule
