// =============================================================================
// fhc_bfw_beam_table.sv : beam weight table with staging and valid bits
// =============================================================================

module fhc_bfw_beam_table
  import fhc_bfw_pkg::*;
#(
    parameter fhc_bfw_cfg_t CFG = FHC_BFW_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Beam weights
    input  logic                     s_axis_bfw_tvalid,
    output logic                     s_axis_bfw_tready,
    input  logic [WEIGHT_DATA_W-1:0] s_axis_bfw_tdata,
    input  logic [WEIGHT_USER_W-1:0] s_axis_bfw_tuser,
    input  logic                     s_axis_bfw_tlast,

    input bfw_ctrl_t ctrl,

    // Row reads
    input  logic                           rd_en,
    input  logic [             BEAM_W-1:0] rd_beam,
    input  logic                           rd_count,
    output logic [CFG.antennas*CPLX_W-1:0] rd_row,
    output logic                           rd_loaded,

    // PRB boundaries
    output logic request,
    input  logic boundary,

    output bfw_evt_t evt,
    output logic     busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned ROW_W  = CFG.antennas * CPLX_W;
  localparam int unsigned BEATS  = CFG.antennas / WEIGHTS_PER_BEAT;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  localparam logic [BEAT_W-1:0] LAST_BEAT  = BEAT_W'(BEATS - 1);
  localparam logic [  BEAM_W:0] BEAM_COUNT = (BEAM_W + 1)'(CFG.beams);
  // verilog_format: on

  // ===========================================================================
  // Transfer framing
  // ===========================================================================

  logic              open_q;
  logic              drop_q;
  logic [BEAT_W-1:0] beat_q;
  logic [BEAM_W-1:0] beam_q;

  logic              take;
  logic              first_beat;
  logic [BEAM_W-1:0] beam_id;
  logic              beam_out_of_range;
  logic              user_changed;
  logic              early_last;
  logic              missing_last;
  logic              frame_bad;
  logic              frame_discard;
  logic              complete;

  assign take = s_axis_bfw_tvalid && s_axis_bfw_tready;
  assign first_beat = !open_q;
  assign beam_id = first_beat ? s_axis_bfw_tuser : beam_q;
  assign beam_out_of_range = first_beat && ({1'b0, s_axis_bfw_tuser} >= BEAM_COUNT);
  assign user_changed = !first_beat && (s_axis_bfw_tuser != beam_q);
  assign early_last = s_axis_bfw_tlast && (beat_q != LAST_BEAT);
  assign missing_last = !s_axis_bfw_tlast && (beat_q == LAST_BEAT);

  // A transfer is counted at its first bad beat and then dropped through TLAST
  assign frame_bad = !drop_q && (beam_out_of_range || user_changed || early_last || missing_last);
  assign frame_discard = take && frame_bad;
  assign complete = take && !drop_q && !frame_bad && s_axis_bfw_tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      drop_q <= 1'b0;
      beat_q <= '0;
    end else if (take) begin
      if (s_axis_bfw_tlast) begin
        open_q <= 1'b0;
        drop_q <= 1'b0;
        beat_q <= '0;
      end else if (drop_q || frame_bad) begin
        open_q <= 1'b1;
        drop_q <= 1'b1;
        beat_q <= '0;
      end else begin
        open_q <= 1'b1;
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && first_beat) begin
      beam_q <= s_axis_bfw_tuser;
    end
  end

  // ===========================================================================
  // Staging register
  // ===========================================================================

  logic [ ROW_W-1:0] staging_q;
  logic [BEAM_W-1:0] staged_beam_q;

  always_ff @(posedge clk) begin
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      if (take && !drop_q && beat_q == BEAT_W'(beat)) begin
        staging_q[beat*WEIGHT_DATA_W+:WEIGHT_DATA_W] <= s_axis_bfw_tdata;
      end
    end
    if (complete) begin
      staged_beam_q <= beam_id;
    end
  end

  // ===========================================================================
  // Boundary writes and clears
  // ===========================================================================

  logic staged_q;
  logic clear_pending_q;
  logic ready_q;

  logic clear_request;
  logic clear_now;
  logic write_now;
  logic clear_discard;
  logic staged_next;
  logic clear_pending_next;

  // The clear pulse discards a staged beam even when it is a boundary, so a
  // beam never meets a clear in one cycle.
  assign clear_request      = clear_pending_q || ctrl.clear_beams;
  assign clear_now          = boundary && clear_request;
  assign write_now          = boundary && staged_q && !clear_request;
  assign clear_discard      = staged_q && ctrl.clear_beams;

  assign staged_next        = complete || (staged_q && !write_now && !clear_discard);
  assign clear_pending_next = clear_request && !boundary;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q        <= 1'b0;
      clear_pending_q <= 1'b0;
      ready_q         <= 1'b0;
    end else begin
      staged_q        <= staged_next;
      clear_pending_q <= clear_pending_next;
      ready_q         <= !staged_next && !clear_pending_next;
    end
  end

  // The clear pulse comes straight from the register flop, and TREADY must
  // already be low in its cycle.
  assign s_axis_bfw_tready = ready_q && !ctrl.clear_beams;
  assign request = staged_q || clear_request;

  // ===========================================================================
  // Valid bits
  // ===========================================================================

  logic [BEAM_DEPTH-1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear_now) begin
      valid_q <= '0;
    end else if (write_now) begin
      valid_q[staged_beam_q] <= 1'b1;
    end
  end

  // ===========================================================================
  // Row storage
  // ===========================================================================

  logic              ram_en;
  logic [BEAM_W-1:0] ram_addr;

  assign ram_en   = rd_en || write_now;
  assign ram_addr = write_now ? staged_beam_q : rd_beam;

  fhc_ram_1rw #(
      .DEPTH(BEAM_DEPTH),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (ram_en),
      .we     (write_now),
      .addr   (ram_addr),
      .wr_data(staging_q),
      .rd_data(rd_row)
  );

  // ===========================================================================
  // Read flags and events
  // ===========================================================================

  logic loaded_q;
  logic unloaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q   <= 1'b0;
      unloaded_q <= 1'b0;
    end else begin
      unloaded_q <= rd_en && rd_count && !valid_q[rd_beam];
      if (rd_en) begin
        loaded_q <= valid_q[rd_beam];
      end
    end
  end

  assign rd_loaded = loaded_q;

  always_comb begin
    evt                  = '0;
    evt.unloaded         = unloaded_q;
    evt.weight_written   = write_now;
    evt.weight_discarded = frame_discard || clear_discard;
  end

  assign busy = open_q || staged_q || clear_request;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  // Weight transfers are taken whatever the enable
  logic unused_inputs;

  assign unused_inputs = ctrl.enable;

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

  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    s_axis_bfw_tready |-> !staged_q && !clear_pending_q && !ctrl.clear_beams)
  else $error("weight port ready with a staged beam or a clear pending");

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !(rd_en && boundary && (write_now || clear_now)))
  else $error("row read in a boundary cycle that writes the table");

  a_valid_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) valid_q != $past(
      valid_q
  ) |-> $past(
      boundary
  ))
  else $error("valid bits changed outside a PRB boundary");

  a_staged_or_clear :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(staged_q && clear_pending_q))
  else $error("staged beam kept while a clear is pending");

  a_one_discard :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !(frame_discard && clear_discard))
  else $error("two weight discards in one cycle");

  a_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(beat_q) < BEATS && (open_q || beat_q == '0) && (open_q || !drop_q))
  else $error("weight framing state out of range");

  a_staged_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    staged_q |-> {1'b0, staged_beam_q} < BEAM_COUNT)
  else $error("staged beam outside the beam count");

`ifdef FHC_ASSUME_AXI_INPUTS
  a_bfw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    s_axis_bfw_tvalid && !s_axis_bfw_tready |=> s_axis_bfw_tvalid
      && $stable(
      s_axis_bfw_tdata
  ) && $stable(
      s_axis_bfw_tuser
  ) && $stable(
      s_axis_bfw_tlast
  ))
  else $error("weight master changed a held beat");
`endif
`endif

endmodule
