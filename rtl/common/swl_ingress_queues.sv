// Per-tenant ingress queues of the admission units. Each tenant has its own
// flop FIFO, and its space bit is set while the queue could still take two
// more requests, so a source that watches the bits can stop in time.
module swl_ingress_queues #(
    parameter  int unsigned Tenants = 4,
    parameter  int unsigned Depth   = 4,
    parameter  int unsigned Width   = 8,
    localparam int unsigned CountW  = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Push side, at most one tenant per cycle
    input  logic [Tenants-1:0] push_i,
    input  logic [  Width-1:0] push_data_i,
    output logic [Tenants-1:0] in_ready_o,
    output logic [Tenants-1:0] space_o,

    // Heads
    output logic [Tenants-1:0] valid_o,
    input logic [Tenants-1:0] pop_i,
    output logic [Tenants-1:0][Width-1:0] head_o
);

  `include "swl_assert.svh"

  logic [Tenants-1:0][CountW-1:0] count;

  for (genvar t = 0; t < Tenants; t++) begin : gen_queue
    swl_fifo #(
        .Depth(Depth),
        .Width(Width)
    ) u_queue (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .in_valid_i(push_i[t]),
        .in_ready_o(in_ready_o[t]),
        .in_data_i(push_data_i),
        .out_valid_o(valid_o[t]),
        .out_ready_i(pop_i[t]),
        .out_data_o(head_o[t]),
        .count_o(count[t])
    );

    assign space_o[t] = (count[t] <= CountW'(Depth - 2));
  end

  // Assertions

  `SWL_ASSERT_ONEHOT0(PushOneHot, push_i)
  `SWL_ASSERT(PushOnlyWithRoom, (push_i & ~in_ready_o) == '0)
  `SWL_ASSERT(PopOnlyQueued, (pop_i & ~valid_o) == '0)

endmodule
