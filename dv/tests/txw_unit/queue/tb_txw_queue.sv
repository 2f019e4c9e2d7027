// =============================================================================
// tb_txw_queue.sv : class queue wrapper with flat entry ports
// =============================================================================

module tb_txw_queue
  import fhc_txw_pkg::*;
#(
    localparam fhc_txw_cfg_t CFG     = FHC_TXW_CFG_DEFAULT,
    localparam int unsigned  LEVEL_W = $clog2(CFG.queue_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic               push,
    input  logic [ENTRY_W-1:0] push_entry,
    output logic               full,
    output logic [LEVEL_W-1:0] level,

    input  logic                     flush,
    output logic [FLUSH_COUNT_W-1:0] flushed,

    output logic               head_valid,
    output logic [ENTRY_W-1:0] head,
    output logic               next_valid,
    output logic [ENTRY_W-1:0] next_entry,
    input  logic               pop
);

  txw_entry_t head_entry;
  txw_entry_t next_held;
  logic       dut_rst_n;

  // Hold the queue in reset until the testbench's first reset. The random
  // start state can show a clock edge at time zero with rst_n high.
  logic       reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n & reset_seen;

  fhc_txw_queue #(
      .CFG    (CFG),
      .entry_t(txw_entry_t)
  ) u_dut (
      .clk       (clk),
      .rst_n     (dut_rst_n),
      .push      (push),
      .push_entry(txw_entry_t'(push_entry)),
      .full      (full),
      .level     (level),
      .flush     (flush),
      .flushed   (flushed),
      .head_valid(head_valid),
      .head      (head_entry),
      .next_valid(next_valid),
      .next_entry(next_held),
      .pop       (pop)
  );

  assign head       = head_entry;
  assign next_entry = next_held;

endmodule
