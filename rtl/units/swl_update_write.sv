// Bucket write queue and AXI4 AW/W driver of the update engine
module swl_update_write
  import swl_lpm_pkg::*;
#(
    parameter  cfg_t        Cfg   = CfgLarge,
    localparam int unsigned DataW = Cfg.axi_data_w,
    localparam int unsigned StrbW = DataW / 8
) (
    input logic clk_i,
    input logic rst_ni,

    // One whole-bucket write, byte n at bits 8n+7:8n
    input logic wr_valid_i,
    output logic wr_ready_o,
    input uctx_t wr_id_i,
    input addr_t wr_addr_i,
    input logic [BucketW-1:0] wr_data_i,
    input logic [BucketBytes-1:0] wr_strb_i,

    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output uctx_t m_axi_awid_o,
    output addr_t m_axi_awaddr_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    output logic [DataW-1:0] m_axi_wdata_o,
    output logic [StrbW-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o
);

  `include "swl_assert.svh"

  localparam int unsigned Beats = Cfg.beats_per_bucket;
  localparam int unsigned BeatW = (Beats > 1) ? $clog2(Beats) : 1;
  localparam int unsigned Depth = 2;

  typedef struct packed {
    uctx_t id;
    addr_t addr;
    logic [BucketW-1:0] data;
    logic [BucketBytes-1:0] strb;
  } write_t;

  localparam int unsigned WriteW = $bits(write_t);

  logic head_valid;
  logic head_pop;
  write_t head;
  logic [WriteW-1:0] head_bits;
  logic aw_done_q;
  logic w_done_q;
  logic [BeatW-1:0] beat_q;
  logic aw_fire;
  logic w_fire;
  logic w_last;

  swl_fifo #(
      .Depth(Depth),
      .Width(WriteW)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(wr_valid_i),
      .in_ready_o(wr_ready_o),
      .in_data_i({wr_id_i, wr_addr_i, wr_data_i, wr_strb_i}),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o(head_bits),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign head = write_t'(head_bits);

  // AW and W of the head go out independently; the head leaves with its last beat
  assign m_axi_awvalid_o = head_valid && !aw_done_q;
  assign m_axi_awid_o = head.id;
  assign m_axi_awaddr_o = head.addr;
  assign m_axi_wvalid_o = head_valid && !w_done_q;

  if (Beats == 1) begin : gen_one_beat
    assign m_axi_wdata_o = head.data;
    assign m_axi_wstrb_o = head.strb;
    assign m_axi_wlast_o = 1'b1;
  end else begin : gen_beats
    assign m_axi_wdata_o = head.data[32'(beat_q)*DataW+:DataW];
    assign m_axi_wstrb_o = head.strb[32'(beat_q)*StrbW+:StrbW];
    assign m_axi_wlast_o = (32'(beat_q) == Beats - 1);
  end

  assign aw_fire  = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire   = m_axi_wvalid_o && m_axi_wready_i;
  assign w_last   = w_fire && m_axi_wlast_o;
  assign head_pop = (aw_done_q || aw_fire) && (w_done_q || w_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_done_q <= 1'b0;
      w_done_q <= 1'b0;
      beat_q <= '0;
    end else begin
      if (head_pop) begin
        aw_done_q <= 1'b0;
        w_done_q  <= 1'b0;
      end else begin
        if (aw_fire) begin
          aw_done_q <= 1'b1;
        end
        if (w_last) begin
          w_done_q <= 1'b1;
        end
      end
      if (w_last) begin
        beat_q <= '0;
      end else if (w_fire) begin
        beat_q <= beat_q + BeatW'(1);
      end
    end
  end

  `SWL_ASSERT_HANDSHAKE(AwStable, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o})
  `SWL_ASSERT_HANDSHAKE(WStable, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                                  m_axi_wlast_o})
  `SWL_ASSERT(WriteAligned, wr_valid_i |-> wr_addr_i[$clog2(BucketBytes)-1:0] == '0)
  `SWL_ASSERT(WriteTouchesBytes, wr_valid_i |-> wr_strb_i != '0)
  `SWL_ASSERT_KNOWN(ValidsKnown, {m_axi_awvalid_o, m_axi_wvalid_o})

endmodule
