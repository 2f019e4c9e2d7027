// =============================================================================
// tb_txw_class_queue.sv : behavioural class queue for the release tests
// =============================================================================

module tb_txw_class_queue #(
    parameter type         entry_t = logic,
    parameter int unsigned DEPTH   = 64,
    parameter int unsigned COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                 push,
    input  entry_t               push_entry,
    input  logic                 flush,
    input  logic                 next_hide,
    output logic   [COUNT_W-1:0] level,
    output logic   [COUNT_W-1:0] flushed,

    output logic   head_valid,
    output entry_t head,
    output logic   next_valid,
    output entry_t next_entry,
    input  logic   pop
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  entry_t               slots_q     [DEPTH];
  logic   [  PTR_W-1:0] read_ptr_q;
  logic   [  PTR_W-1:0] write_ptr_q;
  logic   [COUNT_W-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else if (flush) begin
      read_ptr_q <= write_ptr_q;
      count_q    <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push && !flush) begin
      slots_q[write_ptr_q] <= push_entry;
    end
  end

  // The second entry can be held back to look like a prefetch still in flight
  assign head_valid = count_q != '0;
  assign next_valid = count_q > COUNT_W'(1) && !next_hide;
  assign head       = slots_q[read_ptr_q];
  assign next_entry = slots_q[read_ptr_q+1'b1];
  assign level      = count_q;
  assign flushed    = flush ? count_q : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(count_q) < DEPTH || pop)
  else $error("test queue overflow");

  a_no_push_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !push)
  else $error("test queue pushed in a flush cycle");
`endif

endmodule
