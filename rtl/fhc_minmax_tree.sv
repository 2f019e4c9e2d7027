// =============================================================================
// fhc_minmax_tree.sv : balanced maximum and minimum reduction trees
// =============================================================================

module fhc_minmax_tree
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t    CFG   = FHC_CFG_DEFAULT,
    parameter int unsigned COUNT = 4
) (
    input  fhc_comp_t [COUNT-1:0] in_high,
    input  fhc_comp_t [COUNT-1:0] in_low,
    output fhc_comp_t             out_max,
    output fhc_comp_t             out_min
);

  // verilog_format: off
  localparam int unsigned LEAVES = 1 << $clog2(COUNT);

  localparam fhc_comp_t COMP_LOWEST  = {1'b1, {(COMP_W - 1) {1'b0}}};
  localparam fhc_comp_t COMP_HIGHEST = {1'b0, {(COMP_W - 1) {1'b1}}};
  // verilog_format: on

  typedef fhc_comp_t [LEAVES-1:0] leaves_t;

  // Pairs are reduced level by level, so the depth is log2 of the count
  function automatic fhc_comp_t reduce(input leaves_t values, input logic take_max);
    leaves_t level = values;
    for (int unsigned span = LEAVES / 2; span > 0; span /= 2) begin
      for (int unsigned node = 0; node < span; node++) begin
        if (take_max) begin
          level[node] = (level[2*node] > level[2*node+1]) ? level[2*node] : level[2*node+1];
        end else begin
          level[node] = (level[2*node] < level[2*node+1]) ? level[2*node] : level[2*node+1];
        end
      end
    end
    return level[0];
  endfunction

  // ===========================================================================
  // Leaves, padded with neutral values
  // ===========================================================================

  leaves_t high_leaves;
  leaves_t low_leaves;

  always_comb begin
    high_leaves = {LEAVES{COMP_LOWEST}};
    low_leaves = {LEAVES{COMP_HIGHEST}};
    high_leaves[COUNT-1:0] = in_high;
    low_leaves[COUNT-1:0] = in_low;
  end

  // ===========================================================================
  // Trees
  // ===========================================================================

  assign out_max = reduce(high_leaves, 1'b1);
  assign out_min = reduce(low_leaves, 1'b0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Unknown inputs before reset are skipped
  always_comb begin
    for (int unsigned i = 0; i < COUNT && !$isunknown({in_high, in_low}); i++) begin
      a_max_bound :
      assert final (out_max >= in_high[i])
      else $error("maximum %0d below input %0d", out_max, in_high[i]);
      a_min_bound :
      assert final (out_min <= in_low[i])
      else $error("minimum %0d above input %0d", out_min, in_low[i]);
    end
  end
`endif

endmodule
