// =============================================================================
// fhc_stat_timing_sva.sv : statistics reads against their check results
// =============================================================================

module fhc_stat_timing_sva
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

    input logic           check_res_valid,
    input fhc_check_res_t check_res
);

  // verilog_format: off
  localparam int unsigned COUNTER_W       = 32;
  localparam int unsigned STATS_CLEAR_BIT = 1;
  localparam int unsigned STAT_STRIDE     = 32;

  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL      = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STAT_BASE = 12'h100;

  // A PRB is in its counter from the third cycle after its check result, so
  // the checker is given the event two cycles after the result.
  localparam int unsigned EVENT_DELAY = 2;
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
  // Category of each check result
  // ===========================================================================

  function automatic fhc_stat_e category_of(input logic [MASK_W-1:0] mask,
                                            input logic [NUM_COMP_CAND-1:0] pass);
    logic [NUM_COMP_CAND-1:0] usable;
    usable = mask & pass;
    for (int i = 0; i < NUM_COMP_CAND; i++) begin
      if (usable[i]) begin
        case (fhc_cand_e'(i))
          CAND_MOD:            return STAT_MOD;
          CAND_MU8, CAND_MU10: return STAT_MULAW;
          default:             return STAT_BFP;
        endcase
      end
    end
    return mask == '0 ? STAT_PASS : STAT_FALLBACK;
  endfunction

  logic                valid_q   [EVENT_DELAY];
  logic [STREAM_W-1:0] stream_q  [EVENT_DELAY];
  fhc_stat_e           category_q[EVENT_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < EVENT_DELAY; i++) begin
        valid_q[i]    <= 1'b0;
        stream_q[i]   <= '0;
        category_q[i] <= STAT_MOD;
      end
    end else begin
      valid_q[0]    <= check_res_valid;
      stream_q[0]   <= check_res.ctx.beat.sec.stream;
      category_q[0] <= category_of(check_res.ctx.beat.sec.mask, check_res.pass);
      for (int i = 1; i < EVENT_DELAY; i++) begin
        valid_q[i]    <= valid_q[i-1];
        stream_q[i]   <= stream_q[i-1];
        category_q[i] <= category_q[i-1];
      end
    end
  end

  // ===========================================================================
  // Statistics counters
  // ===========================================================================

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    for (genvar k = 0; k < NUM_STAT; k++) begin : g_stat
      localparam logic [APB_ADDR_W-1:0] ADDR = ADDR_STAT_BASE
                                             + APB_ADDR_W'(s * STAT_STRIDE + 4 * k);

      logic hit;

      assign hit = valid_q[EVENT_DELAY-1] && stream_q[EVENT_DELAY-1] == STREAM_W'(s)
                && 3'(category_q[EVENT_DELAY-1]) == 3'(k);

      fhc_counter_check #(
          .COUNTER_W  (COUNTER_W),
          .INCREMENT_W(1),
          .EXACT      (1'b1)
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
