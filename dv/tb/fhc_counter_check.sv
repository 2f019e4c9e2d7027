// =============================================================================
// fhc_counter_check.sv : one statistics counter against its event count
// =============================================================================

module fhc_counter_check #(
    parameter int unsigned COUNTER_W   = 32,
    parameter int unsigned INCREMENT_W = 1,
    parameter int unsigned QUIET       = 0,
    parameter bit          EXACT       = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Clear in its access cycle, and the counter's events of the cycle
    input logic                   clear,
    input logic [INCREMENT_W-1:0] increment,

    // Read of the counter: first access cycle, completing cycle and data
    input logic                 capture,
    input logic                 done,
    input logic [COUNTER_W-1:0] data
);

  localparam int unsigned QUIET_W = $clog2(QUIET + 2);

  // ===========================================================================
  // Expected count
  // ===========================================================================

  // Events since the last clear, modulo 2^COUNTER_W. A clear drops the events
  // of its own access cycle.
  logic [COUNTER_W-1:0] expected_q;
  logic [COUNTER_W-1:0] expected_d;

  assign expected_d = clear ? '0 : expected_q + COUNTER_W'(increment);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
    end else begin
      expected_q <= expected_d;
    end
  end

  // ===========================================================================
  // Read capture
  // ===========================================================================

  // Cycles since the last event, up to QUIET. A read is checked only when
  // QUIET cycles before its capture carried no event, because the count may
  // trail its events by that much.
  logic [QUIET_W-1:0] quiet_q;
  logic               quiet;

  assign quiet = quiet_q >= QUIET_W'(QUIET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= QUIET_W'(QUIET);
    end else if (increment != '0) begin
      quiet_q <= '0;
    end else if (!quiet) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Old and new value of the capture cycle. A read may return either, or
  // only the old one when EXACT is set, because the increment is then given
  // in the cycle before the count includes it.
  logic                 armed_q;
  logic [COUNTER_W-1:0] old_q;
  logic [COUNTER_W-1:0] new_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      old_q   <= '0;
      new_q   <= '0;
    end else if (capture) begin
      armed_q <= quiet;
      old_q   <= expected_q;
      new_q   <= expected_d;
    end
  end

  logic                 checked;
  logic [COUNTER_W-1:0] read_old;
  logic [COUNTER_W-1:0] read_new;

  assign checked  = done && (capture ? quiet : armed_q);
  assign read_old = capture ? expected_q : old_q;
  assign read_new = capture ? expected_d : new_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  a_count_read :
  assert property (@(posedge clk)
    !rst_n || !checks_on || !checked || data == read_old || (!EXACT && data == read_new))
  else $error("counter read %0d, expected %0d or %0d", data, read_old, read_new);

endmodule
