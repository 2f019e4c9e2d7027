// =============================================================================
// fhc_bfw_regs.sv : applicator APB4 registers, status and counters
// =============================================================================

module fhc_bfw_regs
  import fhc_bfw_pkg::*;
#(
    parameter fhc_bfw_cfg_t CFG    = FHC_BFW_CFG_DEFAULT,
    parameter type          ctrl_t = bfw_ctrl_t,
    parameter type          evt_t  = bfw_evt_t
) (
    input logic clk,
    input logic rst_n,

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

    output ctrl_t ctrl,
    input  evt_t  evt,
    input  logic  idle,

    output logic irq
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned WORD_W    = APB_ADDR_W - 2;
  localparam int unsigned COUNTER_W = CFG.counter_w;
  localparam int unsigned BYTE_W    = 8;
  localparam int unsigned BYTES     = APB_DATA_W / BYTE_W;
  localparam int unsigned COUNTERS  = 14;
  localparam int unsigned STICKY_W  = 10;

  localparam logic [WORD_W-1:0] WORD_ID           = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] WORD_VERSION      = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] WORD_CTRL         = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] WORD_STATUS       = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE   = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] WORD_CONFIG       = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] WORD_COUNTER_BASE = WORD_W'(12'h020 >> 2);

  // Counters, one word each from WORD_COUNTER_BASE
  localparam int unsigned COUNT_SECTIONS          = 0;
  localparam int unsigned COUNT_PRBS              = 1;
  localparam int unsigned COUNT_BEATS             = 2;
  localparam int unsigned COUNT_SATURATED         = 3;
  localparam int unsigned COUNT_DROPPED           = 4;
  localparam int unsigned COUNT_INVALID           = 5;
  localparam int unsigned COUNT_SHORT             = 6;
  localparam int unsigned COUNT_LONG              = 7;
  localparam int unsigned COUNT_ORPHAN_DESC       = 8;
  localparam int unsigned COUNT_ORPHAN_SEC        = 9;
  localparam int unsigned COUNT_UNMARKED          = 10;
  localparam int unsigned COUNT_UNLOADED          = 11;
  localparam int unsigned COUNT_WEIGHTS_WRITTEN   = 12;
  localparam int unsigned COUNT_WEIGHTS_DISCARDED = 13;

  // Field positions
  localparam int unsigned CTRL_ENABLE_BIT      = 0;
  localparam int unsigned CTRL_CLEAR_BEAMS_BIT = 1;
  localparam int unsigned CTRL_STATS_CLEAR_BIT = 2;
  localparam int unsigned STATUS_IDLE_BIT      = 0;
  localparam int unsigned STATUS_STICKY_LSB    = 8;
  localparam int unsigned CONFIG_ANTENNAS_LSB  = 0;
  localparam int unsigned CONFIG_LAYERS_LSB    = 8;
  localparam int unsigned CONFIG_BEAMS_LSB     = 16;
  localparam int unsigned CONFIG_BEAMS_W       = 16;

  // Sticky bits, in STATUS order from bit 8
  localparam int unsigned STICKY_DROPPED        = 0;
  localparam int unsigned STICKY_INVALID        = 1;
  localparam int unsigned STICKY_SHORT          = 2;
  localparam int unsigned STICKY_LONG           = 3;
  localparam int unsigned STICKY_UNMARKED       = 4;
  localparam int unsigned STICKY_ORPHAN_DESC    = 5;
  localparam int unsigned STICKY_ORPHAN_SEC     = 6;
  localparam int unsigned STICKY_UNLOADED       = 7;
  localparam int unsigned STICKY_WEIGHT_DISCARD = 8;
  localparam int unsigned STICKY_SATURATED      = 9;
  // verilog_format: on

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic [WORD_W-1:0] word;
  logic [WORD_W-1:0] counter_offset;
  logic              hit_global;
  logic              hit_counter;
  logic              mapped;

  assign word           = apb_paddr[APB_ADDR_W-1:2];
  assign counter_offset = word - WORD_COUNTER_BASE;

  assign hit_global     = word <= WORD_CONFIG;
  assign hit_counter    = word >= WORD_COUNTER_BASE && counter_offset < WORD_W'(COUNTERS);
  assign mapped         = hit_global | hit_counter;

  // ===========================================================================
  // APB handshake
  // ===========================================================================

  // Every APB output is a flop. A write's ready and error are decided in its
  // setup phase, and a read's in its first access cycle.
  logic access;
  logic ready_d;
  logic ready_q;
  logic error_q;
  logic read_capture;
  logic write_access;

  assign access       = apb_psel & apb_penable;
  assign ready_d      = apb_psel & ~ready_q & (apb_pwrite | apb_penable);
  assign read_capture = access & ~apb_pwrite & ~ready_q;
  assign write_access = access & apb_pwrite & ready_q & mapped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      ready_q <= ready_d;
      error_q <= ready_d & ~mapped;
    end
  end

  assign apb_pready  = ready_q;
  assign apb_pslverr = error_q;

  // Byte lanes of a write
  logic [APB_DATA_W-1:0] write_mask;
  logic [APB_DATA_W-1:0] write_ones;

  always_comb begin
    for (int b = 0; b < BYTES; b++) begin
      write_mask[b*BYTE_W+:BYTE_W] = {BYTE_W{apb_pstrb[b]}};
    end
  end

  assign write_ones = apb_pwdata & write_mask;

  logic write_ctrl;
  logic write_status;
  logic write_irq_enable;

  assign write_ctrl       = write_access && word == WORD_CTRL;
  assign write_status     = write_access && word == WORD_STATUS;
  assign write_irq_enable = write_access && word == WORD_IRQ_ENABLE;

  // ===========================================================================
  // Control
  // ===========================================================================

  logic enable_q;
  logic clear_beams_q;
  logic stats_clear_q;

  // Command bits are pulses in the cycle after the access phase and read as 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q      <= 1'(CFG.enable_reset);
      clear_beams_q <= 1'b0;
      stats_clear_q <= 1'b0;
    end else begin
      if (write_ctrl && apb_pstrb[CTRL_ENABLE_BIT/BYTE_W]) begin
        enable_q <= apb_pwdata[CTRL_ENABLE_BIT];
      end
      clear_beams_q <= write_ctrl & write_ones[CTRL_CLEAR_BEAMS_BIT];
      stats_clear_q <= write_ctrl & write_ones[CTRL_STATS_CLEAR_BIT];
    end
  end

  always_comb begin
    ctrl             = '0;
    ctrl.enable      = enable_q;
    ctrl.clear_beams = clear_beams_q;
  end

  // ===========================================================================
  // Event register
  // ===========================================================================

  // Events pass through a register before the counters and sticky bits,
  // which keeps the adders off the paths from the unit outputs. The clears
  // are registered as well, and an event still meets a clear of its cycle.
  logic [COUNTERS-1:0] count_event;
  logic [COUNTERS-1:0] count_event_q;

  always_comb begin
    count_event                          = '0;
    count_event[COUNT_SECTIONS]          = evt.section;
    count_event[COUNT_PRBS]              = evt.prb;
    count_event[COUNT_BEATS]             = evt.beat;
    count_event[COUNT_SATURATED]         = evt.saturated;
    count_event[COUNT_DROPPED]           = evt.dropped;
    count_event[COUNT_INVALID]           = evt.invalid;
    count_event[COUNT_SHORT]             = evt.short_section;
    count_event[COUNT_LONG]              = evt.long_section;
    count_event[COUNT_ORPHAN_DESC]       = evt.orphan_desc;
    count_event[COUNT_ORPHAN_SEC]        = evt.orphan_section;
    count_event[COUNT_UNMARKED]          = evt.unmarked;
    count_event[COUNT_UNLOADED]          = evt.unloaded;
    count_event[COUNT_WEIGHTS_WRITTEN]   = evt.weight_written;
    count_event[COUNT_WEIGHTS_DISCARDED] = evt.weight_discarded;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_event_q <= '0;
    end else begin
      count_event_q <= count_event;
    end
  end

  // ===========================================================================
  // Status and interrupt
  // ===========================================================================

  logic [STICKY_W-1:0] sticky_event;
  logic [STICKY_W-1:0] sticky_clear_q;
  logic [STICKY_W-1:0] sticky_d;
  logic [STICKY_W-1:0] sticky_q;
  logic [STICKY_W-1:0] irq_enable_d;
  logic [STICKY_W-1:0] irq_enable_q;
  logic [STICKY_W-1:0] irq_enable_merged;
  logic                irq_q;
  logic                idle_q;

  always_comb begin
    sticky_event                        = '0;
    sticky_event[STICKY_DROPPED]        = count_event_q[COUNT_DROPPED];
    sticky_event[STICKY_INVALID]        = count_event_q[COUNT_INVALID];
    sticky_event[STICKY_SHORT]          = count_event_q[COUNT_SHORT];
    sticky_event[STICKY_LONG]           = count_event_q[COUNT_LONG];
    sticky_event[STICKY_UNMARKED]       = count_event_q[COUNT_UNMARKED];
    sticky_event[STICKY_ORPHAN_DESC]    = count_event_q[COUNT_ORPHAN_DESC];
    sticky_event[STICKY_ORPHAN_SEC]     = count_event_q[COUNT_ORPHAN_SEC];
    sticky_event[STICKY_UNLOADED]       = count_event_q[COUNT_UNLOADED];
    sticky_event[STICKY_WEIGHT_DISCARD] = count_event_q[COUNT_WEIGHTS_DISCARDED];
    sticky_event[STICKY_SATURATED]      = count_event_q[COUNT_SATURATED];
  end

  // An event wins over a write 1 to clear in the same cycle
  assign sticky_d = (sticky_q & ~sticky_clear_q) | sticky_event;

  // IRQ_ENABLE spans two byte lanes
  assign irq_enable_merged = (irq_enable_q & ~write_mask[STATUS_STICKY_LSB+:STICKY_W])
                           | write_ones[STATUS_STICKY_LSB+:STICKY_W];
  assign irq_enable_d = write_irq_enable ? irq_enable_merged : irq_enable_q;

  // The interrupt is registered from the next status and enables, so it
  // changes in the same cycle as the values software reads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_clear_q <= '0;
      sticky_q       <= '0;
      irq_enable_q   <= '0;
      irq_q          <= 1'b0;
      idle_q         <= 1'b1;
    end else begin
      sticky_clear_q <= write_status ? write_ones[STATUS_STICKY_LSB+:STICKY_W] : '0;
      sticky_q       <= sticky_d;
      irq_enable_q   <= irq_enable_d;
      irq_q          <= |(sticky_d & irq_enable_d);
      idle_q         <= idle;
    end
  end

  assign irq = irq_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNTERS-1:0][COUNTER_W-1:0] count_q;

  // A clear wins over an event of its cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int k = 0; k < COUNTERS; k++) begin
        count_q[k] <= stats_clear_q ? '0 : count_q[k] + COUNTER_W'(count_event_q[k]);
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  // The read mux is registered in the first access cycle, the read's wait state
  logic [APB_DATA_W-1:0] global_read;
  logic [APB_DATA_W-1:0] counter_read;
  logic [APB_DATA_W-1:0] read_q;

  always_comb begin
    global_read = '0;
    case (word)
      WORD_ID:         global_read = BFW_ID;
      WORD_VERSION:    global_read = BFW_VERSION;
      WORD_CTRL:       global_read[CTRL_ENABLE_BIT] = enable_q;
      WORD_STATUS: begin
        global_read[STATUS_IDLE_BIT]             = idle_q;
        global_read[STATUS_STICKY_LSB+:STICKY_W] = sticky_q;
      end
      WORD_IRQ_ENABLE: global_read[STATUS_STICKY_LSB+:STICKY_W] = irq_enable_q;
      WORD_CONFIG: begin
        global_read[CONFIG_ANTENNAS_LSB+:BYTE_W]      = BYTE_W'(CFG.antennas);
        global_read[CONFIG_LAYERS_LSB+:BYTE_W]        = BYTE_W'(CFG.max_layers);
        global_read[CONFIG_BEAMS_LSB+:CONFIG_BEAMS_W] = CONFIG_BEAMS_W'(CFG.beams);
      end
      default:         global_read = '0;
    endcase
  end

  // Counters read zero-extended
  always_comb begin
    counter_read = '0;
    for (int k = 0; k < COUNTERS; k++) begin
      if (counter_offset == WORD_W'(k)) begin
        counter_read = APB_DATA_W'(count_q[k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (read_capture && hit_global) begin
      read_q <= global_read;
    end else if (read_capture && hit_counter) begin
      read_q <= counter_read;
    end else begin
      read_q <= '0;
    end
  end

  assign apb_prdata = read_q;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================

  logic unused_inputs;

  assign unused_inputs = ^{apb_pprot, apb_paddr[1:0]};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  initial begin
    assert (CFG.counter_w >= 2 && CFG.counter_w <= APB_DATA_W)
    else $fatal(1, "counter_w must be 2 to %0d", APB_DATA_W);
    assert (CFG.antennas < (1 << BYTE_W) && CFG.max_layers < (1 << BYTE_W))
    else $fatal(1, "antennas and max_layers must fit in their CONFIG fields");
    assert (CFG.beams < (1 << CONFIG_BEAMS_W))
    else $fatal(1, "beams must fit in CONFIG.BEAMS");
  end

  // APB protocol
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("APB setup phase not followed by an access phase");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $rose(
      apb_penable
  ) |-> $past(
      apb_psel && !apb_penable
  ))
  else $error("PENABLE raised without a setup phase");

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) apb_penable |-> apb_psel)
  else $error("PENABLE without PSEL");

  a_hold_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    access && !apb_pready |=> access && $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ))
  else $error("APB request changed while waiting");

  // Slave timing
  a_write_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    access && apb_pwrite |-> apb_pready)
  else $error("write took a wait state");

  a_read_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    read_capture |-> !apb_pready ##1 apb_pready)
  else $error("read did not take exactly one wait state");

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) apb_pready |-> access)
  else $error("PREADY outside an access phase");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) apb_pslverr |-> apb_pready)
  else $error("PSLVERR without PREADY");

  a_error_unmapped :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    apb_pready |-> apb_pslverr == !mapped)
  else $error("PSLVERR does not match the address decode");

  a_data_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !(apb_pready && !apb_pwrite) |-> apb_prdata == '0)
  else $error("read data outside a completing read");

  // Invariants
  a_clear_beams_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    clear_beams_q |=> !clear_beams_q)
  else $error("CLEAR_BEAMS pulse longer than one cycle");

  a_stats_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    stats_clear_q |=> !stats_clear_q)
  else $error("STATS_CLEAR pulse longer than one cycle");

  a_stats_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    stats_clear_q |=> count_q == '0)
  else $error("counter not zero after STATS_CLEAR");

  a_irq_matches_status :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    irq == |(sticky_q & irq_enable_q))
  else $error("irq differs from enabled status bits");

  for (genvar k = 0; k < COUNTERS; k++) begin : g_counter_check
    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      !stats_clear_q |=> count_q[k] == $past(
        count_q[k]
    ) + COUNTER_W'($past(
        count_event_q[k]
    )))
    else $error("counter %0d moved by other than its event", k);
  end

  for (genvar s = 0; s < STICKY_W; s++) begin : g_sticky_check
    a_sticky_set_wins :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      sticky_event[s] |=> sticky_q[s])
    else $error("sticky bit %0d not set by its event", s);
  end
`endif

endmodule
