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

  // Next state of each list
  always_comb begin
    ram_raddr = '0;
    for (int l = 0; l < NumLists; l++) begin
      entry_t promote;
      logic   promote_valid;

      head_valid_d[l] = head_valid_q[l];
      head_d[l] = head_q[l];
      next_valid_d[l] = next_valid_q[l];
      next_d[l] = next_q[l];
      refill[l] = 1'b0;
      to_ram[l] = 1'b0;

      promote_valid = next_valid_q[l] || land_q[l];
      promote = next_valid_q[l] ? next_q[l] : land_entry;

      if (pop_i[l]) begin
        if (promote_valid) begin
          head_valid_d[l] = 1'b1;
          head_d[l] = promote;
          if (pending_q[l] != '0) begin
            // The new head's successor is in the RAM, and so is the new tail
            refill[l] = 1'b1;
            next_valid_d[l] = 1'b0;
            to_ram[l] = append_here[l];
            ram_raddr = ram_raddr | promote.id;
          end else begin
            next_valid_d[l] = append_here[l];
            next_d[l] = append_entry;
          end
        end else begin
          head_valid_d[l] = append_here[l];
          head_d[l] = append_entry;
          next_valid_d[l] = 1'b0;
        end
      end else begin
        if (edit_i[l]) begin
          head_d[l].payload = edit_payload_i[l];
        end
        if (land_q[l]) begin
          next_valid_d[l] = 1'b1;
          next_d[l] = land_entry;
        end
        if (append_here[l]) begin
          if (!head_valid_q[l]) begin
            head_valid_d[l] = 1'b1;
            head_d[l] = append_entry;
          end else if (!promote_valid) begin
            next_valid_d[l] = 1'b1;
            next_d[l] = append_entry;
          end else begin
            to_ram[l] = 1'b1;
          end
        end
      end

      pending_d[l] = pending_q[l] - CountW'(refill[l]) + CountW'(to_ram[l]);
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
