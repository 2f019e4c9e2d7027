// =============================================================================
// fhc_bfw_egress.sv : result slots and antenna output port
// =============================================================================

module fhc_bfw_egress
  import fhc_bfw_pkg::*;
#(
    parameter fhc_bfw_cfg_t CFG    = FHC_BFW_CFG_DEFAULT,
    parameter type          meta_t = bfw_meta_t
) (
    input logic clk,
    input logic rst_n,

    // Results of a pass
    input  logic                                          result_valid,
    input  logic  [ RSLOT_W-1:0]                          result_rslot,
    input  meta_t                                         result_meta,
    input  logic  [HALF_RES-1:0][CFG.antennas*CPLX_W-1:0] result_data,
    input  logic  [HALF_RES-1:0]                          result_sat,
    output logic                                          credit_return,

    // Antenna samples
    output logic                           m_axis_out_tvalid,
    input  logic                           m_axis_out_tready,
    output logic [CFG.antennas*CPLX_W-1:0] m_axis_out_tdata,
    output logic [         OUT_USER_W-1:0] m_axis_out_tuser,
    output logic                           m_axis_out_tlast,

    output bfw_evt_t evt,
    output logic     busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned ROW_W     = CFG.antennas * CPLX_W;
  localparam int unsigned BEAT_W    = $clog2(HALF_RES);
  localparam int unsigned LAST_BEAT = HALF_RES - 1;
  localparam int unsigned LAST_SLOT = RESULT_SLOTS - 1;
  localparam int unsigned LAST_RE   = PRB_RES - 1;
  // verilog_format: on

  function automatic logic [RSLOT_W-1:0] next_slot(input logic [RSLOT_W-1:0] slot);
    return (32'(slot) == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  // ===========================================================================
  // Result slots
  // ===========================================================================

  // Packed, so that synthesis builds them from flops and not as a memory
  logic  [RESULT_SLOTS-1:0]                          slot_full;
  logic  [RESULT_SLOTS-1:0][HALF_RES-1:0][ROW_W-1:0] slot_data;
  logic  [RESULT_SLOTS-1:0][HALF_RES-1:0]            slot_sat;
  meta_t                                             slot_meta   [RESULT_SLOTS];

  logic  [     RSLOT_W-1:0]                          send_slot;
  logic  [      BEAT_W-1:0]                          send_beat;
  logic  [RESULT_SLOTS-1:0]                          send_select;
  logic                                              send_full;
  logic                                              send_end;
  logic                                              bypass;
  logic                                              out_free;
  logic                                              out_load;
  logic                                              take;

  // With every slot empty, the first beat of a new result goes straight to
  // the output register in the cycle the slot is written. This saves the
  // cycle that keeps three slots enough for a MAC depth of up to 11.
  assign send_full = |(slot_full & send_select);
  assign bypass    = result_valid && result_rslot == send_slot && !send_full;
  assign send_end  = 32'(send_beat) == LAST_BEAT;
  assign out_free  = !m_axis_out_tvalid || m_axis_out_tready;
  assign out_load  = out_free && (send_full || bypass);
  assign take      = m_axis_out_tvalid && m_axis_out_tready;

  for (genvar slot = 0; slot < RESULT_SLOTS; slot++) begin : g_slot
    logic write;
    logic clear;

    assign send_select[slot] = 32'(send_slot) == slot;
    assign write             = result_valid && 32'(result_rslot) == slot;
    assign clear             = out_load && send_end && send_select[slot];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_full[slot] <= 1'b0;
      end else if (write) begin
        slot_full[slot] <= 1'b1;
      end else if (clear) begin
        slot_full[slot] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (write) begin
        slot_data[slot] <= result_data;
        slot_sat[slot]  <= result_sat;
        slot_meta[slot] <= result_meta;
      end
    end
  end

  // ===========================================================================
  // Send order
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_slot <= '0;
      send_beat <= '0;
    end else if (out_load) begin
      if (send_end) begin
        send_slot <= next_slot(send_slot);
        send_beat <= '0;
      end else begin
        send_beat <= send_beat + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  meta_t                                   head_meta;
  logic          [HALF_RES-1:0]            head_sat;
  logic          [HALF_RES-1:0][ROW_W-1:0] head_data;
  meta_t                                   send_meta;
  logic                                    send_sat;
  logic          [   ROW_W-1:0]            send_data;
  bfw_out_user_t                           send_user;
  bfw_out_user_t                           out_user;
  logic                                    out_slot_end;

  // Slot and beat selects default to entry 0, so that the unused codes of
  // the pointers read a defined value in simulation and in the netlist alike.
  always_comb begin
    head_meta = slot_meta[0];
    head_sat  = slot_sat[0];
    head_data = slot_data[0];
    for (int slot = 1; slot < RESULT_SLOTS; slot++) begin
      if (32'(send_slot) == slot) begin
        head_meta = slot_meta[slot];
        head_sat  = slot_sat[slot];
        head_data = slot_data[slot];
      end
    end
  end

  always_comb begin
    if (bypass) begin
      send_meta = result_meta;
      send_sat  = result_sat[0];
      send_data = result_data[0];
    end else begin
      send_meta = head_meta;
      send_sat  = head_sat[0];
      send_data = head_data[0];
      for (int beat = 1; beat < HALF_RES; beat++) begin
        if (32'(send_beat) == beat) begin
          send_sat  = head_sat[beat];
          send_data = head_data[beat];
        end
      end
    end
  end

  always_comb begin
    send_user            = '0;
    send_user.saturated  = send_sat;
    send_user.re         = send_meta.half ? RE_W'(HALF_RES) + RE_W'(send_beat) : RE_W'(send_beat);
    send_user.prb        = send_meta.prb;
    send_user.section_id = send_meta.section_id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_out_tvalid <= 1'b0;
      m_axis_out_tlast  <= 1'b0;
      out_user          <= '0;
      out_slot_end      <= 1'b0;
    end else if (out_free) begin
      m_axis_out_tvalid <= out_load;
      if (out_load) begin
        m_axis_out_tlast <= send_meta.section_last && send_meta.half && send_end;
        out_user         <= send_user;
        out_slot_end     <= send_end;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      m_axis_out_tdata <= send_data;
    end
  end

  assign m_axis_out_tuser = out_user;

  // ===========================================================================
  // Credits, events and busy
  // ===========================================================================

  assign credit_return = take && out_slot_end;

  always_comb begin
    evt           = '0;
    evt.beat      = take;
    evt.saturated = take && out_user.saturated;
    evt.prb       = take && 32'(out_user.re) == LAST_RE;
    evt.section   = take && m_axis_out_tlast;
  end

  assign busy = |slot_full || m_axis_out_tvalid;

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

  // Slot the sequencer must fill next
  logic [RSLOT_W-1:0] fill_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_slot <= '0;
    end else if (result_valid) begin
      fill_slot <= next_slot(fill_slot);
    end
  end

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    result_valid |-> result_rslot == fill_slot)
  else $error("result slot %0d written out of order, expected %0d", result_rslot, fill_slot);

  a_result_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    result_valid |-> 32'(result_rslot) < RESULT_SLOTS && !slot_full[result_rslot])
  else $error("result written into occupied slot %0d", result_rslot);

  a_send_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    slot_full != '0 |-> slot_full[send_slot])
  else $error("occupied result slot skipped");

  a_send_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(send_slot) < RESULT_SLOTS && 32'(send_beat) < HALF_RES)
  else $error("send position out of range");

  a_bypass_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    bypass |-> slot_full == '0 && send_beat == '0)
  else $error("result bypass with a slot still occupied");

  a_mid_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    send_beat != '0 |-> slot_full[send_slot])
  else $error("result slot freed before its last beat");

  a_credits_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $countones(
      slot_full
  ) + 32'(m_axis_out_tvalid && out_slot_end) <= RESULT_SLOTS)
  else $error("more result slots held than exist");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_out_tvalid && !m_axis_out_tready |=>
      m_axis_out_tvalid && $stable(
      m_axis_out_tdata
  ) && $stable(
      m_axis_out_tuser
  ) && $stable(
      m_axis_out_tlast
  ))
  else $error("output beat changed while stalled");

  a_tlast_at_prb_end :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_out_tvalid && m_axis_out_tlast |-> 32'(out_user.re) == LAST_RE)
  else $error("TLAST on RE %0d", out_user.re);
`endif

endmodule
