// Candidate index hashing. Every slot gets the H3 hash of {tenant, key} under
// each way's matrix, two cycles after it enters, and every slot kind passes
// through in order. The first stage XORs the rows of nine groups of 36 input
// bits, the second XORs the nine group sums.
module swl_flow_hash
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    localparam flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    input matrices_t matrices_i,
    input logic in_valid_i,
    input pipe_slot_t in_i,
    output logic out_valid_o,
    output hashed_slot_t out_o
);

  `include "swl_assert.svh"

  localparam int unsigned IdxW = $clog2(Cfg.way_depth);
  localparam int unsigned GroupRows = 36;
  localparam int unsigned Groups = HashInW / GroupRows;

  typedef logic [IdxW-1:0] way_index_t;

  if (Groups * GroupRows != HashInW) begin : gen_group_check
    $error("swl_flow_hash: the groups must cover every input bit");
  end

  // Stage 1: group sums

  logic [HashInW-1:0] hash_in;
  way_index_t [Ways-1:0][Groups-1:0] group_sum;

  assign hash_in = {in_i.tenant, in_i.key};

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      for (int unsigned g = 0; g < Groups; g++) begin
        group_sum[w][g] = '0;
        for (int unsigned r = 0; r < GroupRows; r++) begin
          if (hash_in[g*GroupRows+r]) begin
            group_sum[w][g] ^= matrices_i[w][g*GroupRows+r][IdxW-1:0];
          end
        end
      end
    end
  end

  logic s1_valid_q;
  pipe_slot_t s1_slot_q;
  way_index_t [Ways-1:0][Groups-1:0] s1_group_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_slot_q <= in_i;
      s1_group_sum_q <= group_sum;
    end
  end

  // Stage 2: final sums

  index_t [Ways-1:0] index_d;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_index_t sum;
      sum = '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        sum ^= s1_group_sum_q[w][g];
      end
      index_d[w] = index_t'(sum);
    end
  end

  logic out_valid_q;
  hashed_slot_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      out_q.slot  <= s1_slot_q;
      out_q.index <= index_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_o = out_q;

  // Matrix bits above the index width of the small build
  if (IdxW < IndexW) begin : gen_unused
    logic unused_matrix;

    always_comb begin
      unused_matrix = 1'b0;
      for (int unsigned w = 0; w < Ways; w++) begin
        for (int unsigned r = 0; r < HashInW; r++) begin
          unused_matrix ^= ^matrices_i[w][r][IndexW-1:IdxW];
        end
      end
    end
  end

  // Assertions

  `SWL_ASSERT_KNOWN(InValidKnown, in_valid_i)
  `SWL_ASSERT(TenantInRange, in_valid_i |-> 32'(in_i.tenant) < T)
  `SWL_ASSERT_KNOWN(InKindKnown, in_valid_i ? in_i.kind : '0)
  `SWL_ASSERT_KNOWN(OutValidKnown, out_valid_o)
  `SWL_ASSERT(FixedLatency, in_valid_i |-> ##2 out_valid_o)
  `SWL_ASSERT(NoSpuriousOutput, !in_valid_i |-> ##2 !out_valid_o)
  `SWL_ASSERT(SlotPassed, in_valid_i |-> ##2 out_o.slot == $past(in_i, 2))
  `SWL_ASSERT(
      IndexMatchesH3,
      out_valid_o && !out_o.slot.disabled && out_o.slot.kind inside {SlotLookup, SlotPassKey} |-> out_o.index[0] == (h3(
      matrices_i[0], out_o.slot.tenant, out_o.slot.key) & index_t'(Cfg.way_depth - 1)))

endmodule
