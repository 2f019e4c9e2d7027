// =============================================================================
// fhc_ru_dl_out.sv : downlink PRB FIFO and sample port
// =============================================================================

module fhc_ru_dl_out
  import fhc_ru_pkg::*;
#(
    parameter type prb_t = ru_dl_prb_t
) (
    input logic clk,
    input logic rst_n,

    // Expanded PRBs
    input logic prb_valid,
    input prb_t prb,

    // Downlink samples
    output logic                     m_axis_dl_tvalid,
    input  logic                     m_axis_dl_tready,
    output logic [SAMPLE_DATA_W-1:0] m_axis_dl_tdata,
    output logic [    DL_USER_W-1:0] m_axis_dl_tuser,
    output logic                     m_axis_dl_tlast,

    output logic       credit_return,
    output ru_dl_evt_t evt,
    output logic       busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned COUNT_W = $clog2(DL_PRB_SLOTS + 1);

  // ===========================================================================
  // PRB FIFO
  // ===========================================================================

  prb_t               head;
  logic               pop;
  logic               full;
  logic               empty;
  logic [COUNT_W-1:0] count;

  fhc_fifo #(
      .data_t(prb_t),
      .DEPTH (DL_PRB_SLOTS)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (prb_valid),
      .push_data(prb),
      .pop      (pop),
      .head     (head),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // ===========================================================================
  // Beat order
  // ===========================================================================

  logic second;
  logic out_free;
  logic out_load;
  logic take;

  assign out_free = !m_axis_dl_tvalid || m_axis_dl_tready;
  assign out_load = out_free && !empty;
  assign pop      = out_load && second;
  assign take     = m_axis_dl_tvalid && m_axis_dl_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
    end else if (out_load) begin
      second <= !second;
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  ru_dl_user_t send_user;
  ru_dl_user_t out_user;

  always_comb begin
    send_user        = '0;
    send_user.mark   = head.first && !second;
    send_user.stream = head.stream;
    send_user.prb    = head.prb;
    send_user.seq    = head.seq;
    send_user.fill   = head.fill;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_dl_tvalid <= 1'b0;
      m_axis_dl_tlast  <= 1'b0;
      out_user         <= '0;
    end else if (out_free) begin
      m_axis_dl_tvalid <= !empty;
      if (!empty) begin
        m_axis_dl_tlast <= second && head.last;
        out_user        <= send_user;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      if (second) begin
        m_axis_dl_tdata <= head.comps[PRB_COMPS-1:BEAT_COMPS];
      end else begin
        m_axis_dl_tdata <= head.comps[BEAT_COMPS-1:0];
      end
    end
  end

  assign m_axis_dl_tuser = out_user;

  // ===========================================================================
  // Credits, events and busy
  // ===========================================================================

  // The slot is free once beat B has left it for the output register
  assign credit_return   = pop;

  always_comb begin
    evt         = '0;
    evt.section = take && m_axis_dl_tlast;
  end

  assign busy = !empty || m_axis_dl_tvalid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  // Reset shadows of the slots held and of the beat on the output
  logic [  COUNT_W-1:0] held;
  logic                 out_second;
  logic [DL_USER_W-1:1] first_fields;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held         <= '0;
      out_second   <= 1'b0;
      first_fields <= '0;
    end else begin
      held <= held + COUNT_W'(prb_valid) - COUNT_W'(credit_return);
      if (out_load) begin
        out_second <= second;
        if (!second) begin
          first_fields <= send_user[DL_USER_W-1:1];
        end
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) prb_valid |-> !full)
  else $error("expanded PRB with every slot taken, credits overrun");

  a_prb_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) prb_valid |-> !$isunknown(prb))
  else $error("expanded PRB with unknown bits");

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) held == count)
  else $error("credits returned %0d slots, FIFO holds %0d", held, count);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_dl_tvalid && !m_axis_dl_tready |=>
      m_axis_dl_tvalid && $stable(
      m_axis_dl_tdata
  ) && $stable(
      m_axis_dl_tuser
  ) && $stable(
      m_axis_dl_tlast
  ))
  else $error("output beat changed while held");

  a_mark_on_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_dl_tvalid && out_user.mark |-> !out_second)
  else $error("mark on beat B");

  a_tlast_on_beat_b :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_dl_tvalid && m_axis_dl_tlast |-> out_second)
  else $error("TLAST on beat A");

  a_beats_agree :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_dl_tvalid && out_second |-> out_user[DL_USER_W-1:1] == first_fields && !out_user.mark)
  else $error("beat B sideband differs from beat A");
`endif

endmodule
