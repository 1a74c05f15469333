// Response order of swl_update against a reference queue of commands
module swl_update_props
  import swl_lpm_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge
) (
    input logic clk_i,
    input logic rst_ni,
    input logic s_update_tvalid_i,
    input logic s_update_tready_o,
    input update_cmd_t s_update_tdata_i,
    input logic m_update_tvalid_o,
    input logic m_update_tready_i,
    input update_rsp_t m_update_tdata_o
);

  `include "swl_formal.svh"

  // Retirement ring plus intake, start and output stages
  localparam int unsigned Depth = 4 * Cfg.num_uctx + 6;
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef struct packed {
    tag_t tag;
    tenant_t tenant;
  } sent_t;

  sent_t [Depth-1:0] sent_q;
  sent_t [Depth-1:0] sent_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic accept;
  logic respond;
  logic stalled_q;
  update_rsp_t stalled_rsp_q;

  // Commands accepted and not yet answered, oldest in entry 0
  assign accept  = s_update_tvalid_i && s_update_tready_o;
  assign respond = m_update_tvalid_o && m_update_tready_i;

  always_comb begin
    sent_d  = sent_q;
    count_d = count_q;
    if (respond && (count_q != '0)) begin
      for (int i = 0; i < Depth - 1; i++) begin
        sent_d[i] = sent_q[i+1];
      end
      count_d = count_d - CountW'(1);
    end
    if (accept && (count_d != CountW'(Depth))) begin
      sent_d[count_d] = '{tag: s_update_tdata_i.tag, tenant: s_update_tdata_i.tenant};
      count_d = count_d + CountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      stalled_q <= 1'b0;
    end else begin
      count_q   <= count_d;
      stalled_q <= m_update_tvalid_o && !m_update_tready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sent_q <= sent_d;
    stalled_rsp_q <= m_update_tdata_o;
  end

  // One response per command, in command order
  `SWL_PROVE(InFlightBounded, !accept || (count_q != CountW'(Depth)) || respond)
  `SWL_PROVE(ResponseForCommand, !m_update_tvalid_o || (count_q != '0))
  `SWL_PROVE(
      ResponseInOrder,
      !m_update_tvalid_o || ((m_update_tdata_o.tag == sent_q[0].tag) && (m_update_tdata_o.tenant == sent_q[0].tenant)))
  `SWL_PROVE(ResponseStable,
             !stalled_q || (m_update_tvalid_o && (m_update_tdata_o == stalled_rsp_q)))

endmodule
