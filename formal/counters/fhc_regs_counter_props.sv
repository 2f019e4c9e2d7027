// =============================================================================
// fhc_regs_counter_props.sv : engine registers with free events of stream 0
// =============================================================================

module fhc_regs_counter_props
  import fhc_pkg::*;
(
    input logic clk,
    input logic reset,

    input logic        start,
    input logic        write,
    input logic [ 1:0] pick,
    input logic [31:0] wdata,
    input logic [ 3:0] strb,

    input logic       invalid,
    input logic       orphan,
    input logic       stat_valid,
    input logic [2:0] stat_pick
);

  // CTRL, ERR_INVALID, STAT_MOD[0] and STAT_FALLBACK[0]
  localparam logic [3:0][11:0] ADDRESSES = {12'h110, 12'h100, 12'h020, 12'h008};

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

  // Statistics events of stream 0, never in consecutive cycles
  fhc_err_evt_t  err_evt;
  fhc_stat_evt_t stat_evt;
  fhc_ctrl_t     ctrl;
  logic          stat_valid_q;
  logic          irq;

  always_ff @(posedge clk) begin
    stat_valid_q <= stat_evt.valid;
  end

  always_comb begin
    err_evt              = '0;
    err_evt.invalid_desc = invalid;
    err_evt.orphan_sec   = orphan;
    stat_evt             = '0;
    stat_evt.valid       = stat_valid && !stat_valid_q;
    stat_evt.category    = fhc_stat_e'((stat_pick < 3'(NUM_STAT)) ? stat_pick : 3'd0);
  end

  fhc_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (psel),
      .apb_penable(penable),
      .apb_pwrite (pwrite),
      .apb_paddr  (paddr),
      .apb_pwdata (pwdata),
      .apb_pstrb  (pstrb),
      .apb_pprot  (3'b000),
      .apb_prdata (prdata),
      .apb_pready (pready),
      .apb_pslverr(pslverr),
      .ctrl       (ctrl),
      .err_evt    (err_evt),
      .stat_evt   (stat_evt),
      .idle       (1'b1),
      .irq        (irq)
  );

  fhc_regs_counter_sva #(
      .STREAMS(1)
  ) u_counter_sva (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (psel),
      .apb_penable(penable),
      .apb_pwrite (pwrite),
      .apb_paddr  (paddr),
      .apb_pwdata (pwdata),
      .apb_pstrb  (pstrb),
      .apb_prdata (prdata),
      .apb_pready (pready),
      .err_evt    (err_evt),
      .stat_evt   (stat_evt)
  );

endmodule
