// =============================================================================
// fhc_txw_top.sv : transmit-window scheduler top level
// =============================================================================

module fhc_txw_top
  import fhc_txw_pkg::*;
#(
    parameter fhc_txw_cfg_t CFG     = FHC_TXW_CFG_DEFAULT,
    parameter type          req_t   = txw_req_t,
    parameter type          entry_t = txw_entry_t
) (
    input logic clk,
    input logic rst_n,

    // Time reference
    input logic             pps,
    input logic [TAI_W-1:0] tai_seconds,

    // Section requests
    input  logic                  s_axis_req_tvalid,
    output logic                  s_axis_req_tready,
    input  logic [REQ_DATA_W-1:0] s_axis_req_tdata,

    // Released requests
    output logic                  m_axis_rel_tvalid,
    input  logic                  m_axis_rel_tready,
    output logic [REQ_DATA_W-1:0] m_axis_rel_tdata,
    output logic [REL_USER_W-1:0] m_axis_rel_tuser,

    // Air-interface time
    output logic                  sym_tick,
    output logic                  time_valid,
    output logic [   FRAME_W-1:0] time_frame,
    output logic [SUBFRAME_W-1:0] time_subframe,
    output logic                  time_slot,
    output logic [  SYMBOL_W-1:0] time_symbol,

    // Configuration and status
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    output logic irq
);

  localparam int unsigned CLASSES = CFG.num_classes;
  localparam int unsigned LEVEL_W = $clog2(CFG.queue_depth + 1);

  // ===========================================================================
  // Inter-unit nets
  // ===========================================================================

  txw_ctrl_t                                  ctrl;
  logic                                       resync_next;
  txw_time_t                                  now_time;
  txw_timer_evt_t                             timer_evt;
  txw_req_evt_t                               req_evt;
  logic                                       flush;

  logic             [MAX_CLASSES-1:0]         push;
  entry_t                                     push_entry;
  logic             [MAX_CLASSES-1:0]         queue_full;
  logic             [MAX_CLASSES-1:0][LEVEL_W-1:0] queue_level;

  logic             [MAX_CLASSES-1:0]         head_valid;
  entry_t           [MAX_CLASSES-1:0]         head;
  logic             [MAX_CLASSES-1:0]         next_valid;
  entry_t           [MAX_CLASSES-1:0]         next_entry;
  logic             [MAX_CLASSES-1:0]         pop;

  logic                                       intake_invalid;
  logic                                       intake_order;
  logic                                       intake_unlocked;
  logic             [MAX_CLASSES-1:0]         released;
  logic             [MAX_CLASSES-1:0]         released_late;
  logic             [MAX_CLASSES-1:0]         dropped_late;

  txw_flush_count_t                           intake_flushed;
  txw_flush_count_t                           queue_flushed;
  txw_flush_count_t                           release_flushed;

  logic                                       intake_busy;
  logic                                       release_busy;
  logic                                       idle;

  // Register flush, resync and time jump empty every stage together
  assign flush = ctrl.flush | now_time.flush;

  // ===========================================================================
  // Timer
  // ===========================================================================

  fhc_txw_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk          (clk),
      .rst_n        (rst_n),
      .pps          (pps),
      .tai_seconds  (tai_seconds),
      .ctrl         (ctrl),
      .resync_next  (resync_next),
      .now_time     (now_time),
      .timer_evt    (timer_evt),
      .sym_tick     (sym_tick),
      .time_valid   (time_valid),
      .time_frame   (time_frame),
      .time_subframe(time_subframe),
      .time_slot    (time_slot),
      .time_symbol  (time_symbol)
  );

  // ===========================================================================
  // Intake
  // ===========================================================================

  fhc_txw_intake #(
      .CFG    (CFG),
      .req_t  (req_t),
      .entry_t(entry_t)
  ) u_intake (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_req_tvalid(s_axis_req_tvalid),
      .s_axis_req_tready(s_axis_req_tready),
      .s_axis_req_tdata (s_axis_req_tdata),
      .ctrl             (ctrl),
      .now_time         (now_time),
      .flush            (flush),
      .push             (push),
      .push_entry       (push_entry),
      .queue_full       (queue_full),
      .evt_invalid      (intake_invalid),
      .evt_order        (intake_order),
      .evt_unlocked     (intake_unlocked),
      .flushed          (intake_flushed),
      .busy             (intake_busy)
  );

  // ===========================================================================
  // Class queues
  // ===========================================================================

  for (genvar c = 0; c < MAX_CLASSES; c++) begin : g_class
    if (c < CLASSES) begin : g_queue
      fhc_txw_queue #(
          .CFG    (CFG),
          .entry_t(entry_t)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (push[c]),
          .push_entry(push_entry),
          .full      (queue_full[c]),
          .level     (queue_level[c]),
          .flush     (flush),
          .flushed   (queue_flushed[c]),
          .head_valid(head_valid[c]),
          .head      (head[c]),
          .next_valid(next_valid[c]),
          .next_entry(next_entry[c]),
          .pop       (pop[c])
      );
    end else begin : g_absent
      assign queue_full[c]    = 1'b1;
      assign queue_level[c]   = '0;
      assign queue_flushed[c] = '0;
      assign head_valid[c]    = 1'b0;
      assign head[c]          = '0;
      assign next_valid[c]    = 1'b0;
      assign next_entry[c]          = '0;
    end
  end

  // ===========================================================================
  // Release
  // ===========================================================================

  fhc_txw_release #(
      .CFG    (CFG),
      .req_t  (req_t),
      .entry_t(entry_t)
  ) u_release (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .flushed          (release_flushed),
      .busy             (release_busy)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_comb begin
    req_evt               = '0;
    req_evt.invalid       = intake_invalid;
    req_evt.order         = intake_order;
    req_evt.unlocked      = intake_unlocked;
    req_evt.released      = released;
    req_evt.released_late = released_late;
    req_evt.dropped_late  = dropped_late;
  end

  always_comb begin
    idle = ~intake_busy & ~release_busy;
    for (int c = 0; c < MAX_CLASSES; c++) begin
      idle &= (queue_level[c] == '0);
    end
  end

  fhc_txw_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .ctrl           (ctrl),
      .resync_next    (resync_next),
      .now_time       (now_time),
      .timer_evt      (timer_evt),
      .req_evt        (req_evt),
      .intake_flushed (intake_flushed),
      .queue_flushed  (queue_flushed),
      .release_flushed(release_flushed),
      .queue_level    (queue_level),
      .idle           (idle),
      .irq            (irq)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_classes >= 1 && CFG.num_classes <= MAX_CLASSES)
    else $fatal(1, "num_classes must be 1 to %0d", MAX_CLASSES);
    assert (sfn_period(CFG) < 64'h1_0000_0000)
    else $fatal(1, "the SFN period must fit in %0d bits", TIME_W);
    assert ((CFG.sfn_frames & (CFG.sfn_frames - 1)) == 0 && CFG.sfn_frames <= (1 << FRAME_W))
    else $fatal(1, "sfn_frames must be a power of two up to %0d", 1 << FRAME_W);
    assert (CFG.sym0_cycles >= CFG.sym_cycles && CFG.sym_cycles >= 8)
    else $fatal(1, "symbol lengths out of range");
    assert (CFG.sym0_cycles < (1 << SYM_CYCLE_W))
    else $fatal(1, "symbol length must fit in %0d bits", SYM_CYCLE_W);
    assert (CFG.sync_stages >= 2)
    else $fatal(1, "the PPS synchronizer needs two stages");
  end

  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  a_no_valid_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on) !rst_n |-> !m_axis_rel_tvalid)
  else $error("release valid during reset");

  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_rel_tvalid && !m_axis_rel_tready |=> m_axis_rel_tvalid && $stable(
      m_axis_rel_tdata
  ) && $stable(
      m_axis_rel_tuser
  ))
  else $error("release beat changed while held");
`endif

endmodule
