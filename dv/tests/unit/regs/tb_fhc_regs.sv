// =============================================================================
// tb_fhc_regs.sv : register unit with flattened struct ports
// =============================================================================

module tb_fhc_regs
  import fhc_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            apb_psel,
  input  logic                            apb_penable,
  input  logic                            apb_pwrite,
  input  logic [          APB_ADDR_W-1:0] apb_paddr,
  input  logic [          APB_DATA_W-1:0] apb_pwdata,
  input  logic [        APB_DATA_W/8-1:0] apb_pstrb,
  input  logic [                     2:0] apb_pprot,
  output logic [          APB_DATA_W-1:0] apb_prdata,
  output logic                            apb_pready,
  output logic                            apb_pslverr,
  output logic                            global_enable,
  output logic [         NUM_STREAMS-1:0] stream_enable,
  output logic [NUM_STREAMS*BUDGET_W-1:0] stream_budget,
  output logic [           TIMEOUT_W-1:0] flush_timeout,
  input  logic [             NUM_ERR-1:0] err_evt,
  input  logic                            stat_valid,
  input  logic [            STREAM_W-1:0] stat_stream,
  input  logic [                     2:0] stat_category,
  input  logic                            idle,
  output logic                            irq
);

  fhc_ctrl_t     ctrl;
  fhc_err_evt_t  err;
  fhc_stat_evt_t stat;

  assign err           = err_evt;
  assign stat.valid    = stat_valid;
  assign stat.stream   = stat_stream;
  assign stat.category = fhc_stat_e'(stat_category);

  assign global_enable = ctrl.global_enable;
  assign stream_enable = ctrl.stream_enable;
  assign stream_budget = ctrl.stream_budget;
  assign flush_timeout = ctrl.flush_timeout;

  fhc_regs #(
    .CFG(FHC_CFG_DEFAULT)
  ) u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_paddr  (apb_paddr),
    .apb_pwdata (apb_pwdata),
    .apb_pstrb  (apb_pstrb),
    .apb_pprot  (apb_pprot),
    .apb_prdata (apb_prdata),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .ctrl       (ctrl),
    .err_evt    (err),
    .stat_evt   (stat),
    .idle       (idle),
    .irq        (irq)
  );

endmodule
