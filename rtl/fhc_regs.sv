// =============================================================================
// fhc_regs.sv : APB4 registers, error and statistics counters
// =============================================================================

module fhc_regs
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG        = FHC_CFG_DEFAULT,
    parameter type      ctrl_t     = fhc_ctrl_t,
    parameter type      err_evt_t  = fhc_err_evt_t,
    parameter type      stat_evt_t = fhc_stat_evt_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         apb_psel,
    input  logic                         apb_penable,
    input  logic                         apb_pwrite,
    input  logic      [  APB_ADDR_W-1:0] apb_paddr,
    input  logic      [  APB_DATA_W-1:0] apb_pwdata,
    input  logic      [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic      [             2:0] apb_pprot,
    output logic      [  APB_DATA_W-1:0] apb_prdata,
    output logic                         apb_pready,
    output logic                         apb_pslverr,
    output ctrl_t                        ctrl,
    input  err_evt_t                     err_evt,
    input  stat_evt_t                    stat_evt,
    input  logic                         idle,
    output logic                         irq
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned WORD_W    = APB_ADDR_W - 2;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned STAT_CNT  = NUM_STREAMS * NUM_STAT;

  localparam logic [WORD_W-1:0] WORD_ID         = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] WORD_VERSION    = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] WORD_CTRL       = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] WORD_STATUS     = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] WORD_ERR_BASE   = WORD_W'(12'h020 >> 2);
  localparam logic [WORD_W-1:0] WORD_CFG_BASE   = WORD_W'(12'h040 >> 2);
  localparam logic [WORD_W-1:0] WORD_STAT_BASE  = WORD_W'(12'h100 >> 2);

  // Eight words per stream, five of them counters
  localparam int unsigned STAT_STRIDE_W = 3;
  localparam int unsigned STAT_WORDS    = NUM_STREAMS << STAT_STRIDE_W;

  localparam logic [APB_DATA_W-1:0] ID_VALUE      = 32'h4648_4331;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;

  // Field positions
  localparam int unsigned CTRL_ENABLE_BIT  = 0;
  localparam int unsigned CTRL_CLEAR_BIT   = 1;
  localparam int unsigned CTRL_TIMEOUT_LSB = 8;
  localparam int unsigned STATUS_IDLE_BIT  = 0;
  localparam int unsigned STATUS_ERR_LSB   = 8;
  localparam int unsigned CFG_ENABLE_BIT   = 0;
  localparam int unsigned CFG_BUDGET_LSB   = 8;

  localparam int unsigned BYTE_W = 8;
  // verilog_format: on

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic [       WORD_W-1:0] word;
  logic [       WORD_W-1:0] err_offset;
  logic [       WORD_W-1:0] cfg_offset;
  logic [       WORD_W-1:0] stat_offset;
  logic                     hit_id;
  logic                     hit_version;
  logic                     hit_ctrl;
  logic                     hit_status;
  logic                     hit_irq_enable;
  logic                     hit_err;
  logic                     hit_cfg;
  logic                     stat_range;
  logic                     hit_stat;
  logic                     mapped;
  logic [              2:0] err_index;
  logic [     STREAM_W-1:0] cfg_index;
  logic [     STREAM_W-1:0] stat_stream;
  logic [STAT_STRIDE_W-1:0] stat_category;

  assign word = apb_paddr[APB_ADDR_W-1:2];
  assign err_offset = word - WORD_ERR_BASE;
  assign cfg_offset = word - WORD_CFG_BASE;
  assign stat_offset = word - WORD_STAT_BASE;

  assign err_index = err_offset[2:0];
  assign cfg_index = cfg_offset[STREAM_W-1:0];
  assign stat_category = stat_offset[STAT_STRIDE_W-1:0];
  assign stat_stream = stat_offset[STAT_STRIDE_W+:STREAM_W];

  assign hit_id = word == WORD_ID;
  assign hit_version = word == WORD_VERSION;
  assign hit_ctrl = word == WORD_CTRL;
  assign hit_status = word == WORD_STATUS;
  assign hit_irq_enable = word == WORD_IRQ_ENABLE;
  assign hit_err = word >= WORD_ERR_BASE && err_offset < WORD_W'(NUM_ERR);
  assign hit_cfg = word >= WORD_CFG_BASE && cfg_offset < WORD_W'(NUM_STREAMS);
  assign stat_range = word >= WORD_STAT_BASE && stat_offset < WORD_W'(STAT_WORDS);
  assign hit_stat = stat_range && stat_category < STAT_STRIDE_W'(NUM_STAT);

  assign mapped = |{hit_id, hit_version, hit_ctrl, hit_status, hit_irq_enable, hit_err, hit_cfg,
                    hit_stat};

  // ===========================================================================
  // APB handshake
  // ===========================================================================

  logic access;
  logic write_access;
  logic read_access;
  logic stat_wait;
  logic stat_pending_q;

  assign access       = apb_psel & apb_penable;
  assign write_access = access & apb_pwrite & mapped;
  assign read_access  = access & ~apb_pwrite;

  // Counter reads take one wait state, in which the counter mux is registered
  assign stat_wait    = read_access & hit_stat & ~stat_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_pending_q <= 1'b0;
    end else begin
      stat_pending_q <= stat_wait;
    end
  end

  // Ready is held low in reset, like every other ready output of the block
  assign apb_pready  = rst_n & access & ~stat_wait;
  assign apb_pslverr = apb_pready & ~mapped;

  // Byte lanes of a write
  logic [APB_DATA_W-1:0] write_mask;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / BYTE_W; b++) begin
      write_mask[b*BYTE_W+:BYTE_W] = {BYTE_W{apb_pstrb[b]}};
    end
  end

  logic [APB_DATA_W-1:0] write_ones;

  assign write_ones = apb_pwdata & write_mask;

  // ===========================================================================
  // Control and configuration
  // ===========================================================================

  logic                                 enable_q;
  logic [  TIMEOUT_W-1:0]               flush_timeout_q;
  logic [NUM_STREAMS-1:0]               stream_enable_q;
  logic [NUM_STREAMS-1:0][BUDGET_W-1:0] stream_budget_q;
  logic [    NUM_ERR-1:0]               irq_enable_q;
  logic                                 stats_clear;

  assign stats_clear = write_access & hit_ctrl & write_ones[CTRL_CLEAR_BIT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q        <= 1'(CFG.global_enable_reset);
      flush_timeout_q <= TIMEOUT_W'(CFG.flush_timeout_reset);
    end else if (write_access && hit_ctrl) begin
      if (apb_pstrb[CTRL_ENABLE_BIT/BYTE_W]) begin
        enable_q <= apb_pwdata[CTRL_ENABLE_BIT];
      end
      if (apb_pstrb[CTRL_TIMEOUT_LSB/BYTE_W]) begin
        flush_timeout_q <= apb_pwdata[CTRL_TIMEOUT_LSB+:TIMEOUT_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (write_access && hit_irq_enable && apb_pstrb[STATUS_ERR_LSB/BYTE_W]) begin
      irq_enable_q <= apb_pwdata[STATUS_ERR_LSB+:NUM_ERR];
    end
  end

  for (genvar n = 0; n < NUM_STREAMS; n++) begin : g_stream_cfg
    logic write_cfg;

    assign write_cfg = write_access && hit_cfg && cfg_index == STREAM_W'(n);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_enable_q[n] <= 1'(CFG.stream_enable_reset);
        stream_budget_q[n] <= BUDGET_W'(CFG.budget_reset);
      end else if (write_cfg) begin
        if (apb_pstrb[CFG_ENABLE_BIT/BYTE_W]) begin
          stream_enable_q[n] <= apb_pwdata[CFG_ENABLE_BIT];
        end
        if (apb_pstrb[CFG_BUDGET_LSB/BYTE_W]) begin
          stream_budget_q[n] <= apb_pwdata[CFG_BUDGET_LSB+:BUDGET_W];
        end
      end
    end
  end

  always_comb begin
    ctrl               = '0;
    ctrl.global_enable = enable_q;
    ctrl.stream_enable = stream_enable_q;
    ctrl.stream_budget = stream_budget_q;
    ctrl.flush_timeout = flush_timeout_q;
  end

  // ===========================================================================
  // Sticky error status and interrupt
  // ===========================================================================

  logic [NUM_ERR-1:0] err_pulse;
  logic [NUM_ERR-1:0] sticky_q;
  logic [NUM_ERR-1:0] sticky_d;
  logic [NUM_ERR-1:0] sticky_clear;
  logic [NUM_ERR-1:0] irq_enable_d;
  logic               irq_q;

  assign err_pulse = err_evt;

  assign sticky_clear = (write_access && hit_status) ? write_ones[STATUS_ERR_LSB+:NUM_ERR] : '0;

  // A new error wins over a write 1 to clear in the same cycle
  assign sticky_d = (sticky_q & ~sticky_clear) | err_pulse;

  assign irq_enable_d = (write_access && hit_irq_enable && apb_pstrb[STATUS_ERR_LSB/BYTE_W])
                      ? apb_pwdata[STATUS_ERR_LSB+:NUM_ERR] : irq_enable_q;

  // The interrupt is a register, computed from the next status and enables so
  // that it changes in the same cycle as the values software reads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      sticky_q <= sticky_d;
      irq_q    <= |(sticky_d & irq_enable_d);
    end
  end

  assign irq = irq_q;

  // ===========================================================================
  // Error counters
  // ===========================================================================

  logic [NUM_ERR-1:0][COUNTER_W-1:0] err_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_count_q <= '0;
    end else begin
      for (int i = 0; i < NUM_ERR; i++) begin
        if (stats_clear) begin
          err_count_q[i] <= '0;
        end else if (err_pulse[i]) begin
          err_count_q[i] <= err_count_q[i] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Statistics counters
  // ===========================================================================

  // The event is registered and counted one cycle later. A clear drops the
  // event of its own cycle as well as the registered one, so after a clear
  // only events presented in later cycles are counted.
  logic                     event_valid_q;
  logic [     STREAM_W-1:0] event_stream_q;
  logic [STAT_STRIDE_W-1:0] event_category_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q    <= 1'b0;
      event_stream_q   <= '0;
      event_category_q <= '0;
    end else begin
      event_valid_q    <= stat_evt.valid & ~stats_clear;
      event_stream_q   <= stat_evt.stream;
      event_category_q <= stat_evt.category;
    end
  end

  logic [ STAT_CNT-1:0][COUNTER_W-1:0] stat_count_q;
  logic [ STAT_CNT-1:0]                stat_hit;
  logic [COUNTER_W-1:0]                stat_selected;
  logic [COUNTER_W-1:0]                stat_incremented;

  // Shared increment path
  always_comb begin
    stat_selected = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_STAT; c++) begin
        stat_hit[s*NUM_STAT+c] = event_valid_q && event_stream_q == STREAM_W'(s)
                                 && event_category_q == STAT_STRIDE_W'(c);
        stat_selected |= stat_hit[s*NUM_STAT+c] ? stat_count_q[s*NUM_STAT+c] : '0;
      end
    end
  end

  assign stat_incremented = stat_selected + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_count_q <= '0;
    end else begin
      for (int k = 0; k < STAT_CNT; k++) begin
        if (stats_clear) begin
          stat_count_q[k] <= '0;
        end else if (stat_hit[k]) begin
          stat_count_q[k] <= stat_incremented;
        end
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [COUNTER_W-1:0] stat_read_mux;
  logic [COUNTER_W-1:0] stat_read_q;

  always_comb begin
    stat_read_mux = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int c = 0; c < NUM_STAT; c++) begin
        if (stat_stream == STREAM_W'(s) && stat_category == STAT_STRIDE_W'(c)) begin
          stat_read_mux |= stat_count_q[s*NUM_STAT+c];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_read_q <= '0;
    end else if (stat_wait) begin
      stat_read_q <= stat_read_mux;
    end
  end

  logic [APB_DATA_W-1:0] register_read;

  always_comb begin
    register_read = '0;
    if (hit_id) begin
      register_read = ID_VALUE;
    end
    if (hit_version) begin
      register_read = VERSION_VALUE;
    end
    if (hit_ctrl) begin
      register_read[CTRL_ENABLE_BIT]             = enable_q;
      register_read[CTRL_TIMEOUT_LSB+:TIMEOUT_W] = flush_timeout_q;
    end
    if (hit_status) begin
      register_read[STATUS_IDLE_BIT]         = idle;
      register_read[STATUS_ERR_LSB+:NUM_ERR] = sticky_q;
    end
    if (hit_irq_enable) begin
      register_read[STATUS_ERR_LSB+:NUM_ERR] = irq_enable_q;
    end
    for (int i = 0; i < NUM_ERR; i++) begin
      if (hit_err && err_index == 3'(i)) begin
        register_read = err_count_q[i];
      end
    end
    if (hit_cfg) begin
      register_read[CFG_ENABLE_BIT]           = stream_enable_q[cfg_index];
      register_read[CFG_BUDGET_LSB+:BUDGET_W] = stream_budget_q[cfg_index];
    end
    if (hit_stat) begin
      register_read = stat_read_q;
    end
  end

  assign apb_prdata = (read_access && apb_pready && mapped) ? register_read : '0;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;

  assign unused_inputs = ^{apb_pprot, apb_paddr[1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_setup_then_access : assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("APB setup phase not followed by an access phase");

  a_access_after_setup : assert property (@(posedge clk) disable iff (!rst_n)
    $rose(apb_penable) |-> $past(apb_psel && !apb_penable))
  else $error("PENABLE raised without a setup phase");

  a_enable_with_select : assert property (@(posedge clk) disable iff (!rst_n)
    apb_penable |-> apb_psel)
  else $error("PENABLE without PSEL");

  a_hold_while_waiting : assert property (@(posedge clk) disable iff (!rst_n)
    access && !apb_pready |=> access && $stable(apb_paddr) && $stable(apb_pwrite))
  else $error("APB request changed while waiting");

  a_write_no_wait : assert property (@(posedge clk) disable iff (!rst_n)
    access && apb_pwrite |-> apb_pready)
  else $error("write took a wait state");

  a_register_read_no_wait : assert property (@(posedge clk) disable iff (!rst_n)
    read_access && !hit_stat |-> apb_pready)
  else $error("register read took a wait state");

  a_counter_read_one_wait : assert property (@(posedge clk) disable iff (!rst_n)
    stat_wait |=> apb_pready)
  else $error("counter read took more than one wait state");

  a_error_with_ready : assert property (@(posedge clk) disable iff (!rst_n)
    apb_pslverr |-> access && apb_pready)
  else $error("PSLVERR outside the last access cycle");

  a_stat_event_spacing : assert property (@(posedge clk) disable iff (!rst_n)
    stat_evt.valid |=> !stat_evt.valid)
  else $error("statistics events in consecutive cycles");

  a_stat_category_known : assert property (@(posedge clk) disable iff (!rst_n)
    stat_evt.valid |-> 3'(stat_evt.category) < 3'(NUM_STAT))
  else $error("statistics event with an unknown category");

  a_irq_matches_status : assert property (@(posedge clk) disable iff (!rst_n)
    irq == |(sticky_q & irq_enable_q))
  else $error("irq differs from enabled status bits");

  a_one_counter_hit : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(stat_hit))
  else $error("more than one statistics counter selected");
`endif
  // verilog_format: on

endmodule
