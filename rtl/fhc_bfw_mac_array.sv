// =============================================================================
// fhc_bfw_mac_array.sv : weight and sample distribution, antenna lanes
// =============================================================================

module fhc_bfw_mac_array
  import fhc_bfw_pkg::*;
#(
    parameter fhc_bfw_cfg_t CFG    = FHC_BFW_CFG_DEFAULT,
    parameter type          meta_t = bfw_meta_t,
    parameter type          step_t = bfw_step_t
) (
    input logic clk,
    input logic rst_n,

    // Step and its read data
    input logic                            step_valid,
    input step_t                           step,
    input logic  [      SAMPLE_DATA_W-1:0] samples,
    input logic  [CFG.antennas*CPLX_W-1:0] weights,
    input logic                            weights_valid,

    // Rounded results of a pass
    output logic                                          result_valid,
    output logic  [ RSLOT_W-1:0]                          result_rslot,
    output meta_t                                         result_meta,
    output logic  [HALF_RES-1:0][CFG.antennas*CPLX_W-1:0] result_data,
    output logic  [HALF_RES-1:0]                          result_sat,

    output logic busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned LANES        = CFG.antennas;
  localparam int unsigned GROUP_LANES  = 8;
  localparam int unsigned GROUPS       = LANES / GROUP_LANES;
  localparam int unsigned READ_DEPTH   = 1;
  localparam int unsigned SPREAD_DEPTH = 1;
  localparam int unsigned LANE_DEPTH   = 5;
  localparam int unsigned SIDE_DEPTH   = SPREAD_DEPTH + LANE_DEPTH;
  // verilog_format: on

  // ===========================================================================
  // Distribution registers
  // ===========================================================================

  // Samples and step control are copied once per group of eight lanes, so
  // the read data fans out to the group copies and each copy to its own
  // eight lanes only. The copies are equal registers, which synthesis would
  // join back into one without the keep attribute.
  (* keep *)logic [GROUPS-1:0]                           group_valid;
  (* keep *)logic [GROUPS-1:0]                           group_first;
  (* keep *)logic [GROUPS-1:0]                           group_last;
  (* keep *)logic [GROUPS-1:0][ SHIFT_W-1:0]             group_shift;
  (* keep *)logic [GROUPS-1:0][HALF_RES-1:0][CPLX_W-1:0] group_samples;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid <= '0;
      group_first <= '0;
      group_last  <= '0;
    end else begin
      group_valid <= {GROUPS{step_valid}};
      group_first <= {GROUPS{step.first}};
      group_last  <= {GROUPS{step.last}};
    end
  end

  always_ff @(posedge clk) begin
    group_shift   <= {GROUPS{step.shift}};
    group_samples <= {GROUPS{samples}};
  end

  // A beam that is not loaded is applied as zero weights
  logic [LANES-1:0][CPLX_W-1:0] lane_weight;

  always_ff @(posedge clk) begin
    lane_weight <= weights_valid ? weights : '0;
  end

  // ===========================================================================
  // Result sideband
  // ===========================================================================

  logic  [SIDE_DEPTH-1:0]              side_step;
  logic  [SIDE_DEPTH-1:0]              side_last;
  logic  [SIDE_DEPTH-1:0][RSLOT_W-1:0] side_rslot;
  meta_t                               side_meta  [SIDE_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_step <= '0;
      side_last <= '0;
    end else begin
      side_step <= {side_step[SIDE_DEPTH-2:0], step_valid};
      side_last <= {side_last[SIDE_DEPTH-2:0], step_valid && step.last};
    end
  end

  always_ff @(posedge clk) begin
    side_rslot   <= {side_rslot[SIDE_DEPTH-2:0], step.rslot};
    side_meta[0] <= step.meta;
    for (int stage = 1; stage < SIDE_DEPTH; stage++) begin
      side_meta[stage] <= side_meta[stage-1];
    end
  end

  assign result_valid = side_last[SIDE_DEPTH-1];
  assign result_rslot = side_rslot[SIDE_DEPTH-1];
  assign result_meta = side_meta[SIDE_DEPTH-1];

  assign busy = |side_step;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic [   LANES-1:0]                           lane_valid;
  logic [   LANES-1:0][HALF_RES-1:0][CPLX_W-1:0] lane_result;
  logic [   LANES-1:0][HALF_RES-1:0]             lane_sat;
  logic [HALF_RES-1:0][   LANES-1:0]             sat_by_re;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int unsigned GROUP = lane / GROUP_LANES;

    fhc_bfw_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (group_valid[GROUP]),
        .in_first  (group_first[GROUP]),
        .in_last   (group_last[GROUP]),
        .in_shift  (group_shift[GROUP]),
        .in_samples(group_samples[GROUP]),
        .in_weight (lane_weight[lane]),
        .out_valid (lane_valid[lane]),
        .out_result(lane_result[lane]),
        .out_sat   (lane_sat[lane])
    );

    for (genvar re = 0; re < HALF_RES; re++) begin : g_re
      assign result_data[re][lane*CPLX_W+:CPLX_W] = lane_result[lane][re];
      assign sat_by_re[re][lane] = lane_sat[lane][re];
    end
  end

  for (genvar re = 0; re < HALF_RES; re++) begin : g_sat
    assign result_sat[re] = |sat_by_re[re];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (LANES >= GROUP_LANES && LANES % GROUP_LANES == 0)
    else $fatal(1, "antenna count must be a multiple of %0d", GROUP_LANES);
    assert (MAC_DEPTH == READ_DEPTH + SIDE_DEPTH)
    else $fatal(1, "MAC array depth is %0d, package says %0d", READ_DEPTH + SIDE_DEPTH, MAC_DEPTH);
  end

  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  a_lanes_agree :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    lane_valid == {LANES{result_valid}})
  else $error("lane results out of step with the sideband");

  a_rslot_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    step_valid && step.last |-> 32'(step.rslot) < RESULT_SLOTS)
  else $error("step result slot %0d out of range", step.rslot);

  a_step_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) step_valid |-> !$isunknown(
      step
  ) && !$isunknown(
      weights_valid
  ))
  else $error("step or weight valid unknown");
`endif

endmodule
