// =============================================================================
// fhc_credit_sva.sv : egress credit loop checker bound into fhc_top
// =============================================================================

module fhc_credit_sva
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t    CFG          = FHC_CFG_DEFAULT,
    parameter int unsigned CREDIT_BOUND = 6
) (
    input logic clk,
    input logic rst_n,

    // Ingress beats and reservations
    input logic                  beat_valid,
    input logic                  beat_b,
    input logic                  sec_first,
    input logic                  sec_last,
    input logic [RESERVED_W-1:0] reserved_beats,
    input logic [ RESERVE_W-1:0] credit_return,

    // Check results, records and FIFO writes
    input logic                    check_res_valid,
    input logic                    rec_valid,
    input logic [   RESERVE_W-1:0] rec_credit,
    input logic [             1:0] rec_beats,
    input logic                    fifo_write,
    input logic [FIFO_LEVEL_W-1:0] fifo_level
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // The PRB exponent issues beat A four cycles after beat B and beat B one
  // cycle later. Its latency is local to that unit, so it is repeated here.
  localparam int unsigned EXPONENT_LATENCY = 4;
  localparam int unsigned PIPE_LATENCY = EXPONENT_LATENCY + 1 + ENC_LATENCY + CHECK_LATENCY;
  localparam int unsigned RING = 128;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned DEPTH = CFG.egress_fifo_depth;

  function automatic logic [RESERVE_W-1:0] expected_reserve(input logic first, input logic last);
    if (first && !last) begin
      return RESERVE_W'(1);
    end
    if (last && !first) begin
      return RESERVE_W'(3);
    end
    return RESERVE_W'(2);
  endfunction

  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  // ===========================================================================
  // PRB scoreboard
  // ===========================================================================

  // Every PRB in flight has a slot from its beat A to its credit return.
  // Counts are free-running, and a slot is the count modulo RING.
  logic                 beat_a;
  logic                 completed;
  logic                 returned;
  logic [RESERVE_W-1:0] shown;

  assign beat_a    = beat_valid && !beat_b;
  assign completed = beat_valid && beat_b;
  assign returned  = credit_return != '0;
  assign shown     = beat_a ? expected_reserve(sec_first, sec_last) : '0;

  logic [RESERVE_W-1:0] value_q     [RING];
  logic [         31:0] b_time_q    [RING];
  logic [         31:0] res_time_q  [RING];
  logic [         31:0] cycle_q;
  logic [         31:0] admitted_q;
  logic [         31:0] completed_q;
  logic [         31:0] checked_q;
  logic [         31:0] returned_q;
  logic [         31:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q     <= '0;
      admitted_q  <= '0;
      completed_q <= '0;
      checked_q   <= '0;
      returned_q  <= '0;
      owed_q      <= '0;
    end else begin
      cycle_q     <= cycle_q + 1;
      admitted_q  <= admitted_q + 32'(beat_a);
      completed_q <= completed_q + 32'(completed);
      checked_q   <= checked_q + 32'(check_res_valid);
      returned_q  <= returned_q + 32'(returned);
      owed_q      <= owed_q + 32'(shown) - 32'(credit_return);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_a) begin
      value_q[RING_W'(admitted_q)] <= shown;
    end
    if (completed) begin
      b_time_q[RING_W'(completed_q)] <= cycle_q;
    end
    if (check_res_valid) begin
      res_time_q[RING_W'(checked_q)] <= cycle_q;
    end
  end

  // ===========================================================================
  // Oldest PRB
  // ===========================================================================

  logic [         31:0] inflight;
  logic [RESERVE_W-1:0] head_value;
  logic                 head_checked;
  logic                 head_completed;
  logic [         31:0] head_check_age;
  logic [         31:0] head_b_age;

  assign inflight       = admitted_q - returned_q;
  assign head_value     = value_q[RING_W'(returned_q)];
  assign head_checked   = checked_q != returned_q;
  assign head_completed = completed_q != returned_q;
  assign head_check_age = cycle_q - res_time_q[RING_W'(returned_q)];
  assign head_b_age     = cycle_q - b_time_q[RING_W'(returned_q)];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // FIFO room under any TREADY pattern
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    fifo_write |-> 32'(fifo_level) < DEPTH)
  else $error("egress FIFO written while full");

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) 32'(fifo_level) <= DEPTH)
  else $error("egress FIFO level beyond its depth");

  a_reserved_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) 32'(reserved_beats) <= DEPTH)
  else $error("reserved beats beyond the FIFO depth");

  a_record_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    rec_valid |-> rec_beats <= 2'(rec_credit))
  else $error("record completes more beats than its PRB reserved");

  // Every reserved beat returned exactly once
  a_credit_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) returned |-> inflight != '0)
  else $error("credit returned with no PRB in flight");

  a_credit_value :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    returned |-> credit_return == head_value)
  else $error("credit returned differs from the oldest PRB's reservation");

  a_reserved_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(reserved_beats) == owed_q + 32'(shown))
  else $error("reserved beats differ from the reservations in flight");

  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    inflight == '0 && !beat_a |-> reserved_beats == '0)
  else $error("reserved beats left with no PRB in flight");

  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) inflight < RING)
  else $error("more PRBs in flight than the checker holds");

  // Return bounds, from the check result and from the PRB's last beat
  a_credit_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    head_checked |-> head_check_age <= CREDIT_BOUND)
  else $error("credit not returned %0d cycles after the check result", CREDIT_BOUND);

  a_reservation_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    head_completed |-> head_b_age <= PIPE_LATENCY + CREDIT_BOUND)
  else $error("credit not returned %0d cycles after the last beat", PIPE_LATENCY + CREDIT_BOUND);

endmodule

bind fhc_top fhc_credit_sva #(
    .CFG(CFG)
) u_credit_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .beat_valid     (beat_valid),
    .beat_b         (beat.beat_b),
    .sec_first      (beat.sec_first),
    .sec_last       (beat.sec_last),
    .reserved_beats (reserved_beats),
    .credit_return  (credit_return),
    .check_res_valid(check_res_valid),
    .rec_valid      (u_select_pack.rec_valid),
    .rec_credit     (u_select_pack.rec_credit),
    .rec_beats      (u_select_pack.u_packer_core.made_count),
    .fifo_write     (u_select_pack.beat_valid),
    .fifo_level     (fifo_level)
);
