// =============================================================================
// fhc_lzc.sv : leading-zero counter of any width
// =============================================================================

module fhc_lzc
  import fhc_pkg::*;
#(
    parameter  fhc_cfg_t    CFG     = FHC_CFG_DEFAULT,
    parameter  int unsigned WIDTH   = 16,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] value,
    output logic [COUNT_W-1:0] count
);

  // Highest set bit wins, zero input counts WIDTH
  always_comb begin
    count = COUNT_W'(WIDTH);
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (value[i]) count = COUNT_W'(WIDTH - 1 - i);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Unknown inputs before reset are skipped
  always_comb begin
    if (!$isunknown(value)) begin
      if (value == '0) begin
        a_zero_count :
        assert final (count == COUNT_W'(WIDTH))
        else $error("zero input must count %0d", WIDTH);
      end else begin
        a_leading_one :
        assert final (count < COUNT_W'(WIDTH) && (value >> (WIDTH - 1 - int'(count))) == WIDTH'(1))
        else $error("count %0d does not mark the leading one of %h", count, value);
      end
    end
  end
`endif

endmodule
