// =============================================================================
// fhc_prb_exponent.sv : per-PRB BFP exponents and mu-law shift
// =============================================================================

module fhc_prb_exponent
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG   = FHC_CFG_DEFAULT,
    parameter type      in_t  = fhc_beat_t,
    parameter type      out_t = fhc_exp_beat_t
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input in_t  in_beat,

    output logic out_valid,
    output out_t out_beat,

    output logic busy
);

  // verilog_format: off
  // Beat B in to beat A out, in cycles
  localparam int unsigned LATENCY     = 4;
  localparam int unsigned MAX_LATENCY = 6;

  localparam int unsigned GROUP_SIZE = 4;
  localparam int unsigned GROUPS     = BEAT_COMPS / GROUP_SIZE;
  localparam int unsigned MAG_W      = COMP_W - 1;
  localparam int unsigned LEN_W      = $clog2(MAG_W + 1);
  localparam int unsigned MAX_EXP    = 9;

  localparam fhc_comp_t COMP_LOWEST  = {1'b1, {(COMP_W - 1) {1'b0}}};
  localparam fhc_comp_t COMP_HIGHEST = {1'b0, {(COMP_W - 1) {1'b1}}};
  // verilog_format: on

  typedef logic [NUM_BFP-1:0][EXP_W-1:0] exps_t;

  // ===========================================================================
  // Beat A hold
  // ===========================================================================

  in_t  held_a;
  logic a_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_pending <= 1'b0;
    end else if (in_valid) begin
      a_pending <= ~in_beat.beat_b;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !in_beat.beat_b) held_a <= in_beat;
  end

  // ===========================================================================
  // Stage 1: per-beat group trees
  // ===========================================================================

  fhc_comp_t [GROUPS-1:0] group_max;
  fhc_comp_t [GROUPS-1:0] group_min;

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    fhc_minmax_tree #(
        .CFG  (CFG),
        .COUNT(GROUP_SIZE)
    ) u_group_tree (
        .in_high(in_beat.comps[GROUP_SIZE*group+:GROUP_SIZE]),
        .in_low (in_beat.comps[GROUP_SIZE*group+:GROUP_SIZE]),
        .out_max(group_max[group]),
        .out_min(group_min[group])
    );
  end

  logic                   beat_valid;
  logic                   beat_is_b;
  fhc_comp_t [GROUPS-1:0] beat_max;
  fhc_comp_t [GROUPS-1:0] beat_min;
  in_t                    beat_a;
  in_t                    beat_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    beat_is_b <= in_beat.beat_b;
    beat_max  <= group_max;
    beat_min  <= group_min;
    if (in_valid && in_beat.beat_b) begin
      beat_a <= held_a;
      beat_b <= in_beat;
    end
  end

  // ===========================================================================
  // Stage 2: beat reduction and two-beat combine
  // ===========================================================================

  // Beat A meets neutral values here, beat B meets beat A's result
  fhc_comp_t held_max;
  fhc_comp_t held_min;
  fhc_comp_t combine_max;
  fhc_comp_t combine_min;

  fhc_minmax_tree #(
      .CFG  (CFG),
      .COUNT(GROUPS + 1)
  ) u_combine_tree (
      .in_high({beat_is_b ? held_max : COMP_LOWEST, beat_max}),
      .in_low ({beat_is_b ? held_min : COMP_HIGHEST, beat_min}),
      .out_max(combine_max),
      .out_min(combine_min)
  );

  always_ff @(posedge clk) begin
    if (beat_valid && !beat_is_b) begin
      held_max <= combine_max;
      held_min <= combine_min;
    end
  end

  logic      prb_valid;
  fhc_comp_t prb_max;
  fhc_comp_t prb_min;
  in_t       prb_a;
  in_t       prb_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_valid <= 1'b0;
    end else begin
      prb_valid <= beat_valid && beat_is_b;
    end
  end

  always_ff @(posedge clk) begin
    prb_max <= combine_max;
    prb_min <= combine_min;
    prb_a   <= beat_a;
    prb_b   <= beat_b;
  end

  // ===========================================================================
  // Stage 3: leading ones, rounding carry and borrow
  // ===========================================================================

  // Largest component clamped at zero, one's-complement magnitude of the smallest
  logic [MAG_W-1:0] high_mag;
  logic [MAG_W-1:0] low_mag;
  logic [LEN_W-1:0] high_zeros;
  logic [LEN_W-1:0] low_zeros;

  assign high_mag = prb_max[COMP_W-1] ? '0 : prb_max[MAG_W-1:0];
  assign low_mag  = prb_min[COMP_W-1] ? ~prb_min[MAG_W-1:0] : '0;

  fhc_lzc #(
      .CFG  (CFG),
      .WIDTH(MAG_W)
  ) u_high_lzc (
      .value(high_mag),
      .count(high_zeros)
  );

  fhc_lzc #(
      .CFG  (CFG),
      .WIDTH(MAG_W)
  ) u_low_lzc (
      .value(low_mag),
      .count(low_zeros)
  );

  // One-hot leading one
  logic [MAG_W-1:0] high_lead;
  logic [MAG_W-1:0] low_lead;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < MAG_W; bit_index++) begin
      high_lead[bit_index] = high_mag[bit_index] && (high_mag >> (bit_index + 1)) == '0;
      low_lead[bit_index]  = low_mag[bit_index] && (low_mag >> (bit_index + 1)) == '0;
    end
  end

  // The maximum carries when its W bits from the leading one are all ones.
  // The minimum borrows when the W magnitude bits below its leading one are
  // all zeros, because the value then rounds to -2^(W-1) one exponent lower.
  logic [NUM_BFP-1:0] carry;
  logic [NUM_BFP-1:0] borrow;

  for (genvar slot = 0; slot < NUM_BFP; slot++) begin : g_round_check
    localparam int unsigned WIDTH = fhc_bfp_width(slot);

    logic [MAG_W-1:0] ones_run;
    logic [MAG_W-1:0] zeros_run;

    for (genvar position = 0; position < MAG_W; position++) begin : g_run
      if (position >= WIDTH - 1) begin : g_ones
        assign ones_run[position] = &high_mag[position-:WIDTH];
      end else begin : g_no_ones
        assign ones_run[position] = 1'b0;
      end

      if (position >= WIDTH) begin : g_zeros
        assign zeros_run[position] = ~|low_mag[position-1-:WIDTH];
      end else begin : g_no_zeros
        assign zeros_run[position] = 1'b0;
      end
    end

    assign carry[slot]  = |(high_lead & ones_run);
    assign borrow[slot] = |(low_lead & zeros_run);
  end

  logic               norm_valid;
  logic [  LEN_W-1:0] high_length;
  logic [  LEN_W-1:0] low_length;
  logic [NUM_BFP-1:0] norm_carry;
  logic [NUM_BFP-1:0] norm_borrow;
  logic [SHIFT_W-1:0] norm_shift;
  in_t                norm_a;
  in_t                norm_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid <= 1'b0;
    end else begin
      norm_valid <= prb_valid;
    end
  end

  // The mu-law shift 15 - n is the smaller of the two leading-zero counts
  always_ff @(posedge clk) begin
    high_length <= LEN_W'(MAG_W) - high_zeros;
    low_length  <= LEN_W'(MAG_W) - low_zeros;
    norm_carry  <= carry;
    norm_borrow <= borrow;
    norm_shift  <= SHIFT_W'((high_zeros < low_zeros) ? high_zeros : low_zeros);
    norm_a      <= prb_a;
    norm_b      <= prb_b;
  end

  // ===========================================================================
  // Stage 4: exponents
  // ===========================================================================

  exps_t exps;

  for (genvar slot = 0; slot < NUM_BFP; slot++) begin : g_exp
    localparam int unsigned WIDTH = fhc_bfp_width(slot);

    logic [EXP_W-1:0] high_exp;
    logic [EXP_W-1:0] low_exp;

    assign high_exp = (high_length >= LEN_W'(WIDTH)) ?
                      EXP_W'(high_length - LEN_W'(WIDTH - 1)) + EXP_W'(norm_carry[slot]) : '0;
    assign low_exp  = (low_length >= LEN_W'(WIDTH)) ?
                      EXP_W'(low_length - LEN_W'(WIDTH - 1)) - EXP_W'(norm_borrow[slot]) : '0;
    assign exps[slot] = (high_exp > low_exp) ? high_exp : low_exp;
  end

  // ===========================================================================
  // Output: beat A, then beat B in the next cycle
  // ===========================================================================

  out_t pending_b;
  logic pending_valid;
  out_t out_q;
  logic out_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      pending_valid <= 1'b0;
    end else begin
      out_valid_q   <= norm_valid || pending_valid;
      pending_valid <= norm_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (norm_valid) begin
      out_q.beat     <= norm_a;
      out_q.bfp_exp  <= exps;
      out_q.mu_shift <= norm_shift;
    end else begin
      out_q <= pending_b;
    end
    pending_b.beat     <= norm_b;
    pending_b.bfp_exp  <= exps;
    pending_b.mu_shift <= norm_shift;
  end

  assign out_valid = out_valid_q;
  assign out_beat = out_q;

  assign busy = a_pending || beat_valid || prb_valid || norm_valid || pending_valid || out_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  if (LATENCY > MAX_LATENCY) begin : g_latency_check
    $error("latency %0d exceeds %0d", LATENCY, MAX_LATENCY);
  end

  a_in_b_after_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_beat.beat_b |-> a_pending)
  else $error("beat B without a held beat A");

  a_in_a_alone :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_beat.beat_b |-> !a_pending)
  else $error("beat A while another beat A is held");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_beat.beat_b |-> ##LATENCY out_valid && !out_beat.beat.beat_b)
  else $error("beat A not issued %0d cycles after beat B", LATENCY);

  a_out_b_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_beat.beat.beat_b |=> out_valid && out_beat.beat.beat_b &&
    $stable(
      out_beat.bfp_exp
  ) && $stable(
      out_beat.mu_shift
  ))
  else $error("output beat B does not follow beat A with the same exponents");

  a_out_a_precedes :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_beat.beat.beat_b |-> $past(
      out_valid && !out_beat.beat.beat_b
  ))
  else $error("output beat B without beat A");

  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) !(norm_valid && pending_valid))
  else $error("two PRBs meet at the output");

  for (genvar slot = 0; slot < NUM_BFP; slot++) begin : g_exp_check
    a_exp_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_beat.bfp_exp[slot] <= EXP_W'(MAX_EXP))
    else $error("exponent %0d out of range", out_beat.bfp_exp[slot]);
  end
`endif

endmodule
