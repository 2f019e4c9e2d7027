// =============================================================================
// fhc_txw_counter_sva.sv : scheduler counters against their events
// =============================================================================

module fhc_txw_counter_sva
  import fhc_txw_pkg::*;
#(
    parameter fhc_txw_cfg_t CFG = FHC_TXW_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pwrite,
    input logic [  APB_ADDR_W-1:0] apb_paddr,
    input logic [  APB_DATA_W-1:0] apb_pwdata,
    input logic [APB_DATA_W/8-1:0] apb_pstrb,
    input logic [  APB_DATA_W-1:0] apb_prdata,
    input logic                    apb_pready,

    input txw_req_evt_t     req_evt,
    input txw_flush_count_t intake_flushed,
    input txw_flush_count_t queue_flushed,
    input txw_flush_count_t release_flushed
);

  // verilog_format: off
  localparam int unsigned COUNTER_W   = 32;
  localparam int unsigned FLUSH_SUM_W = FLUSH_COUNT_W + 2;

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL          = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_DROP_INVALID  = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_DROP_ORDER    = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_DROP_UNLOCKED = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLASS_BASE    = 12'h100;
  localparam int unsigned           CLASS_STRIDE       = 32;
  localparam int unsigned           STATS_CLEAR_BIT    = 3;

  localparam int unsigned OFFSET_RELEASED      = 'h10;
  localparam int unsigned OFFSET_RELEASED_LATE = 'h14;
  localparam int unsigned OFFSET_DROPPED_LATE  = 'h18;
  localparam int unsigned OFFSET_FLUSHED       = 'h1C;
  // verilog_format: on

  // ===========================================================================
  // APB phases
  // ===========================================================================

  logic [APB_ADDR_W-1:0] word_addr;
  logic                  access;
  logic                  clear;
  logic                  read_first;
  logic                  read_last;

  // verilog_format: off
  assign word_addr  = {apb_paddr[APB_ADDR_W-1:2], 2'b00};
  assign access     = apb_psel && apb_penable;
  assign clear      = access && apb_pwrite && apb_pready && word_addr == ADDR_CTRL
                   && apb_pstrb[0] && apb_pwdata[STATS_CLEAR_BIT];
  assign read_first = access && !apb_pwrite && !apb_pready;
  assign read_last  = access && !apb_pwrite && apb_pready;
  // verilog_format: on

  // ===========================================================================
  // Global counters
  // ===========================================================================

  fhc_counter_check #(
      .COUNTER_W  (COUNTER_W),
      .INCREMENT_W(1)
  ) u_drop_invalid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(req_evt.invalid),
      .capture  (read_first && word_addr == ADDR_DROP_INVALID),
      .done     (read_last && word_addr == ADDR_DROP_INVALID),
      .data     (apb_prdata)
  );

  fhc_counter_check #(
      .COUNTER_W  (COUNTER_W),
      .INCREMENT_W(1)
  ) u_drop_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(req_evt.order),
      .capture  (read_first && word_addr == ADDR_DROP_ORDER),
      .done     (read_last && word_addr == ADDR_DROP_ORDER),
      .data     (apb_prdata)
  );

  fhc_counter_check #(
      .COUNTER_W  (COUNTER_W),
      .INCREMENT_W(1)
  ) u_drop_unlocked (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(req_evt.unlocked),
      .capture  (read_first && word_addr == ADDR_DROP_UNLOCKED),
      .done     (read_last && word_addr == ADDR_DROP_UNLOCKED),
      .data     (apb_prdata)
  );

  // ===========================================================================
  // Class counters
  // ===========================================================================

  for (genvar c = 0; c < CFG.num_classes; c++) begin : g_class
    localparam logic [APB_ADDR_W-1:0] BASE = ADDR_CLASS_BASE + APB_ADDR_W'(c * CLASS_STRIDE);

    logic [FLUSH_SUM_W-1:0] flushed;

    assign flushed = FLUSH_SUM_W'(intake_flushed[c]) + FLUSH_SUM_W'(queue_flushed[c])
                   + FLUSH_SUM_W'(release_flushed[c]);

    fhc_counter_check #(
        .COUNTER_W  (COUNTER_W),
        .INCREMENT_W(1)
    ) u_released (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .increment(req_evt.released[c]),
        .capture  (read_first && word_addr == BASE + OFFSET_RELEASED),
        .done     (read_last && word_addr == BASE + OFFSET_RELEASED),
        .data     (apb_prdata)
    );

    fhc_counter_check #(
        .COUNTER_W  (COUNTER_W),
        .INCREMENT_W(1)
    ) u_released_late (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .increment(req_evt.released_late[c]),
        .capture  (read_first && word_addr == BASE + OFFSET_RELEASED_LATE),
        .done     (read_last && word_addr == BASE + OFFSET_RELEASED_LATE),
        .data     (apb_prdata)
    );

    fhc_counter_check #(
        .COUNTER_W  (COUNTER_W),
        .INCREMENT_W(1)
    ) u_dropped_late (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .increment(req_evt.dropped_late[c]),
        .capture  (read_first && word_addr == BASE + OFFSET_DROPPED_LATE),
        .done     (read_last && word_addr == BASE + OFFSET_DROPPED_LATE),
        .data     (apb_prdata)
    );

    fhc_counter_check #(
        .COUNTER_W  (COUNTER_W),
        .INCREMENT_W(FLUSH_SUM_W)
    ) u_flushed (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .increment(flushed),
        .capture  (read_first && word_addr == BASE + OFFSET_FLUSHED),
        .done     (read_last && word_addr == BASE + OFFSET_FLUSHED),
        .data     (apb_prdata)
    );
  end

endmodule

bind fhc_txw_regs fhc_txw_counter_sva #(
    .CFG(CFG)
) u_counter_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .apb_psel       (apb_psel),
    .apb_penable    (apb_penable),
    .apb_pwrite     (apb_pwrite),
    .apb_paddr      (apb_paddr),
    .apb_pwdata     (apb_pwdata),
    .apb_pstrb      (apb_pstrb),
    .apb_prdata     (apb_prdata),
    .apb_pready     (apb_pready),
    .req_evt        (req_evt),
    .intake_flushed (intake_flushed),
    .queue_flushed  (queue_flushed),
    .release_flushed(release_flushed)
);
