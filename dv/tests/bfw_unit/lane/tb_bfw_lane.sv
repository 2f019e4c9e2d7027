// =============================================================================
// tb_bfw_lane.sv : applicator lane wrapper with flat ports
// =============================================================================

module tb_bfw_lane
  import fhc_bfw_pkg::*;
#(
    localparam fhc_bfw_cfg_t CFG    = FHC_BFW_CFG_DEFAULT,
    localparam int unsigned  DATA_W = HALF_RES * CPLX_W
) (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic               in_first,
    input logic               in_last,
    input logic [SHIFT_W-1:0] in_shift,
    input logic [ DATA_W-1:0] in_samples,
    input logic [ CPLX_W-1:0] in_weight,

    output logic                out_valid,
    output logic [  DATA_W-1:0] out_result,
    output logic [HALF_RES-1:0] out_sat,

    // Cycles from a last step to its results, from the package
    output logic [7:0] lane_depth
);

  logic [HALF_RES-1:0][CPLX_W-1:0] samples;
  logic [HALF_RES-1:0][CPLX_W-1:0] result;
  logic                            dut_rst_n;

  // Hold the lane in reset until the testbench's first reset. The random
  // start state can show a clock edge at time zero with rst_n high.
  logic                            reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n & reset_seen;
  assign samples   = in_samples;

  fhc_bfw_lane #(
      .CFG(CFG)
  ) u_dut (
      .clk       (clk),
      .rst_n     (dut_rst_n),
      .in_valid  (in_valid),
      .in_first  (in_first),
      .in_last   (in_last),
      .in_shift  (in_shift),
      .in_samples(samples),
      .in_weight (in_weight),
      .out_valid (out_valid),
      .out_result(result),
      .out_sat   (out_sat)
  );

  assign out_result = result;
  assign lane_depth = 8'(MAC_DEPTH - 2);

endmodule
