// =============================================================================
// fhc_budget_compare.sv : error budget test E * 2^B <= S
// =============================================================================

module fhc_budget_compare
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG = FHC_CFG_DEFAULT
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic [NUM_ERR_CAND-1:0][ERR_ENERGY_W-1:0] err_energy,
    input  logic [NUM_ERR_CAND-1:0]                   err_over,
    input  logic [SIG_ENERGY_W-1:0]                   sig_energy,
    input  logic [    BUDGET_W-1:0]                   budget,
    output logic [NUM_ERR_CAND-1:0]                   pass,
    output logic [NUM_ERR_CAND-1:0][ERR_ENERGY_W-1:0] err_energy_out,
    output logic [SIG_ENERGY_W-1:0]                   sig_energy_out
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BUDGET_MAX = (1 << BUDGET_W) - 1;
  localparam int unsigned SCALED_W = ERR_ENERGY_W + BUDGET_MAX;

  // ===========================================================================
  // Stage 1: scale by 2^B
  // ===========================================================================

  // Any bit of E * 2^B at or above 2^35 exceeds every possible S, so only the
  // low SIG_ENERGY_W bits go on to the compare.
  logic [NUM_ERR_CAND-1:0][    SCALED_W-1:0] scaled;
  logic [NUM_ERR_CAND-1:0][SIG_ENERGY_W-1:0] scaled_low_q;
  logic [NUM_ERR_CAND-1:0]                   too_large_q;
  logic [NUM_ERR_CAND-1:0]                   over_q;
  logic [NUM_ERR_CAND-1:0][ERR_ENERGY_W-1:0] energy_q;
  logic [SIG_ENERGY_W-1:0]                   sig_q;

  for (genvar cand = 0; cand < NUM_ERR_CAND; cand++) begin : g_scale
    assign scaled[cand] = SCALED_W'(err_energy[cand]) << budget;
  end

  always_ff @(posedge clk) begin
    for (int cand = 0; cand < NUM_ERR_CAND; cand++) begin
      scaled_low_q[cand] <= scaled[cand][SIG_ENERGY_W-1:0];
      too_large_q[cand]  <= |scaled[cand][SCALED_W-1:SIG_ENERGY_W];
      over_q[cand]       <= err_over[cand];
      energy_q[cand]     <= err_energy[cand];
    end
    sig_q <= sig_energy;
  end

  // ===========================================================================
  // Stage 2: compare
  // ===========================================================================

  always_ff @(posedge clk) begin
    for (int cand = 0; cand < NUM_ERR_CAND; cand++) begin
      pass[cand]           <= !over_q[cand] && !too_large_q[cand] && (scaled_low_q[cand] <= sig_q);
      err_energy_out[cand] <= over_q[cand] ? '1 : energy_q[cand];
    end
    sig_energy_out <= sig_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar cand = 0; cand < NUM_ERR_CAND; cand++) begin : g_check
    a_zero_error_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
      err_energy[cand] == '0 && !err_over[cand] |-> ##2 pass[cand])
    else $error("zero error energy failed the budget");

    a_over_fails :
    assert property (@(posedge clk) disable iff (!rst_n)
      err_over[cand] |-> ##2 !pass[cand] && err_energy_out[cand] == '1)
    else $error("out-of-bound candidate passed");
  end
`endif

endmodule
