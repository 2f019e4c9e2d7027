// =============================================================================
// fhc_fifo.sv : small synchronous flop FIFO
// =============================================================================

module fhc_fifo #(
    parameter  type         data_t  = logic,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic  push,
    input  data_t push_data,
    input  logic  pop,
    output data_t head,

    output logic               full,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  // verilog_format: off
  localparam logic [PTR_W-1:0]   LAST_SLOT  = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  // verilog_format: on

  // ===========================================================================
  // Pointers and occupancy
  // ===========================================================================

  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LAST_SLOT) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LAST_SLOT) ? '0 : read_ptr_q + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  data_t slots_q[DEPTH];

  always_ff @(posedge clk) begin
    if (push) begin
      slots_q[write_ptr_q] <= push_data;
    end
  end

  // Below a power of two, a pointer past the last slot cannot follow a reset
  // but reads slot 0 rather than X, so a netlist proof that starts from any
  // state sees one defined read function.
  if (DEPTH == 2 ** PTR_W) begin : g_read_full
    assign head = slots_q[read_ptr_q];
  end else begin : g_read_partial
    always_comb begin
      head = slots_q[0];
      for (int unsigned s = 1; s < DEPTH; s++) begin
        if (read_ptr_q == PTR_W'(s)) begin
          head = slots_q[s];
        end
      end
    end
  end

  assign full  = (count_q == FULL_COUNT);
  assign empty = (count_q == '0);
  assign count = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The assertions' disable on reset reads to the linter as a synchronous use
  // verilator lint_off SYNCASYNCNET
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("pop from an empty FIFO");

  // At a depth of 2**n - 1 the count cannot leave its range, and the check
  // is constant.
  // verilator lint_off CMPCONST
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= FULL_COUNT)
  else $error("FIFO count out of range");
  // verilator lint_on CMPCONST

  a_pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count_q == '0 || count_q == FULL_COUNT) |-> write_ptr_q == read_ptr_q)
  else $error("FIFO pointers disagree with the count");
`endif

endmodule
