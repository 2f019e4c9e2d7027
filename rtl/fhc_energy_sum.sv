// =============================================================================
// fhc_energy_sum.sv : PRB sum of squares over two beats
// =============================================================================

module fhc_energy_sum
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t    CFG   = FHC_CFG_DEFAULT,
    parameter int unsigned IN_W  = 10,
    parameter int unsigned SUM_W = 2 * IN_W + 3
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [BEAT_COMPS-1:0][IN_W-1:0] value,
    input  logic [BEAT_COMPS-1:0]           over,
    output logic [     SUM_W-1:0]           prb_energy,
    output logic                            prb_over
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned PROD_W = 2 * IN_W;
  localparam int unsigned SQ_W = PROD_W - 1;
  localparam int unsigned PAIRS = BEAT_COMPS / 2;
  localparam int unsigned QUADS = BEAT_COMPS / 4;

  // ===========================================================================
  // Squares
  // ===========================================================================

  logic signed [BEAT_COMPS-1:0][PROD_W-1:0] product;
  logic        [BEAT_COMPS-1:0][  SQ_W-1:0] square_q;
  logic                                     square_over_q;

  for (genvar lane = 0; lane < BEAT_COMPS; lane++) begin : g_square
    assign product[lane] = $signed(value[lane]) * $signed(value[lane]);
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < BEAT_COMPS; lane++) begin
      square_q[lane] <= product[lane][SQ_W-1:0];
    end
    square_over_q <= |over;
  end

  // ===========================================================================
  // Twelve-way sum
  // ===========================================================================

  logic [PAIRS-1:0][SUM_W-1:0] pair_q;
  logic [QUADS-1:0][SUM_W-1:0] quad_q;
  logic [SUM_W-1:0]            beat_q;
  logic                        pair_over_q;
  logic                        quad_over_q;
  logic                        beat_over_q;

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_q[pair] <= SUM_W'(square_q[2*pair]) + SUM_W'(square_q[2*pair+1]);
    end
    pair_over_q <= square_over_q;
  end

  always_ff @(posedge clk) begin
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_q[quad] <= pair_q[2*quad] + pair_q[2*quad+1];
    end
    quad_over_q <= pair_over_q;
  end

  always_ff @(posedge clk) begin
    beat_q      <= quad_q[0] + quad_q[1] + quad_q[2];
    beat_over_q <= quad_over_q;
  end

  // ===========================================================================
  // Beat A plus beat B
  // ===========================================================================

  // Beat B always follows beat A on the next cycle, so the previous beat sum
  // is beat A whenever beat B is in the last stage.
  logic [SUM_W-1:0] prev_beat_q;
  logic             prev_over_q;

  always_ff @(posedge clk) begin
    prev_beat_q <= beat_q;
    prev_over_q <= beat_over_q;
    prb_energy  <= beat_q + prev_beat_q;
    prb_over    <= beat_over_q | prev_over_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (BEAT_COMPS == 12)
    else $fatal(1, "sum tree is built for twelve lanes");
    assert (SUM_W >= 2 * IN_W + 3)
    else $fatal(1, "sum too narrow for 24 squares");
  end

  // The sum registers have no reset, so a random start state can hold sums
  // that no input produces. The check waits until every stage has been
  // loaded from the squares since the reset ended.
  localparam int unsigned FILL_STAGES = 5;

  logic [FILL_STAGES-1:0] stage_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[FILL_STAGES-2:0], 1'b1};
    end
  end

  a_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid_q[FILL_STAGES-1] && !$isunknown({beat_q, prev_beat_q})
      |=> prb_energy >= $past(beat_q))
  else $error("PRB energy sum wrapped");
`endif

endmodule
