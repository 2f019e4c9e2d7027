// =============================================================================
// fhc_bfw_cover.sv : test plan cover points bound into fhc_bfw_top
// =============================================================================

module fhc_bfw_cover
  import fhc_bfw_pkg::*;
#(
    parameter fhc_bfw_cfg_t CFG = FHC_BFW_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Top-level ports
    input logic                     s_axis_desc_tvalid,
    input logic                     s_axis_desc_tready,
    input logic                     s_axis_iq_tvalid,
    input logic                     s_axis_iq_tready,
    input logic [SAMPLE_USER_W-1:0] s_axis_iq_tuser,
    input logic                     s_axis_iq_tlast,
    input logic                     s_axis_bfw_tvalid,
    input logic                     s_axis_bfw_tready,
    input logic                     s_axis_bfw_tlast,
    input logic                     m_axis_out_tvalid,
    input logic                     m_axis_out_tready,
    input logic [   OUT_USER_W-1:0] m_axis_out_tuser,
    input logic                     m_axis_out_tlast,
    input logic                     apb_psel,
    input logic                     apb_penable,
    input logic                     apb_pwrite,
    input logic                     apb_pready,
    input logic                     apb_pslverr,
    input logic                     irq
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  bfw_out_user_t out_user;
  logic          desc_take;
  logic          iq_take;
  logic          bfw_take;
  logic          out_take;
  logic          out_take_q;
  logic          apb_done;

  assign out_user  = bfw_out_user_t'(m_axis_out_tuser);
  assign desc_take = s_axis_desc_tvalid & s_axis_desc_tready;
  assign iq_take   = s_axis_iq_tvalid & s_axis_iq_tready;
  assign bfw_take  = s_axis_bfw_tvalid & s_axis_bfw_tready;
  assign out_take  = m_axis_out_tvalid & m_axis_out_tready;
  assign apb_done  = apb_psel & apb_penable & apb_pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_take_q <= 1'b0;
    end else begin
      out_take_q <= out_take;
    end
  end

  // Labels stay on the line of their cover property, where the coverage
  // report finds them, so the formatter leaves these sections alone.
  // verilog_format: off

  // ===========================================================================
  // Descriptors and samples
  // ===========================================================================

  c_desc_taken : cover property (@(posedge clk) disable iff (!rst_n) desc_take);
  c_desc_stalled : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_desc_tvalid && !s_axis_desc_tready);
  c_iq_marked : cover property (@(posedge clk) disable iff (!rst_n)
    iq_take && s_axis_iq_tuser[MARK_BIT]);
  c_iq_last : cover property (@(posedge clk) disable iff (!rst_n) iq_take && s_axis_iq_tlast);
  c_iq_stalled : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_iq_tvalid && !s_axis_iq_tready);

  // ===========================================================================
  // Weights
  // ===========================================================================

  c_weight_beat : cover property (@(posedge clk) disable iff (!rst_n) bfw_take);
  c_weight_last : cover property (@(posedge clk) disable iff (!rst_n) bfw_take && s_axis_bfw_tlast);
  c_weight_stalled : cover property (@(posedge clk) disable iff (!rst_n)
    s_axis_bfw_tvalid && !s_axis_bfw_tready);

  // ===========================================================================
  // Output
  // ===========================================================================

  c_out_beat : cover property (@(posedge clk) disable iff (!rst_n) out_take);
  c_out_back_to_back : cover property (@(posedge clk) disable iff (!rst_n) out_take && out_take_q);
  c_out_held : cover property (@(posedge clk) disable iff (!rst_n)
    m_axis_out_tvalid && !m_axis_out_tready);
  c_out_prb_end : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_user.re == RE_W'(PRB_RES - 1));
  c_out_section_end : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && m_axis_out_tlast);
  c_out_saturated : cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_user.saturated);

  // ===========================================================================
  // Registers
  // ===========================================================================

  c_apb_write : cover property (@(posedge clk) disable iff (!rst_n) apb_done && apb_pwrite);
  c_apb_read : cover property (@(posedge clk) disable iff (!rst_n) apb_done && !apb_pwrite);
  c_apb_error : cover property (@(posedge clk) disable iff (!rst_n) apb_done && apb_pslverr);
  c_irq : cover property (@(posedge clk) disable iff (!rst_n) irq);
  // verilog_format: on

endmodule

bind fhc_bfw_top fhc_bfw_cover #(
    .CFG(CFG)
) u_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_axis_desc_tvalid(s_axis_desc_tvalid),
    .s_axis_desc_tready(s_axis_desc_tready),
    .s_axis_iq_tvalid  (s_axis_iq_tvalid),
    .s_axis_iq_tready  (s_axis_iq_tready),
    .s_axis_iq_tuser   (s_axis_iq_tuser),
    .s_axis_iq_tlast   (s_axis_iq_tlast),
    .s_axis_bfw_tvalid (s_axis_bfw_tvalid),
    .s_axis_bfw_tready (s_axis_bfw_tready),
    .s_axis_bfw_tlast  (s_axis_bfw_tlast),
    .m_axis_out_tvalid (m_axis_out_tvalid),
    .m_axis_out_tready (m_axis_out_tready),
    .m_axis_out_tuser  (m_axis_out_tuser),
    .m_axis_out_tlast  (m_axis_out_tlast),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pwrite        (apb_pwrite),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr),
    .irq               (irq)
);
