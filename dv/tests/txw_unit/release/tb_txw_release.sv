// =============================================================================
// tb_txw_release.sv : release unit with behavioural class queues
// =============================================================================

module tb_txw_release
  import fhc_txw_pkg::*;
  import tb_txw_release_cfg::*;
#(
    localparam int unsigned COUNT_W = FLUSH_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // Time and control
    input logic [     TIME_W-1:0] now,
    input logic                   locked,
    input logic                   flush,
    input logic                   enable,
    input logic [MAX_CLASSES-1:0] late_send,

    // Queue fill
    input logic [MAX_CLASSES-1:0] push,
    input logic [     TIME_W-1:0] push_open,
    input logic [     TIME_W-1:0] push_close,
    input logic [ REQ_DATA_W-1:0] push_data,
    input logic [MAX_CLASSES-1:0] next_hide,

    // Release stream
    output logic                  m_axis_rel_tvalid,
    input  logic                  m_axis_rel_tready,
    output logic [REQ_DATA_W-1:0] m_axis_rel_tdata,
    output logic [REL_USER_W-1:0] m_axis_rel_tuser,

    // Observed
    output logic [              MAX_CLASSES-1:0] pop,
    output logic [              MAX_CLASSES-1:0] released,
    output logic [              MAX_CLASSES-1:0] released_late,
    output logic [              MAX_CLASSES-1:0] dropped_late,
    output logic [MAX_CLASSES*FLUSH_COUNT_W-1:0] release_flushed,
    output logic [MAX_CLASSES*FLUSH_COUNT_W-1:0] queue_flushed,
    output logic [      MAX_CLASSES*COUNT_W-1:0] queue_level,
    output logic                                 busy,
    output logic [                   TIME_W-1:0] period
);

  logic dut_rst_n;

  // Hold the unit in reset until the testbench's first reset. The random
  // start state can show a clock edge at time zero with rst_n high.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign dut_rst_n = rst_n & reset_seen;
  assign period    = TIME_W'(sfn_period(TB_CFG));

  // ===========================================================================
  // Unit inputs
  // ===========================================================================

  txw_ctrl_t  ctrl;
  txw_time_t  now_time;
  txw_entry_t push_entry;

  always_comb begin
    ctrl            = '0;
    ctrl.enable     = enable;
    ctrl.flush      = flush;
    ctrl.late_send  = late_send;
    now_time        = '0;
    now_time.locked = locked;
    now_time.now    = now;
  end

  always_comb begin
    push_entry            = '0;
    push_entry.req        = txw_req_t'(push_data);
    push_entry.open_time  = push_open;
    push_entry.close_time = push_close;
  end

  // ===========================================================================
  // Class queues
  // ===========================================================================

  logic       [MAX_CLASSES-1:0] head_valid;
  txw_entry_t [MAX_CLASSES-1:0] head;
  logic       [MAX_CLASSES-1:0] next_valid;
  txw_entry_t [MAX_CLASSES-1:0] next_entry;

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_class
    tb_txw_class_queue #(
        .entry_t(txw_entry_t),
        .DEPTH  (TB_CFG.queue_depth),
        .COUNT_W(COUNT_W)
    ) u_queue (
        .clk       (clk),
        .rst_n     (dut_rst_n),
        .push      (push[c]),
        .push_entry(push_entry),
        .flush     (flush),
        .next_hide (next_hide[c]),
        .level     (queue_level[c*COUNT_W+:COUNT_W]),
        .flushed   (queue_flushed[c*FLUSH_COUNT_W+:FLUSH_COUNT_W]),
        .head_valid(head_valid[c]),
        .head      (head[c]),
        .next_valid(next_valid[c]),
        .next_entry(next_entry[c]),
        .pop       (pop[c])
    );
  end

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  txw_flush_count_t flushed;

  fhc_txw_release #(
      .CFG    (TB_CFG),
      .req_t  (txw_req_t),
      .entry_t(txw_entry_t)
  ) u_dut (
      .clk              (clk),
      .rst_n            (dut_rst_n),
      .ctrl             (ctrl),
      .now_time         (now_time),
      .flush            (flush),
      .head_valid       (head_valid),
      .head             (head),
      .next_valid       (next_valid),
      .next_entry       (next_entry),
      .pop              (pop),
      .m_axis_rel_tvalid(m_axis_rel_tvalid),
      .m_axis_rel_tready(m_axis_rel_tready),
      .m_axis_rel_tdata (m_axis_rel_tdata),
      .m_axis_rel_tuser (m_axis_rel_tuser),
      .released         (released),
      .released_late    (released_late),
      .dropped_late     (dropped_late),
      .flushed          (flushed),
      .busy             (busy)
  );

  assign release_flushed = flushed;

endmodule
