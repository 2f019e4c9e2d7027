// =============================================================================
// fhc_txw_counter_props.sv : scheduler registers with one class, free events
// =============================================================================

module fhc_txw_counter_props
  import fhc_txw_pkg::*;
(
    input logic clk,
    input logic reset,

    input logic        start,
    input logic        write,
    input logic [ 1:0] pick,
    input logic [31:0] wdata,
    input logic [ 3:0] strb,

    input logic                     invalid,
    input logic                     released,
    input logic [FLUSH_COUNT_W-1:0] intake_count,
    input logic [FLUSH_COUNT_W-1:0] queue_count,
    input logic [FLUSH_COUNT_W-1:0] release_count
);

  // verilog_format: off
  localparam fhc_txw_cfg_t CFG = '{
      sym0_cycles:         FHC_TXW_CFG_DEFAULT.sym0_cycles,
      sym_cycles:          FHC_TXW_CFG_DEFAULT.sym_cycles,
      frames_per_second:   FHC_TXW_CFG_DEFAULT.frames_per_second,
      sfn_frames:          FHC_TXW_CFG_DEFAULT.sfn_frames,
      num_classes:         1,
      queue_depth:         FHC_TXW_CFG_DEFAULT.queue_depth,
      sync_stages:         FHC_TXW_CFG_DEFAULT.sync_stages,
      enable_reset:        FHC_TXW_CFG_DEFAULT.enable_reset,
      class_enable_reset:  FHC_TXW_CFG_DEFAULT.class_enable_reset,
      pps_delay_reset:     FHC_TXW_CFG_DEFAULT.pps_delay_reset,
      frame_offset_reset:  FHC_TXW_CFG_DEFAULT.frame_offset_reset,
      pps_tolerance_reset: FHC_TXW_CFG_DEFAULT.pps_tolerance_reset,
      open_advance_reset:  FHC_TXW_CFG_DEFAULT.open_advance_reset,
      close_advance_reset: FHC_TXW_CFG_DEFAULT.close_advance_reset
  };
  // verilog_format: on

  localparam int unsigned LEVEL_W = $clog2(CFG.queue_depth + 1);

  // CTRL, DROP_INVALID, RELEASED[0] and FLUSHED[0]
  localparam logic [3:0][11:0] ADDRESSES = {12'h11C, 12'h110, 12'h030, 12'h008};

  // Reset in the first cycle and whenever asked
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= !reset;
  end

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  fhc_counter_apb_master #(
      .ADDRESSES(ADDRESSES)
  ) u_master (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (start),
      .write  (write),
      .pick   (pick),
      .wdata  (wdata),
      .strb   (strb),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pready (pready)
  );

  txw_req_evt_t                                    req_evt;
  txw_flush_count_t                                intake_flushed;
  txw_flush_count_t                                queue_flushed;
  txw_flush_count_t                                release_flushed;
  txw_time_t                                       now_time;
  txw_timer_evt_t                                  timer_evt;
  txw_ctrl_t                                       ctrl;
  logic                                            resync_next;
  logic                                            irq;
  logic             [MAX_CLASSES-1:0][LEVEL_W-1:0] queue_level;

  always_comb begin
    req_evt             = '0;
    req_evt.invalid     = invalid;
    req_evt.released[0] = released;
    intake_flushed      = '0;
    queue_flushed       = '0;
    release_flushed     = '0;
    intake_flushed[0]   = intake_count;
    queue_flushed[0]    = queue_count;
    release_flushed[0]  = release_count;
    now_time            = '0;
    timer_evt           = '0;
    queue_level         = '0;
  end

  fhc_txw_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .apb_psel       (psel),
      .apb_penable    (penable),
      .apb_pwrite     (pwrite),
      .apb_paddr      (paddr),
      .apb_pwdata     (pwdata),
      .apb_pstrb      (pstrb),
      .apb_pprot      (3'b000),
      .apb_prdata     (prdata),
      .apb_pready     (pready),
      .apb_pslverr    (pslverr),
      .ctrl           (ctrl),
      .resync_next    (resync_next),
      .now_time       (now_time),
      .timer_evt      (timer_evt),
      .req_evt        (req_evt),
      .intake_flushed (intake_flushed),
      .queue_flushed  (queue_flushed),
      .release_flushed(release_flushed),
      .queue_level    (queue_level),
      .idle           (1'b1),
      .irq            (irq)
  );

endmodule
