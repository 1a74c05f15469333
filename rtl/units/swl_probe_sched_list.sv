// Per-tenant linked lists of the probe scheduler. Each list keeps its first
// two elements (head and next) in flops and the rest in a link RAM, where the
// entry at an element's address holds its successor's identifier and
// payload. Popping a head promotes next and reads the successor of the new
// head in the same cycle, so a list can pop on consecutive cycles.
module swl_probe_sched_list #(
    parameter int unsigned NumLists = 16,
    parameter int unsigned Depth = 512,
    parameter int unsigned PayloadW = 8,
    localparam int unsigned IdW = $clog2(Depth),
    localparam int unsigned ListW = (NumLists > 1) ? $clog2(NumLists) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Append at the tail
    input logic append_valid_i,
    input logic [ListW-1:0] append_list_i,
    input logic [IdW-1:0] append_id_i,
    input logic [PayloadW-1:0] append_payload_i,

    // Pop or rewrite the head, at most one list per cycle
    input logic [NumLists-1:0] pop_i,
    input logic [NumLists-1:0] edit_i,
    input logic [NumLists-1:0][PayloadW-1:0] edit_payload_i,

    output logic [NumLists-1:0] head_valid_o,
    output logic [NumLists-1:0][IdW-1:0] head_id_o,
    output logic [NumLists-1:0][PayloadW-1:0] head_payload_o
);

  `include "swl_assert.svh"

  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    logic [IdW-1:0] id;
    logic [PayloadW-1:0] payload;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  // List state
  logic [NumLists-1:0] head_valid_q;
  logic [NumLists-1:0] head_valid_d;
  entry_t [NumLists-1:0] head_q;
  entry_t [NumLists-1:0] head_d;
  logic [NumLists-1:0] next_valid_q;
  logic [NumLists-1:0] next_valid_d;
  entry_t [NumLists-1:0] next_q;
  entry_t [NumLists-1:0] next_d;
  logic [NumLists-1:0][CountW-1:0] pending_q;
  logic [NumLists-1:0][CountW-1:0] pending_d;
  logic [NumLists-1:0][IdW-1:0] tail_q;
  logic [NumLists-1:0][IdW-1:0] tail_d;

  // Link RAM traffic
  logic [NumLists-1:0] land_q;
  logic [NumLists-1:0] refill;
  logic [NumLists-1:0] to_ram;
  logic [NumLists-1:0] append_here;
  entry_t append_entry;
  entry_t land_entry;
  logic ram_we;
  logic [IdW-1:0] ram_waddr;
  logic ram_re;
  logic [IdW-1:0] ram_raddr;
  logic [EntryW-1:0] ram_rdata;

  assign append_entry = '{id: append_id_i, payload: append_payload_i};
  assign land_entry   = entry_t'(ram_rdata);

  for (genvar l = 0; l < NumLists; l++) begin : gen_append_sel
    assign append_here[l] = append_valid_i && (append_list_i == ListW'(l));
  end

  // Next state of each list, formed both for a pop and for no pop, so that
  // the pop, which comes late from the grant, only selects. Element data is
  // left as it is where its valid bit is clear.
  always_comb begin
    ram_raddr = '0;
    for (int l = 0; l < NumLists; l++) begin
      entry_t promote;
      logic   promote_valid;
      logic   more;
      entry_t kept_head;
      logic   kept_next_valid;
      entry_t kept_next;
      logic   kept_to_ram;
      logic   popped_head_valid;
      entry_t popped_head;
      logic   popped_next_valid;
      logic   popped_refill;

      promote_valid = next_valid_q[l] || land_q[l];
      promote = next_valid_q[l] ? next_q[l] : land_entry;
      more = (pending_q[l] != '0);

      // No pop: an edit, a landing successor or an append
      kept_head = head_q[l];
      if (!head_valid_q[l]) begin
        kept_head = append_entry;
      end else if (edit_i[l]) begin
        kept_head.payload = edit_payload_i[l];
      end
      kept_next_valid = promote_valid || (append_here[l] && head_valid_q[l]);
      if (land_q[l]) begin
        kept_next = land_entry;
      end else if (next_valid_q[l]) begin
        kept_next = next_q[l];
      end else begin
        kept_next = append_entry;
      end
      kept_to_ram = append_here[l] && head_valid_q[l] && promote_valid;

      // Pop: the successor moves up, and the one behind it is read from the
      // RAM, where an append then goes too
      popped_head_valid = promote_valid || append_here[l];
      popped_head = promote_valid ? promote : append_entry;
      popped_refill = promote_valid && more;
      popped_next_valid = promote_valid && !more && append_here[l];

      head_valid_d[l] = pop_i[l] ? popped_head_valid : (head_valid_q[l] || append_here[l]);
      head_d[l] = pop_i[l] ? popped_head : kept_head;
      next_valid_d[l] = pop_i[l] ? popped_next_valid : kept_next_valid;
      next_d[l] = pop_i[l] ? append_entry : kept_next;
      refill[l] = pop_i[l] && popped_refill;
      to_ram[l] = pop_i[l] ? (popped_refill && append_here[l]) : kept_to_ram;
      pending_d[l] = pop_i[l] ? (pending_q[l] - CountW'(popped_refill && !append_here[l])) :
          (pending_q[l] + CountW'(kept_to_ram));
      if (refill[l]) begin
        ram_raddr = ram_raddr | promote.id;
      end
      tail_d[l] = append_here[l] ? append_id_i : tail_q[l];
    end
  end

  assign ram_re = |refill;
  assign ram_we = |to_ram;
  assign ram_waddr = tail_q[append_list_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      next_valid_q <= '0;
      pending_q <= '0;
      land_q <= '0;
    end else begin
      head_valid_q <= head_valid_d;
      next_valid_q <= next_valid_d;
      pending_q <= pending_d;
      land_q <= refill;
    end
  end

  // Element storage, qualified by the valid bits and counts above
  always_ff @(posedge clk_i) begin
    head_q <= head_d;
    next_q <= next_d;
    tail_q <= tail_d;
  end

  swl_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryW)
  ) u_link (
      .clk_i(clk_i),
      .we_i(ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(EntryW'(append_entry)),
      .re_i(ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  for (genvar l = 0; l < NumLists; l++) begin : gen_out
    assign head_valid_o[l] = head_valid_q[l];
    assign head_id_o[l] = head_q[l].id;
    assign head_payload_o[l] = head_q[l].payload;
  end

  `SWL_ASSERT_ONEHOT0(PopOneHot, pop_i)
  `SWL_ASSERT_ONEHOT0(RefillOneHot, refill)
  `SWL_ASSERT(PopHasHead, (pop_i & ~head_valid_q) == '0)
  `SWL_ASSERT(EditHasHead, (edit_i & ~head_valid_q) == '0)
  `SWL_ASSERT(EditNotPop, (edit_i & pop_i) == '0)
  `SWL_ASSERT(LinkNoSameAddress, !(ram_re && ram_we && ram_raddr == ram_waddr))
  `SWL_ASSERT_KNOWN(LandKnown, (land_q != '0) ? ram_rdata : '0)

  for (genvar l = 0; l < NumLists; l++) begin : gen_assert
    // Every element behind the flops is reachable from the last flop element
    `SWL_ASSERT(EmptyHasNothing,
                !head_valid_q[l] |-> !next_valid_q[l] && !land_q[l] && pending_q[l] == '0)
    `SWL_ASSERT(LandFillsNext, land_q[l] |-> !next_valid_q[l])
    `SWL_ASSERT(RamBehindNext, pending_q[l] != '0 |-> next_valid_q[l] || land_q[l])
    `SWL_ASSERT(PendingInRange, pending_q[l] <= CountW'(Depth))
    `SWL_ASSERT_KNOWN(HeadKnown, head_valid_q[l] ? head_q[l] : '0)
  end

endmodule
