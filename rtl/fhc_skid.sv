// =============================================================================
// fhc_skid.sv : two-entry skid buffer with registered ready
// =============================================================================

module fhc_skid #(
    parameter type data_t = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,

    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic  main_valid_q;
  logic  spare_valid_q;
  logic  ready_q;
  data_t main_data_q;
  data_t spare_data_q;

  logic  in_take;
  logic  out_take;

  assign in_take  = in_valid & ready_q;
  assign out_take = main_valid_q & out_ready;

  // ===========================================================================
  // Control
  // ===========================================================================

  // The ready flop resets low and rises at the first edge after release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q       <= 1'b0;
    end else begin
      if (out_take || !main_valid_q) begin
        main_valid_q  <= spare_valid_q | in_take;
        spare_valid_q <= 1'b0;
        ready_q       <= 1'b1;
      end else if (in_take) begin
        spare_valid_q <= 1'b1;
        ready_q       <= 1'b0;
      end else begin
        ready_q <= ~spare_valid_q;
      end
    end
  end

  // ===========================================================================
  // Data
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (out_take || !main_valid_q) begin
      main_data_q <= spare_valid_q ? spare_data_q : in_data;
    end
    if (in_take && main_valid_q && !out_take) begin
      spare_data_q <= in_data;
    end
  end

  assign in_ready  = ready_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions' disable on reset reads to the linter as a synchronous use
  // verilator lint_off SYNCASYNCNET
  a_spare_needs_main :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_q |-> main_valid_q)
  else $error("skid spare entry held without a main entry");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_q |-> !ready_q)
  else $error("skid ready high while full");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("skid output changed while held");
`endif

endmodule
