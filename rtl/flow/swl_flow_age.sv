// Age unit of the flow table. Age requests from the table pass through three
// stages in order: a copy reads its source, the read data picks up the writes
// made meanwhile, and the write stage owns the four age RAM write ports ahead
// of the sweeper and the hit marks. Marks that lose a port wait in a merging
// buffer, and aged-out entries go to the command engine as removal requests.
module swl_flow_age
  import swl_flow_pkg::*;
#(
    parameter flow_build_e Build = FlowLarge,
    // Cycles from a slot leaving admission to its age request at age_i
    parameter int unsigned MarkPipeDepth = 8,
    parameter int unsigned MarkBufferDepth = 16,
    parameter flow_cfg_t Cfg = flow_cfg(Build),
    localparam int unsigned T = Cfg.num_tenants
) (
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input flow_tenant_cfg_t [T-1:0] tenant_cfg_i,
    input logic sweep_enable_i,
    input interval_t sweep_interval_i,
    input logic age_valid_i,
    input age_req_t age_i,
    output logic drain_req_o,
    output logic removal_valid_o,
    input logic removal_ready_i,
    output removal_t removal_o,
    input logic event_valid_i,
    input flow_event_t event_i,
    output logic event_space_o,
    output logic m_event_tvalid_o,
    input logic m_event_tready_i,
    output flow_event_t m_event_tdata_o
);

  `include "swl_assert.svh"

  localparam int unsigned D = Cfg.way_depth;
  localparam int unsigned IdxW = $clog2(D);
  localparam int unsigned StreamStages = 3;
  localparam int unsigned RemovalDepth = 2;
  localparam int unsigned EventDepth = 4;

  // An entry is added to the mark buffer only when a mark loses its port to a
  // sweeper commit, at most once per visit of four or more cycles. The
  // threshold leaves room for the entries added while requested empty slots
  // travel from admission to the write stage, and three more for the latency
  // of the request itself.
  localparam int unsigned HoleDelay = MarkPipeDepth + StreamStages;
  localparam int unsigned DrainMargin = (HoleDelay + MinSweepInterval - 1) / MinSweepInterval + 3;
  localparam int unsigned DrainThreshold = MarkBufferDepth - DrainMargin;

  typedef logic [IdxW-1:0] addr_t;

  typedef struct packed {
    logic  valid;
    way_t  src_way;
    addr_t src_index;
    way_t  dst_way;
    addr_t dst_index;
  } redirect_t;

  // Initialization

  logic  init_done_q;
  addr_t init_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q  <= 1'b0;
      init_index_q <= '0;
    end else if (!init_done_q) begin
      init_index_q <= init_index_q + addr_t'(1);
      if (init_index_q == addr_t'(D - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Age RAMs

  logic [Ways-1:0] ram_we;
  addr_t [Ways-1:0] ram_waddr;
  age_entry_t [Ways-1:0] ram_wdata;
  logic [Ways-1:0] ram_re;
  addr_t [Ways-1:0] ram_raddr;
  age_entry_t [Ways-1:0] ram_rdata;

  // Writes of the last two cycles. The RAMs write from the flops of the
  // previous cycle, so the write logic never drives the wide address and data
  // nets of a way's macros. A read therefore misses the writes of the two
  // cycles before its data returns, and we bypass both, the newer last.

  logic [Ways-1:0] prev_we_q;
  addr_t [Ways-1:0] prev_index_q;
  age_entry_t [Ways-1:0] prev_data_q;
  logic [Ways-1:0] older_we_q;
  addr_t [Ways-1:0] older_index_q;
  age_entry_t [Ways-1:0] older_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_we_q  <= '0;
      older_we_q <= '0;
    end else begin
      prev_we_q  <= ram_we;
      older_we_q <= prev_we_q;
    end
  end

  always_ff @(posedge clk_i) begin
    prev_index_q  <= ram_waddr;
    prev_data_q   <= ram_wdata;
    older_index_q <= prev_index_q;
    older_data_q  <= prev_data_q;
  end

  for (genvar w = 0; w < Ways; w++) begin : gen_ram
    swl_ram_1r1w #(
        .Depth(D),
        .Width(AgeEntryW)
    ) u_ram (
        .clk_i(clk_i),
        .we_i(prev_we_q[w]),
        .waddr_i(prev_index_q[w]),
        .wdata_i(prev_data_q[w]),
        .re_i(ram_re[w]),
        .raddr_i(ram_raddr[w]),
        .rdata_o(ram_rdata[w])
    );
  end

  function automatic age_entry_t bypass(age_entry_t data, way_t way, addr_t slot,
                                        logic [Ways-1:0] we, addr_t [Ways-1:0] index,
                                        age_entry_t [Ways-1:0] wdata);
    return (we[way] && index[way] == slot) ? wdata[way] : data;
  endfunction

  // Request stages

  logic s1_valid_q;
  age_req_t s1_q;
  logic s2_valid_q;
  age_req_t s2_q;
  logic w_valid_q;
  age_req_t w_q;
  age_entry_t w_src_q;
  redirect_t redirect_q;
  redirect_t redirect;

  logic s1_copy;
  logic s2_copy;
  logic [Ways-1:0] copy_read;
  age_entry_t s2_src;
  age_req_t s2_target;

  assign s1_copy = s1_valid_q && (s1_q.op == AgeCopy);
  assign s2_copy = s2_valid_q && (s2_q.op == AgeCopy);

  for (genvar w = 0; w < Ways; w++) begin : gen_copy_read
    assign copy_read[w] = s1_copy && (s1_q.src_way == way_t'(w));
  end

  always_comb begin
    s2_src = '0;
    if (s2_copy) begin
      s2_src = bypass(
        ram_rdata[s2_q.src_way],
        s2_q.src_way,
        addr_t'(s2_q.src_index),
        older_we_q,
        older_index_q,
        older_data_q
      );
      s2_src = bypass(s2_src, s2_q.src_way, addr_t'(s2_q.src_index), prev_we_q, prev_index_q,
                      prev_data_q);
    end
  end

  // Marks of a copy's source go to its destination until the source is
  // written again. The copy in the write stage sets the redirection at the
  // same edge that this mark moves into the write stage.
  always_comb begin
    redirect = redirect_q;
    if (w_valid_q && w_q.op != AgeMark && redirect_q.valid && w_q.way == redirect_q.src_way &&
        addr_t'(w_q.index) == redirect_q.src_index) begin
      redirect.valid = 1'b0;
    end
    if (w_valid_q && w_q.op == AgeCopy &&
        !(w_q.src_way == w_q.way && w_q.src_index == w_q.index)) begin
      redirect = '{
          valid: 1'b1,
          src_way: w_q.src_way,
          src_index: addr_t'(w_q.src_index),
          dst_way: w_q.way,
          dst_index: addr_t'(w_q.index)
      };
    end
  end

  always_comb begin
    s2_target = s2_q;
    if (s2_q.op == AgeMark && redirect.valid && s2_q.way == redirect.src_way &&
        addr_t'(s2_q.index) == redirect.src_index) begin
      s2_target.way   = redirect.dst_way;
      s2_target.index = index_t'(redirect.dst_index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      redirect_q <= '0;
    end else begin
      s1_valid_q <= age_valid_i && init_done_q;
      s2_valid_q <= s1_valid_q;
      w_valid_q  <= s2_valid_q;
      redirect_q <= redirect;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= age_i;
    s2_q <= s1_q;
    w_q <= s2_target;
    w_src_q <= s2_src;
  end

  // Write stage

  logic w_write;
  logic w_mark;
  logic w_copy;
  logic w_visited;
  logic parity;
  way_t pos_way;
  addr_t pos_index;
  logic pos_read;
  logic src_marked;
  tenant_t src_tenant;
  age_entry_t copy_src;
  age_entry_t op_data;
  write_seq_t write_count_q;

  assign w_write = w_valid_q && (w_q.op != AgeMark);
  assign w_mark = w_valid_q && (w_q.op == AgeMark);
  assign w_copy = w_valid_q && (w_q.op == AgeCopy);

  // Visited in this sweep: the sweeper has read the slot
  assign w_visited = ({w_q.way, addr_t'(w_q.index)} < {pos_way, pos_index}) ||
      (pos_read && w_q.way == pos_way && addr_t'(w_q.index) == pos_index);

  assign copy_src = bypass(
      w_src_q, w_q.src_way, addr_t'(w_q.src_index), prev_we_q, prev_index_q, prev_data_q
  );

  // A copied entry that the sweeper has not yet counted in this sweep and
  // that lands behind the sweeper takes the current parity. With the old
  // parity it would also skip the next sweep, so a move could delay its
  // removal by two sweeps instead of one.
  always_comb begin
    op_data = '0;
    case (w_q.op)
      AgeFresh: begin
        op_data.valid  = 1'b1;
        op_data.tenant = w_q.tenant;
        op_data.parity = w_visited ? parity : !parity;
      end
      AgeCopy: begin
        if (src_marked) begin
          op_data.valid = 1'b1;
          op_data.tenant = src_tenant;
          op_data.hit = 1'b1;
        end else begin
          op_data = copy_src;
          op_data.parity = (copy_src.parity == parity || w_visited) ? parity : !parity;
        end
      end
      default: op_data = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_count_q <= '0;
    end else if (w_write) begin
      write_count_q <= write_count_q + write_seq_t'(1);
    end
  end

  // Sweeper

  logic sweep_read;
  way_t sweep_read_way;
  addr_t sweep_read_index;
  logic sweep_we;
  way_t sweep_way;
  addr_t sweep_index;
  age_entry_t sweep_data;
  logic visit_marked;
  tenant_t visit_tenant;
  logic visit_drop;
  logic buffer_full;
  logic removal_push;
  logic removal_room;
  removal_t removal_in;

  swl_flow_age_sweep #(
      .Build(Build),
      .Cfg  (Cfg)
  ) u_sweep (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .enable_i(sweep_enable_i && init_done_q),
      .interval_i(sweep_interval_i),
      .tenant_cfg_i(tenant_cfg_i),
      .read_busy_i(copy_read),
      .read_valid_o(sweep_read),
      .read_way_o(sweep_read_way),
      .read_index_o(sweep_read_index),
      .read_data_i(ram_rdata),
      .older_we_i(older_we_q),
      .older_index_i(older_index_q),
      .older_data_i(older_data_q),
      .prev_we_i(prev_we_q),
      .prev_index_i(prev_index_q),
      .prev_data_i(prev_data_q),
      .stage_valid_i(w_valid_q),
      .stage_write_i(w_write),
      .stage_way_i(w_q.way),
      .stage_index_i(addr_t'(w_q.index)),
      .write_count_i(write_count_q),
      .marked_i(visit_marked),
      .marked_tenant_i(visit_tenant),
      .drop_mark_o(visit_drop),
      .buffer_full_i(buffer_full),
      .write_valid_o(sweep_we),
      .write_way_o(sweep_way),
      .write_index_o(sweep_index),
      .write_data_o(sweep_data),
      .removal_room_i(removal_room),
      .removal_valid_o(removal_push),
      .removal_o(removal_in),
      .pos_way_o(pos_way),
      .pos_index_o(pos_index),
      .pos_read_o(pos_read),
      .parity_o(parity)
  );

  // Read ports, copies first

  for (genvar w = 0; w < Ways; w++) begin : gen_read
    assign ram_re[w] = copy_read[w] || (sweep_read && sweep_read_way == way_t'(w));
    assign ram_raddr[w] = copy_read[w] ? addr_t'(s1_q.src_index) : sweep_read_index;
  end

  // Mark buffer

  logic [Ways-1:0] op_port;
  logic [Ways-1:0] sweep_port;
  logic [Ways-1:0] mark_port;
  logic [Ways-1:0] drain_enable;
  logic [Ways-1:0] drain_valid;
  addr_t [Ways-1:0] drain_index;
  tenant_t [Ways-1:0] drain_tenant;
  logic mark_granted;

  for (genvar w = 0; w < Ways; w++) begin : gen_port
    assign op_port[w] = w_write && (w_q.way == way_t'(w));
    assign sweep_port[w] = sweep_we && (sweep_way == way_t'(w));
    assign mark_port[w] = w_mark && (w_q.way == way_t'(w)) && !sweep_port[w];
    assign drain_enable[w] = init_done_q && !op_port[w] && !sweep_port[w] && !mark_port[w];
  end

  assign mark_granted = |mark_port;

  swl_flow_age_marks #(
      .Depth(MarkBufferDepth),
      .DrainThreshold(DrainThreshold),
      .HoleDelay(HoleDelay),
      .IdxW(IdxW)
  ) u_marks (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dst_way_i(w_q.way),
      .dst_index_i(addr_t'(w_q.index)),
      .src_way_i(w_q.src_way),
      .src_index_i(addr_t'(w_q.src_index)),
      .src_marked_o(src_marked),
      .src_tenant_o(src_tenant),
      .visit_way_i(pos_way),
      .visit_index_i(pos_index),
      .visit_marked_o(visit_marked),
      .visit_tenant_o(visit_tenant),
      .drop_visit_i(visit_drop),
      .drop_dst_i(w_write || mark_granted),
      .drop_src_i(w_copy),
      .insert_i(w_mark && !mark_granted),
      .insert_tenant_i(w_q.tenant),
      .drain_enable_i(drain_enable),
      .drain_valid_o(drain_valid),
      .drain_index_o(drain_index),
      .drain_tenant_o(drain_tenant),
      .full_o(buffer_full),
      .drain_req_o(drain_req_o)
  );

  // Write ports: initialization, write age operations, the sweeper, marks,
  // then the buffer
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      ram_we[w] = 1'b1;
      ram_waddr[w] = init_index_q;
      ram_wdata[w] = '0;
      if (init_done_q) begin
        ram_we[w] = op_port[w] || sweep_port[w] || mark_port[w] || drain_valid[w];
        if (op_port[w]) begin
          ram_waddr[w] = addr_t'(w_q.index);
          ram_wdata[w] = op_data;
        end else if (sweep_port[w]) begin
          ram_waddr[w] = sweep_index;
          ram_wdata[w] = sweep_data;
        end else if (mark_port[w]) begin
          ram_waddr[w] = addr_t'(w_q.index);
          ram_wdata[w] = '{valid: 1'b1, tenant: w_q.tenant, hit: 1'b1, age: '0, parity: 1'b0};
        end else begin
          ram_waddr[w] = drain_index[w];
          ram_wdata[w] = '{valid: 1'b1, tenant: drain_tenant[w], hit: 1'b1, age: '0, parity: 1'b0};
        end
      end
    end
  end

  // Removal requests

  logic removal_in_ready;

  assign removal_room = removal_in_ready;

  swl_fifo #(
      .Depth(RemovalDepth),
      .Width($bits(removal_t))
  ) u_removal_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(removal_push),
      .in_ready_o(removal_in_ready),
      .in_data_i(removal_in),
      .out_valid_o(removal_valid_o),
      .out_ready_i(removal_ready_i),
      .out_data_o(removal_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Event stream

  swl_fifo #(
      .Depth(EventDepth),
      .Width($bits(flow_event_t))
  ) u_event_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(event_valid_i),
      .in_ready_o(event_space_o),
      .in_data_i(event_i),
      .out_valid_o(m_event_tvalid_o),
      .out_ready_i(m_event_tready_i),
      .out_data_o(m_event_tdata_o),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Checks

  if (DrainThreshold < 1 || DrainThreshold >= MarkBufferDepth) begin : gen_bad_buffer
    $error(
        "mark buffer of %0d entries is too small for a pipeline of %0d cycles",
        MarkBufferDepth,
        MarkPipeDepth
    );
  end

  for (genvar w = 0; w < Ways; w++) begin : gen_port_check
    `SWL_ASSERT_ONEHOT0(OneWriter, {op_port[w], sweep_port[w], mark_port[w], drain_valid[w]})
  end

  `SWL_ASSERT(NoRequestBeforeInit, !init_done_q |-> !age_valid_i)
  `SWL_ASSERT_KNOWN(RequestKnown, age_valid_i ? age_i : '0)
  `SWL_ASSERT(EventHasSpace, event_valid_i |-> event_space_o)
  `SWL_ASSERT(RemovalPushed, removal_push |-> removal_in_ready)
  `SWL_ASSERT_HANDSHAKE(RemovalStable, removal_valid_o, removal_ready_i, removal_o)
  `SWL_ASSERT_HANDSHAKE(EventStable, m_event_tvalid_o, m_event_tready_i, m_event_tdata_o)
  `SWL_ASSERT_KNOWN(CopyKnown, w_copy ? op_data : '0)

endmodule
