// =============================================================================
// fhc_mulaw_lane.sv : one component's mu-law code
// =============================================================================

module fhc_mulaw_lane
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t    CFG    = FHC_CFG_DEFAULT,
    parameter int unsigned MANT_W = 4
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic signed [ COMP_W-1:0] comp,
    input  logic        [SHIFT_W-1:0] shift,
    output logic        [ MANT_W+3:0] code
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SEG_W = 3;
  localparam int unsigned MAG_W = COMP_W;
  localparam int unsigned NORM_W = COMP_W - 1;
  localparam int unsigned FIELD_W = SEG_W + MANT_W;
  localparam int unsigned CODE_W = 1 + FIELD_W;
  localparam int unsigned SEG_LOW = 8;
  localparam int unsigned GUARD_BIT = NORM_W - 2 - MANT_W;
  localparam int unsigned NORM_SHIFT_W = 3;

  localparam logic [NORM_SHIFT_W-1:0] LINEAR_SHIFT = NORM_SHIFT_W'(NORM_W - SEG_LOW);
  localparam logic [FIELD_W-1:0] FIELD_MAX = '1;

  // ===========================================================================
  // Stage 1: shift and magnitude
  // ===========================================================================

  logic signed [COMP_W-1:0] shifted;
  logic                     negative;
  logic        [ MAG_W-1:0] magnitude;

  assign shifted   = comp <<< shift;
  assign negative  = shifted[COMP_W-1];
  // 32768 from -32768 still fits the unsigned 16-bit magnitude
  assign magnitude = negative ? MAG_W'(-shifted) : MAG_W'(shifted);

  logic             sign_s1;
  logic [MAG_W-1:0] magnitude_s1;

  always_ff @(posedge clk) begin
    sign_s1      <= negative;
    magnitude_s1 <= magnitude;
  end

  // ===========================================================================
  // Stage 2: leading one, normalize, round bits
  // ===========================================================================

  // Leading-one detection, normalization and the rounding increment that may
  // carry into the exponent follow the add/subtract datapath of
  // "Realizzazione di una Unità Floating Point (FPU)", Section 4.6. Segment 0
  // plays the part of the denormal range and shares segment 1's step.
  logic [       SEG_W-1:0] segment;
  logic [NORM_SHIFT_W-1:0] norm_shift;
  logic [      NORM_W-1:0] normalized;
  logic                    guard;
  logic                    sticky;
  logic                    round_up;
  logic                    saturate;

  always_comb begin
    segment = '0;
    for (int bit_index = SEG_LOW; bit_index < NORM_W; bit_index++) begin
      if (magnitude_s1[bit_index]) begin
        segment = SEG_W'(bit_index - SEG_LOW + 1);
      end
    end
  end

  assign norm_shift = (segment == '0) ? LINEAR_SHIFT - 1'b1 : LINEAR_SHIFT - segment;
  assign normalized = NORM_W'(magnitude_s1 << norm_shift);
  assign saturate   = magnitude_s1[MAG_W-1];

  assign guard      = normalized[GUARD_BIT];
  assign sticky     = |normalized[GUARD_BIT-1:0];
  assign round_up   = guard & (sticky | normalized[GUARD_BIT+1]);

  logic               sign_s2;
  logic               saturate_s2;
  logic               round_up_s2;
  logic [FIELD_W-1:0] field_s2;

  always_ff @(posedge clk) begin
    sign_s2     <= sign_s1;
    saturate_s2 <= saturate;
    round_up_s2 <= round_up;
    field_s2    <= {segment, normalized[NORM_W-2-:MANT_W]};
  end

  // ===========================================================================
  // Stage 3: round, carry, saturate
  // ===========================================================================

  logic [FIELD_W:0] rounded;

  assign rounded = {1'b0, field_s2} + (FIELD_W + 1)'(round_up_s2);

  always_ff @(posedge clk) begin
    code <= {sign_s2, (saturate_s2 | rounded[FIELD_W]) ? FIELD_MAX : rounded[FIELD_W-1:0]};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The datapath registers have no reset, so a random start state can hold
  // values that no input produces. The checks wait until every stage has
  // been loaded since the reset ended.
  localparam int unsigned FILL_CYCLES = 3;

  logic [FILL_CYCLES-1:0] stage_valid_q;
  logic                   settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[FILL_CYCLES-2:0], 1'b1};
    end
  end

  assign settled = stage_valid_q[FILL_CYCLES-1];

  // Skip time 0, where one simulator evaluates assertions on random start values
  logic checks_off;

  assign checks_off = !rst_n || !settled || $time == 0;

  // Decoded magnitude of a code, and half its step
  function automatic int unsigned decode_magnitude(input logic [FIELD_W-1:0] field);
    int unsigned seg;
    int unsigned mant;
    seg  = int'(field[FIELD_W-1-:SEG_W]);
    mant = int'(field[MANT_W-1:0]);
    if (seg == 0) return mant << (8 - MANT_W);
    return ((1 << MANT_W) + mant) << (8 - MANT_W + seg - 1);
  endfunction

  function automatic int unsigned half_step(input logic [SEG_W-1:0] seg);
    if (seg == '0) return 1 << (7 - MANT_W);
    return 1 << (7 - MANT_W + int'(seg) - 1);
  endfunction

  localparam int unsigned CODE_MAX = ((1 << MANT_W) * 2 - 1) << (8 - MANT_W + 6);

  logic        [MAG_W-1:0] magnitude_s2;
  logic        [MAG_W-1:0] magnitude_s3;
  int unsigned             decoded;
  int unsigned             distance;
  int unsigned             allowed;

  always_ff @(posedge clk) begin
    magnitude_s2 <= magnitude_s1;
    magnitude_s3 <= magnitude_s2;
  end

  assign decoded = decode_magnitude(code[FIELD_W-1:0]);
  assign allowed = half_step(code[FIELD_W-1-:SEG_W]);
  assign distance = (int'(magnitude_s3) > decoded) ? int'(magnitude_s3) - decoded
                                                   : decoded - int'(magnitude_s3);

  a_code_sign :
  assert property (@(posedge clk) disable iff (checks_off) code[CODE_W-1] == $past(sign_s2))
  else $error("mu-law sign lost");

  a_code_error :
  assert property (@(posedge clk) disable iff (checks_off)
    int'(magnitude_s3) < CODE_MAX |-> distance <= allowed)
  else $error("mu-law code off by more than half a step");

  a_code_saturated :
  assert property (@(posedge clk) disable iff (checks_off)
    int'(magnitude_s3) >= CODE_MAX |-> code[FIELD_W-1:0] == FIELD_MAX)
  else $error("mu-law code not saturated");
`endif

endmodule
