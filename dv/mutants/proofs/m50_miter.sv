// Round output of priority select against its copy with the m50 mutant
module m50_miter
  import swl_lpm_pkg::*;
#(
    parameter int unsigned Contexts = 4,
    parameter int unsigned Depth = 4,
    parameter int unsigned FrontCycles = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic arrival_valid_i,
    input round_req_t arrival_i,
    input logic next_valid_i,
    input round_req_t next_i,
    input logic round_ready_i
);

  function automatic cfg_t proof_cfg();
    cfg_t cfg;
    cfg = CfgSmall;
    cfg.num_ctx = Contexts;
    return cfg;
  endfunction

  localparam cfg_t Cfg = proof_cfg();

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Reset in the first cycle. Rounds arrive as the neighbours send them: no
  // arrival into a full queue, and no more further rounds waiting than
  // contexts.
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (!(u_gold.arrival_push && !u_gold.arrival_in_ready));
    assume (!next_valid_i || (32'(u_gold.buffer_count_q) + 32'(u_gold.store_read_q) +
                              32'(u_gold.store_count_q) < Contexts));
  end

  logic [1:0] round_valid;
  round_req_t [1:0] round;
  logic [1:0] hold_req;

  swl_prio_select_rounds_gold #(
      .Cfg(Cfg),
      .Depth(Depth),
      .FrontCycles(FrontCycles)
  ) u_gold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .arrival_valid_i(arrival_valid_i),
      .arrival_i(arrival_i),
      .next_valid_i(next_valid_i),
      .next_i(next_i),
      .round_valid_o(round_valid[0]),
      .round_ready_i(round_ready_i),
      .round_o(round[0]),
      .hold_req_o(hold_req[0])
  );

  swl_prio_select_rounds_gate #(
      .Cfg(Cfg),
      .Depth(Depth),
      .FrontCycles(FrontCycles)
  ) u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .arrival_valid_i(arrival_valid_i),
      .arrival_i(arrival_i),
      .next_valid_i(next_valid_i),
      .next_i(next_i),
      .round_valid_o(round_valid[1]),
      .round_ready_i(round_ready_i),
      .round_o(round[1]),
      .hold_req_o(hold_req[1])
  );

  always_comb begin
    if (started_q) begin
      assert (round_valid[0] == round_valid[1]);
      assert (!round_valid[0] || (round[0] == round[1]));
      assert (hold_req[0] == hold_req[1]);
    end
  end

  // Induction strengthening. Each copy keeps its pointers and counts
  // consistent, and both hold the same rounds in the same order: the buffer
  // from its read pointer, then a RAM read in flight, then the RAM from its
  // read pointer. The mutant only moves the split between buffer and RAM,
  // so the gate never holds fewer rounds in its RAM.
  localparam int unsigned Slots = 4 + 1 + Contexts;

  round_req_t [1:0][Slots-1:0] entry;
  int unsigned total[2];
  int unsigned buffered[2];
  int unsigned stored[2];
  logic [1:0] reading;

  always_comb begin
    buffered[0] = 32'(u_gold.buffer_count_q);
    buffered[1] = 32'(u_gate.buffer_count_q);
    stored[0]   = 32'(u_gold.store_count_q);
    stored[1]   = 32'(u_gate.store_count_q);
    reading[0]  = u_gold.store_read_q;
    reading[1]  = u_gate.store_read_q;
    for (int d = 0; d < 2; d++) begin
      total[d] = buffered[d] + 32'(reading[d]) + stored[d];
    end
    for (int k = 0; k < Slots; k++) begin
      if (k < buffered[0]) begin
        entry[0][k] = u_gold.buffer_q[2'(32'(u_gold.buffer_rd_q)+k)];
      end else if (k == buffered[0] && reading[0]) begin
        entry[0][k] = u_gold.u_store.gen_model.rdata_q;
      end else begin
        entry[0][k] = u_gold.u_store.gen_model.mem_q[
            $clog2(Contexts)'(32'(u_gold.store_rd_ptr_q)+k-buffered[0]-32'(reading[0]))];
      end
      if (k < buffered[1]) begin
        entry[1][k] = u_gate.buffer_q[2'(32'(u_gate.buffer_rd_q)+k)];
      end else if (k == buffered[1] && reading[1]) begin
        entry[1][k] = u_gate.u_store.gen_model.rdata_q;
      end else begin
        entry[1][k] = u_gate.u_store.gen_model.mem_q[
            $clog2(Contexts)'(32'(u_gate.store_rd_ptr_q)+k-buffered[1]-32'(reading[1]))];
      end
    end
  end

  always_comb begin
    assert (total[0] == total[1]);
    assert (stored[1] >= stored[0]);
    for (int d = 0; d < 2; d++) begin
      assert (stored[d] <= Contexts);
      assert (buffered[d] + 32'(reading[d]) <= 4);
      assert (!(stored[d] != 0 || reading[d]) || buffered[d] != 0);
    end
    assert ($clog2(
        Contexts
    )'(u_gold.store_wr_ptr_q - u_gold.store_rd_ptr_q) == $clog2(
        Contexts
    )'(stored[0]));
    assert ($clog2(
        Contexts
    )'(u_gate.store_wr_ptr_q - u_gate.store_rd_ptr_q) == $clog2(
        Contexts
    )'(stored[1]));
    assert (2'(u_gold.buffer_wr_q - u_gold.buffer_rd_q) == 2'(buffered[0]));
    assert (2'(u_gate.buffer_wr_q - u_gate.buffer_rd_q) == 2'(buffered[1]));
    for (int k = 0; k < Slots; k++) begin
      if (k < total[0]) begin
        assert (entry[0][k] == entry[1][k]);
      end
    end
    assert (u_gold.owed_q == u_gate.owed_q);
    assert (u_gold.out_valid_q == u_gate.out_valid_q);
    assert (!u_gold.out_valid_q || (u_gold.out_q == u_gate.out_q));
    assert (u_gold.u_arrivals.wr_ptr_q == u_gate.u_arrivals.wr_ptr_q);
    assert (u_gold.u_arrivals.rd_ptr_q == u_gate.u_arrivals.rd_ptr_q);
    assert (u_gold.u_arrivals.count_q == u_gate.u_arrivals.count_q);
    assert (32'(u_gold.u_arrivals.count_q) <= Depth);
    assert ($clog2(
        Depth
    )'(u_gold.u_arrivals.wr_ptr_q - u_gold.u_arrivals.rd_ptr_q) == $clog2(
        Depth
    )'(u_gold.u_arrivals.count_q));
    for (int k = 0; k < Depth; k++) begin
      if (k < 32'(u_gold.u_arrivals.count_q)) begin
        assert (u_gold.u_arrivals.mem_q[(32'(u_gold.u_arrivals.rd_ptr_q) + k) % Depth] ==
                u_gate.u_arrivals.mem_q[(32'(u_gold.u_arrivals.rd_ptr_q) + k) % Depth]);
      end
    end
  end

endmodule
