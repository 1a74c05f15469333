// Proof harness of swl_flow_completion with free inputs
module swl_flow_completion_formal
  import swl_flow_pkg::*;
#(
    parameter int unsigned Tenants = 2,
    parameter int unsigned Entries = 32,
    // Order proof: the properties see one tag bit, and the unit's internal
    // state is tied to the tracked result by the invariants below
    parameter bit OrderOnly = 1'b0,
    localparam flow_cfg_t Cfg = '{
        num_tenants: Tenants,
        way_depth: 1024,
        result_entries: Entries
    },
    localparam int unsigned T = Tenants,
    localparam int unsigned InsideW = $clog2(Entries + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,
    input logic result_valid_i,
    input table_result_t result_i,
    input logic credit_valid_i,
    input tenant_t credit_tenant_i,
    input logic [CreditW-1:0] credit_count_i,
    input logic m_result_tready_i,
    input logic track_pick_i
);

  logic started_q = 1'b0;
  logic credit_ready;
  logic result_tvalid;
  flow_result_t result_tdata;
  logic release_valid;
  tenant_t release_tenant;
  credit_count_t [T-1:0] credits;
  logic [T-1:0] credit_stall;
  logic credit_overflow;
  tenant_t credit_overflow_tenant;
  table_result_t seen_result;
  flow_result_t seen_tdata;
  logic [InsideW-1:0] inside_q;
  logic full;
  logic sent;
  logic left_full_q;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  swl_flow_completion #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .result_valid_i(result_valid_i),
      .result_i(result_i),
      .credit_valid_i(credit_valid_i),
      .credit_ready_o(credit_ready),
      .credit_tenant_i(credit_tenant_i),
      .credit_count_i(credit_count_i),
      .m_result_tvalid_o(result_tvalid),
      .m_result_tready_i(m_result_tready_i),
      .m_result_tdata_o(result_tdata),
      .release_valid_o(release_valid),
      .release_tenant_o(release_tenant),
      .credits_o(credits),
      .credit_stall_o(credit_stall),
      .credit_overflow_o(credit_overflow),
      .credit_overflow_tenant_o(credit_overflow_tenant)
  );

  // The unit moves tag, status and action without looking at them, so one
  // tag bit that the prover sets freely is enough to tell the tracked result
  // from the others. The other payload bits then leave the proof's cone.
  if (OrderOnly) begin : gen_one_bit
    always_comb begin
      seen_result = '0;
      seen_result.tenant = result_i.tenant;
      seen_result.tag = tag_t'(result_i.tag[0]);
      seen_tdata = '0;
      seen_tdata.tenant = result_tdata.tenant;
      seen_tdata.tag = tag_t'(result_tdata.tag[0]);
    end
  end else begin : gen_whole
    assign seen_result = result_i;
    assign seen_tdata  = result_tdata;
  end

  swl_flow_completion_props #(
      .Cfg(Cfg)
  ) u_props (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ready_i(ready_i),
      .result_valid_i(result_valid_i),
      .result_i(seen_result),
      .credit_valid_i(credit_valid_i),
      .credit_ready_o(credit_ready),
      .credit_tenant_i(credit_tenant_i),
      .credit_count_i(credit_count_i),
      .m_result_tvalid_o(result_tvalid),
      .m_result_tready_i(m_result_tready_i),
      .m_result_tdata_o(seen_tdata),
      .release_valid_o(release_valid),
      .release_tenant_o(release_tenant),
      .credits_o(credits),
      .track_pick_i(track_pick_i)
  );

  // Fill and refill of the buffer, to show that the proof reaches both. A
  // refill takes an entry that a result freed while the buffer was full.
  assign full = (inside_q == InsideW'(Entries));
  assign sent = result_tvalid && m_result_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inside_q <= '0;
      left_full_q <= 1'b0;
    end else begin
      inside_q <= inside_q + InsideW'(result_valid_i) - InsideW'(sent);
      if (full && sent) begin
        left_full_q <= 1'b1;
      end
    end
  end

  Filled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full);
  Refilled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full && left_full_q);

  // Invariants of the order proof. Every entry is free, held by the free
  // list or in exactly one place of one tenant's list, the fronts fill from
  // their read pointer with a landing refill last, and the tracked result
  // sits where the count of results ahead of it says, with its tag bit.
  if (OrderOnly) begin : gen_invariants
    localparam int unsigned B = Entries;
    localparam int unsigned IdW = $clog2(B);
    localparam int unsigned ListW = $clog2(B + 1);
    localparam int unsigned PlaceW = $clog2(T * B + 5);
    localparam int unsigned TenantIdxW = (T > 1) ? $clog2(T) : 1;
    localparam int unsigned FrontDepth = 3;
    localparam int unsigned HeldDepth = 3;

    logic [B-1:0][IdW-1:0] links;
    logic [T-1:0][B-1:0][IdW-1:0] walk;
    logic [B-1:0][PlaceW-1:0] places;
    logic [T-1:0][1:0] skid_count;
    logic [T-1:0] landing;
    logic [T-1:0] shape_ok;
    logic [T-1:0] count_ok;
    logic [T-1:0] tail_ok;
    logic [ListW+1:0] listed;
    logic [ListW+1:0] free_bits;
    logic [ListW+1:0] results;
    logic [1:0] held_count;
    logic places_ok;
    logic alloc_ok;
    logic skid_ok;
    logic track_ok;
    flow_result_t out_data;
    flow_result_t spare_data;

    assign out_data = u_dut.u_out.out_data_q;
    assign spare_data = u_dut.u_out.spare_data_q;
    assign held_count = u_dut.u_free_list.held_count_q;

    // Skid
    always_comb begin
      skid_ok = !u_dut.u_out.spare_valid_q || u_dut.u_out.out_valid_q;
      skid_ok &= !u_dut.u_out.out_valid_q || (out_data.tenant < tenant_t'(T));
      skid_ok &= !u_dut.u_out.spare_valid_q || (spare_data.tenant < tenant_t'(T));
      for (int unsigned t = 0; t < T; t++) begin
        skid_count[t] = 2'(u_dut.u_out.out_valid_q && (out_data.tenant == tenant_t'(t))) +
            2'(u_dut.u_out.spare_valid_q && (spare_data.tenant == tenant_t'(t)));
      end
    end

    // Fronts
    always_comb begin
      for (int unsigned t = 0; t < T; t++) begin
        logic [1:0] rd;
        logic [1:0] count;
        logic [2:0] last;
        rd = u_dut.front_rd_q[t];
        count = u_dut.front_count_q[t];
        landing[t] = u_dut.land_valid_q && (u_dut.land_index_q == TenantIdxW'(t));
        last = 3'((int'(rd) + int'(count) + 2) % 3);
        shape_ok[t] = (rd < 2'(FrontDepth)) && (count <= 2'(FrontDepth));
        shape_ok[t] &= (u_dut.front_wr_q[t] == 2'((int'(rd) + int'(count)) % 3));
        shape_ok[t] &= !landing[t] || ((count != '0) && (u_dut.land_slot_q == last[1:0]));
        for (int unsigned s = 0; s < FrontDepth; s++) begin
          logic [1:0] position;
          position = 2'((int'(s) + 3 - int'(rd)) % 3);
          shape_ok[t] &= (u_dut.front_full_q[t][s] ==
                          ((position < count) && !(landing[t] && (u_dut.land_slot_q == 2'(s)))));
        end
      end
    end

    // Lists, walked from each head over a copy of the links
    always_comb begin
      for (int unsigned i = 0; i < B; i++) begin
        links[i] = u_dut.next_q[i];
      end
      for (int unsigned t = 0; t < T; t++) begin
        walk[t][0] = u_dut.head_q[t];
        for (int unsigned j = 1; j < B; j++) begin
          walk[t][j] = links[walk[t][j-1]];
        end
        tail_ok[t] = (u_dut.list_count_q[t] <= ListW'(B)) &&
            ((u_dut.list_count_q[t] == '0) ||
             (walk[t][u_dut.list_count_q[t]-ListW'(1)] == u_dut.tail_q[t]));
        count_ok[t] = (u_props.held_q[t] ==
                       u_dut.list_count_q[t] + ListW'(u_dut.front_count_q[t]) + ListW'(skid_count[t]));
      end
    end

    // Each entry in exactly one place
    always_comb begin
      places_ok = (held_count <= 2'(HeldDepth));
      for (int unsigned i = 0; i < B; i++) begin
        places[i] = PlaceW'(u_dut.u_free_list.free_q[i]);
        for (int unsigned k = 0; k < HeldDepth; k++) begin
          places[i] += PlaceW'((held_count > 2'(k)) && (u_dut.u_free_list.held_q[k] == IdW'(i)));
        end
        for (int unsigned t = 0; t < T; t++) begin
          for (int unsigned j = 0; j < B; j++) begin
            places[i] += PlaceW'((u_dut.list_count_q[t] > ListW'(j)) && (walk[t][j] == IdW'(i)));
          end
        end
        places_ok &= (places[i] == PlaceW'(1));
      end
    end

    // The free list's queue is empty only after reset, with every entry in a
    // list, or while an entry that a refill has just freed waits to be
    // loaded, its result still landing. No arrival needs an entry then. The
    // result total is bounded here as well, because the props' sum wraps.
    always_comb begin
      listed = '0;
      free_bits = '0;
      results = '0;
      for (int unsigned t = 0; t < T; t++) begin
        listed += (ListW + 2)'(u_dut.list_count_q[t]);
        results += (ListW + 2)'(u_props.held_q[t]);
      end
      for (int unsigned i = 0; i < B; i++) begin
        free_bits += (ListW + 2)'(u_dut.u_free_list.free_q[i]);
      end
      alloc_ok = (results <= (ListW + 2)'(B)) && ((held_count != '0) || (free_bits == '0) ||
          ((free_bits == (ListW + 2)'(1)) && (listed == (ListW + 2)'(B - 1)) && (landing != '0)) ||
          ((free_bits == (ListW + 2)'(B)) && (results == '0)));
    end

    // Tracked result
    always_comb begin
      logic [TenantIdxW-1:0] t;
      logic [ListW+1:0] ahead;
      logic [ListW+1:0] in_skid;
      logic [ListW+1:0] in_front;
      logic [1:0] slot;
      logic bit_here;
      t = u_props.track_tenant_q[TenantIdxW-1:0];
      ahead = (ListW + 2)'(u_props.ahead_q);
      in_skid = (ListW + 2)'(skid_count[t]);
      in_front = (ListW + 2)'(u_dut.front_count_q[t]);
      slot = 2'((int'(u_dut.front_rd_q[t]) + int'(ahead - in_skid)) % 3);
      if (ahead < in_skid) begin
        if (u_dut.u_out.out_valid_q && (out_data.tenant == tenant_t'(t)) && (ahead == '0)) begin
          bit_here = out_data.tag[0];
        end else begin
          bit_here = spare_data.tag[0];
        end
      end else if (ahead < in_skid + in_front) begin
        if (landing[t] && (u_dut.land_slot_q == slot)) begin
          bit_here = u_dut.u_result_ram.gen_model.rdata_q[0];
        end else begin
          bit_here = u_dut.front_data_q[t][slot].tag[0];
        end
      end else begin
        bit_here = u_dut.u_result_ram.gen_model.mem_q[walk[t][IdW'(ahead - in_skid - in_front)]][0];
      end
      track_ok = !u_props.track_q ||
          ((u_props.track_tenant_q < tenant_t'(T)) && (bit_here == u_props.track_payload_q.tag[0]) &&
           (u_props.track_payload_q.tag[TagW-1:1] == '0) && (u_props.track_payload_q.action == '0) &&
           (u_props.track_payload_q.status == LookupHit));
    end

    SkidShape :
    assert property (@(posedge clk_i) disable iff (!rst_ni) skid_ok);
    FrontShape :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &shape_ok);
    HeldCounted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &count_ok);
    ListTail :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &tail_ok);
    EntryOnePlace :
    assert property (@(posedge clk_i) disable iff (!rst_ni) places_ok);
    EntryReady :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ok);
    TrackedPlace :
    assert property (@(posedge clk_i) disable iff (!rst_ni) track_ok);
  end

endmodule
