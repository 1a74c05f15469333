// Proof harness of swl_read_tracker at 32 slots, two tenants, two beats a bucket
module swl_read_tracker_formal
  import swl_lpm_pkg::*;
#(
    parameter int unsigned Beats = 2,
    localparam cfg_t Cfg = '{
        num_tenants: 2,
        num_banks: 16,
        bank_words: 1024,
        num_ctx: 32,
        num_reads: 32,
        axi_data_w: (Beats > 1) ? 256 : 512,
        beats_per_bucket: Beats,
        num_uctx: 2,
        budget_max: 4
    },
    localparam int unsigned IdW = $clog2(Cfg.num_reads),
    localparam int unsigned DataW = Cfg.axi_data_w
) (
    input logic clk_i,
    input logic rst_ni,
    input logic slot_take_i,
    input logic slot_wr_valid_i,
    input rslot_t slot_wr_id_i,
    input rslot_entry_t slot_wr_i,
    input logic skip_beat_i,
    input logic m_axi_rvalid_i,
    input logic [IdW-1:0] m_axi_rid_i,
    input logic [DataW-1:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,
    input tenant_cfg_t [1:0] tenant_cfg_i
);

  logic started_q = 1'b0;
  logic slot_avail;
  rslot_t slot_id;
  logic rready;
  logic beat_held;
  logic ovf_valid;
  overflow_req_t ovf;
  logic outcome_valid;
  outcome_t outcome;
  logic upd_data_valid;
  update_data_t upd_data;
  err_event_t read_resp_err;
  err_event_t window_err;
  stat_event_t fp_read;

  // Reset in the first cycle, anywhere after that
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // A hop that returns and releases its slot, and a slot taken twice, must be
  // reachable, or the assumptions have ruled out what the proof is about
  logic first_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_taken_q <= 1'b0;
    end else if (slot_take_i && slot_avail && (slot_id == '0)) begin
      first_taken_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (fp_read.valid && (fp_read.count == 2'd2));
      cover (slot_take_i && slot_avail && (slot_id == '0) && first_taken_q);
    end
  end

  swl_read_tracker #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slot_avail_o(slot_avail),
      .slot_id_o(slot_id),
      .slot_take_i(slot_take_i),
      .slot_wr_valid_i(slot_wr_valid_i),
      .slot_wr_id_i(slot_wr_id_i),
      .slot_wr_i(slot_wr_i),
      .skip_beat_i(skip_beat_i),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(rready),
      .beat_held_o(beat_held),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .tenant_cfg_i(tenant_cfg_i),
      .ovf_valid_o(ovf_valid),
      .ovf_o(ovf),
      .outcome_valid_o(outcome_valid),
      .outcome_o(outcome),
      .upd_data_valid_o(upd_data_valid),
      .upd_data_o(upd_data),
      .read_resp_err_o(read_resp_err),
      .window_err_o(window_err),
      .fp_read_o(fp_read)
  );

endmodule
