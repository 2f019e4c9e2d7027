// =============================================================================
// fhc_regs_counter_sva.sv : engine counters against their events
// =============================================================================

module fhc_regs_counter_sva
  import fhc_pkg::*;
#(
    parameter int unsigned STREAMS = NUM_STREAMS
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

    input fhc_err_evt_t  err_evt,
    input fhc_stat_evt_t stat_evt
);

  // verilog_format: off
  localparam int unsigned COUNTER_W       = 32;
  localparam int unsigned STATS_CLEAR_BIT = 1;
  localparam int unsigned STAT_STRIDE     = 32;

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL      = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_BASE  = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_BASE = 12'h100;

  // A statistics event may reach its counter a cycle after it is presented
  localparam int unsigned STAT_QUIET = 1;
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
  // Error counters
  // ===========================================================================

  // ERR_INVALID to ERR_ORPHAN_SEC, in address order
  logic [NUM_ERR-1:0] err_pulse;

  assign err_pulse = {
    err_evt.orphan_sec,
    err_evt.orphan_desc,
    err_evt.unmarked_beat,
    err_evt.long_sec,
    err_evt.short_sec,
    err_evt.disabled_sec,
    err_evt.invalid_desc
  };

  // Error counters are read without a wait state
  for (genvar i = 0; i < NUM_ERR; i++) begin : g_err
    localparam logic [APB_ADDR_W-1:0] ADDR = ADDR_ERR_BASE + APB_ADDR_W'(4 * i);

    fhc_counter_check #(
        .COUNTER_W  (COUNTER_W),
        .INCREMENT_W(1)
    ) u_count (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .increment(err_pulse[i]),
        .capture  (read_last && word_addr == ADDR),
        .done     (read_last && word_addr == ADDR),
        .data     (apb_prdata)
    );
  end

  // ===========================================================================
  // Statistics counters
  // ===========================================================================

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    for (genvar k = 0; k < NUM_STAT; k++) begin : g_stat
      localparam logic [APB_ADDR_W-1:0] ADDR = ADDR_STAT_BASE
                                             + APB_ADDR_W'(s * STAT_STRIDE + 4 * k);

      logic hit;

      assign hit = stat_evt.valid && stat_evt.stream == STREAM_W'(s)
                && 3'(stat_evt.category) == 3'(k);

      fhc_counter_check #(
          .COUNTER_W  (COUNTER_W),
          .INCREMENT_W(1),
          .QUIET      (STAT_QUIET)
      ) u_count (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .increment(hit),
          .capture  (read_first && word_addr == ADDR),
          .done     (read_last && word_addr == ADDR),
          .data     (apb_prdata)
      );
    end
  end

endmodule
