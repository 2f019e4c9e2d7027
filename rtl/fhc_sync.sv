// =============================================================================
// fhc_sync.sv : synchronizer wrapper for asynchronous level inputs
// =============================================================================

module fhc_sync #(
    parameter int unsigned STAGES      = 2,
    parameter logic        RESET_VALUE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input  logic async_in,
    output logic sync_out
);

  // ===========================================================================
  // Flop chain
  // ===========================================================================

  // A library synchronizer cell replaces this chain where the flow has one.
  logic [STAGES-1:0] chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_q <= {STAGES{RESET_VALUE}};
    end else begin
      chain_q <= {chain_q[STAGES-2:0], async_in};
    end
  end

  assign sync_out = chain_q[STAGES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "a synchronizer needs at least two stages");
  end
`endif

endmodule
