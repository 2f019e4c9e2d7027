// =============================================================================
// fhc_ru_regs.sv : RU APB4 registers, status and counters
// =============================================================================

module fhc_ru_regs
  import fhc_ru_pkg::*;
#(
    parameter fhc_ru_cfg_t CFG      = FHC_RU_CFG_DEFAULT,
    parameter type         ctrl_t   = ru_ctrl_t,
    parameter type         dl_evt_t = ru_dl_evt_t,
    parameter type         ul_evt_t = ru_ul_evt_t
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

    output ctrl_t   ctrl,
    input  dl_evt_t dl_evt,
    input  ul_evt_t ul_evt,
    input  logic    dl_idle,
    input  logic    ul_idle,

    output logic irq
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned SOURCES   = CFG.sources;
  localparam int unsigned WORD_W    = APB_ADDR_W - 2;
  localparam int unsigned COUNTER_W = CFG.counter_w;
  localparam int unsigned BYTE_W    = 8;
  localparam int unsigned BYTES     = APB_DATA_W / BYTE_W;

  localparam logic [WORD_W-1:0] WORD_ID          = WORD_W'(12'h000 >> 2);
  localparam logic [WORD_W-1:0] WORD_VERSION     = WORD_W'(12'h004 >> 2);
  localparam logic [WORD_W-1:0] WORD_CTRL        = WORD_W'(12'h008 >> 2);
  localparam logic [WORD_W-1:0] WORD_STATUS      = WORD_W'(12'h00C >> 2);
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE  = WORD_W'(12'h010 >> 2);
  localparam logic [WORD_W-1:0] WORD_CONFIG      = WORD_W'(12'h014 >> 2);
  localparam logic [WORD_W-1:0] WORD_DL_BASE     = WORD_W'(12'h100 >> 2);
  localparam logic [WORD_W-1:0] WORD_METHOD_BASE = WORD_W'(12'h140 >> 2);
  localparam logic [WORD_W-1:0] WORD_UL_BASE     = WORD_W'(12'h200 >> 2);
  localparam logic [WORD_W-1:0] WORD_SOURCE_BASE = WORD_W'(12'h240 >> 2);

  // Eight words per source
  localparam int unsigned SOURCE_STRIDE_W = 3;

  // Counters in map order
  localparam int unsigned COUNT_DL_SECTIONS    = 0;
  localparam int unsigned COUNT_DL_FILL        = 1;
  localparam int unsigned COUNT_DL_BAD_HEADER  = 2;
  localparam int unsigned COUNT_DL_BAD_RECORD  = 3;
  localparam int unsigned COUNT_DL_SHORT       = 4;
  localparam int unsigned COUNT_DL_LONG        = 5;
  localparam int unsigned COUNT_DL_TKEEP       = 6;
  localparam int unsigned COUNT_DL_SEQ_GAP     = 7;
  localparam int unsigned COUNT_DL_SATURATED   = 8;
  localparam int unsigned COUNT_DL_METHOD      = 9;
  localparam int unsigned COUNT_UL_SECTIONS    = COUNT_DL_METHOD + METHODS;
  localparam int unsigned COUNT_UL_BEATS       = COUNT_UL_SECTIONS + 1;
  localparam int unsigned COUNT_UL_INVALID     = COUNT_UL_SECTIONS + 2;
  localparam int unsigned COUNT_UL_ZERO        = COUNT_UL_SECTIONS + 3;
  localparam int unsigned COUNT_UL_SATURATED   = COUNT_UL_SECTIONS + 4;
  localparam int unsigned COUNT_SOURCE         = COUNT_UL_SECTIONS + 5;

  // Counters of one source, in map order from its base
  localparam int unsigned SOURCE_LOST     = 0;
  localparam int unsigned SOURCE_STALE    = 1;
  localparam int unsigned SOURCE_UNMARKED = 2;
  localparam int unsigned SOURCE_LATE     = 3;
  localparam int unsigned SOURCE_SHORT    = 4;
  localparam int unsigned SOURCE_LONG     = 5;
  localparam int unsigned SOURCE_COUNTERS = 6;

  localparam int unsigned COUNTERS = COUNT_SOURCE + SOURCE_COUNTERS * SOURCES;

  // Field positions
  localparam int unsigned CTRL_DL_ENABLE_BIT   = 0;
  localparam int unsigned CTRL_UL_ENABLE_BIT   = 1;
  localparam int unsigned CTRL_STATS_CLEAR_BIT = 2;
  localparam int unsigned CTRL_WINDOW_LSB      = 16;
  localparam int unsigned STATUS_DL_IDLE_BIT   = 0;
  localparam int unsigned STATUS_UL_IDLE_BIT   = 1;
  localparam int unsigned STATUS_STICKY_LSB    = 8;
  localparam int unsigned CONFIG_SOURCES_LSB   = 0;
  localparam int unsigned CONFIG_SOURCES_W     = 4;
  localparam int unsigned CONFIG_FIFO_LSB      = 4;
  localparam int unsigned CONFIG_FIFO_W        = 12;
  localparam int unsigned CONFIG_DESC_LSB      = 16;
  localparam int unsigned CONFIG_DESC_W        = 8;

  // Sticky bits, in STATUS order from bit 8
  localparam int unsigned STICKY_BAD_HEADER   = 0;
  localparam int unsigned STICKY_BAD_RECORD   = 1;
  localparam int unsigned STICKY_DL_SHORT     = 2;
  localparam int unsigned STICKY_DL_LONG      = 3;
  localparam int unsigned STICKY_TKEEP        = 4;
  localparam int unsigned STICKY_SEQ_GAP      = 5;
  localparam int unsigned STICKY_DL_SATURATED = 6;
  localparam int unsigned STICKY_UL_INVALID   = 8;
  localparam int unsigned STICKY_LOST         = 9;
  localparam int unsigned STICKY_STALE        = 10;
  localparam int unsigned STICKY_UNMARKED     = 11;
  localparam int unsigned STICKY_LATE         = 12;
  localparam int unsigned STICKY_UL_SHORT     = 13;
  localparam int unsigned STICKY_UL_LONG      = 14;
  localparam int unsigned STICKY_ZERO_SECTION = 15;
  localparam int unsigned STICKY_UL_SATURATED = 16;
  localparam int unsigned STICKY_W            = 17;

  localparam logic [MAX_SOURCES-1:0] PRESENT = MAX_SOURCES'((1 << SOURCES) - 1);
  // verilog_format: on

  function automatic logic [WORD_W-1:0] counter_word(int unsigned k);
    int unsigned source_offset;
    source_offset = k - COUNT_SOURCE;
    if (k < COUNT_DL_METHOD) begin
      return WORD_DL_BASE + WORD_W'(k - COUNT_DL_SECTIONS);
    end else if (k < COUNT_UL_SECTIONS) begin
      return WORD_METHOD_BASE + WORD_W'(k - COUNT_DL_METHOD);
    end else if (k < COUNT_SOURCE) begin
      return WORD_UL_BASE + WORD_W'(k - COUNT_UL_SECTIONS);
    end
    return WORD_SOURCE_BASE + WORD_W'(((source_offset / SOURCE_COUNTERS) << SOURCE_STRIDE_W)
                                      + source_offset % SOURCE_COUNTERS);
  endfunction

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic [  WORD_W-1:0] word;
  logic [COUNTERS-1:0] counter_hit;
  logic                hit_global;
  logic                hit_counter;
  logic                mapped;
  logic                counter_space;

  assign word = apb_paddr[APB_ADDR_W-1:2];

  always_comb begin
    for (int k = 0; k < COUNTERS; k++) begin
      counter_hit[k] = word == counter_word(k);
    end
  end

  assign hit_global    = word <= WORD_CONFIG;
  assign hit_counter   = |counter_hit;
  assign mapped        = hit_global | hit_counter;
  assign counter_space = word >= WORD_DL_BASE;

  // ===========================================================================
  // APB handshake
  // ===========================================================================

  // Every APB output is a flop. Writes and reads below the counters complete
  // in their first access cycle, so their ready, error and read data are
  // decided in the setup phase. Reads from 0x100 up are captured in the first
  // access cycle and complete in the second.
  logic setup;
  logic access;
  logic slow_read;
  logic ready_d;
  logic ready_q;
  logic error_q;
  logic fast_capture;
  logic slow_capture;
  logic write_access;

  assign setup        = apb_psel & ~apb_penable;
  assign access       = apb_psel & apb_penable;
  assign slow_read    = ~apb_pwrite & counter_space;
  assign ready_d      = apb_psel & ~ready_q & (apb_penable | ~slow_read);
  assign fast_capture = setup & ~apb_pwrite & ~counter_space;
  assign slow_capture = access & slow_read & ~ready_q;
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

  logic                dl_enable_q;
  logic                ul_enable_q;
  logic                stats_clear_q;
  logic [WINDOW_W-1:0] window_q;

  // STATS_CLEAR is a pulse in the cycle after the access phase and reads as 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_enable_q   <= 1'(CFG.dl_enable_reset);
      ul_enable_q   <= 1'(CFG.ul_enable_reset);
      window_q      <= WINDOW_W'(CFG.window_reset);
      stats_clear_q <= 1'b0;
    end else begin
      if (write_ctrl && apb_pstrb[CTRL_DL_ENABLE_BIT/BYTE_W]) begin
        dl_enable_q <= apb_pwdata[CTRL_DL_ENABLE_BIT];
        ul_enable_q <= apb_pwdata[CTRL_UL_ENABLE_BIT];
      end
      if (write_ctrl) begin
        window_q <= (window_q & ~write_mask[CTRL_WINDOW_LSB+:WINDOW_W])
                  | write_ones[CTRL_WINDOW_LSB+:WINDOW_W];
      end
      stats_clear_q <= write_ctrl & write_ones[CTRL_STATS_CLEAR_BIT];
    end
  end

  always_comb begin
    ctrl           = '0;
    ctrl.dl_enable = dl_enable_q;
    ctrl.ul_enable = ul_enable_q;
    ctrl.window    = window_q;
  end

  // ===========================================================================
  // Event register
  // ===========================================================================

  // Events pass through a register before the counters and sticky bits,
  // which keeps the adders off the paths from the units and their ports.
  logic [COUNTERS-1:0] count_event;
  logic [COUNTERS-1:0] count_event_q;

  always_comb begin
    count_event                      = '0;
    count_event[COUNT_DL_SECTIONS]   = dl_evt.section;
    count_event[COUNT_DL_FILL]       = dl_evt.prb & dl_evt.fill;
    count_event[COUNT_DL_BAD_HEADER] = dl_evt.bad_header;
    count_event[COUNT_DL_BAD_RECORD] = dl_evt.bad_record;
    count_event[COUNT_DL_SHORT]      = dl_evt.short_packet;
    count_event[COUNT_DL_LONG]       = dl_evt.long_packet;
    count_event[COUNT_DL_TKEEP]      = dl_evt.tkeep;
    count_event[COUNT_DL_SEQ_GAP]    = dl_evt.seq_gap;
    count_event[COUNT_DL_SATURATED]  = dl_evt.saturated;

    for (int m = 0; m < METHODS; m++) begin
      count_event[COUNT_DL_METHOD+m] = dl_evt.prb && !dl_evt.fill && dl_evt.method == METHOD_W'(m);
    end

    count_event[COUNT_UL_SECTIONS]  = ul_evt.section;
    count_event[COUNT_UL_BEATS]     = ul_evt.beat;
    count_event[COUNT_UL_INVALID]   = ul_evt.invalid;
    count_event[COUNT_UL_ZERO]      = ul_evt.zero_section;
    count_event[COUNT_UL_SATURATED] = ul_evt.saturated;

    for (int s = 0; s < SOURCES; s++) begin
      count_event[COUNT_SOURCE+SOURCE_COUNTERS*s+SOURCE_LOST]     = ul_evt.lost[s];
      count_event[COUNT_SOURCE+SOURCE_COUNTERS*s+SOURCE_STALE]    = ul_evt.stale[s];
      count_event[COUNT_SOURCE+SOURCE_COUNTERS*s+SOURCE_UNMARKED] = ul_evt.unmarked[s];
      count_event[COUNT_SOURCE+SOURCE_COUNTERS*s+SOURCE_LATE]     = ul_evt.late[s];
      count_event[COUNT_SOURCE+SOURCE_COUNTERS*s+SOURCE_SHORT]    = ul_evt.short_section[s];
      count_event[COUNT_SOURCE+SOURCE_COUNTERS*s+SOURCE_LONG]     = ul_evt.long_section[s];
    end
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

  logic [SOURCE_COUNTERS-1:0] source_event;
  logic [       STICKY_W-1:0] sticky_event;
  logic [       STICKY_W-1:0] sticky_clear;
  logic [       STICKY_W-1:0] sticky_d;
  logic [       STICKY_W-1:0] sticky_q;
  logic [       STICKY_W-1:0] irq_enable_q;
  logic                       irq_q;
  logic                       dl_idle_q;
  logic                       ul_idle_q;
  logic                       dl_idle_status_q;
  logic                       ul_idle_status_q;

  // Any source
  always_comb begin
    source_event = '0;
    for (int s = 0; s < SOURCES; s++) begin
      source_event |= count_event_q[COUNT_SOURCE+SOURCE_COUNTERS*s+:SOURCE_COUNTERS];
    end
  end

  always_comb begin
    sticky_event                      = '0;
    sticky_event[STICKY_BAD_HEADER]   = count_event_q[COUNT_DL_BAD_HEADER];
    sticky_event[STICKY_BAD_RECORD]   = count_event_q[COUNT_DL_BAD_RECORD];
    sticky_event[STICKY_DL_SHORT]     = count_event_q[COUNT_DL_SHORT];
    sticky_event[STICKY_DL_LONG]      = count_event_q[COUNT_DL_LONG];
    sticky_event[STICKY_TKEEP]        = count_event_q[COUNT_DL_TKEEP];
    sticky_event[STICKY_SEQ_GAP]      = count_event_q[COUNT_DL_SEQ_GAP];
    sticky_event[STICKY_DL_SATURATED] = count_event_q[COUNT_DL_SATURATED];
    sticky_event[STICKY_UL_INVALID]   = count_event_q[COUNT_UL_INVALID];
    sticky_event[STICKY_LOST]         = source_event[SOURCE_LOST];
    sticky_event[STICKY_STALE]        = source_event[SOURCE_STALE];
    sticky_event[STICKY_UNMARKED]     = source_event[SOURCE_UNMARKED];
    sticky_event[STICKY_LATE]         = source_event[SOURCE_LATE];
    sticky_event[STICKY_UL_SHORT]     = source_event[SOURCE_SHORT];
    sticky_event[STICKY_UL_LONG]      = source_event[SOURCE_LONG];
    sticky_event[STICKY_ZERO_SECTION] = count_event_q[COUNT_UL_ZERO];
    sticky_event[STICKY_UL_SATURATED] = count_event_q[COUNT_UL_SATURATED];
  end

  // The write 1 to clear acts at its access phase rather than a cycle later,
  // so that a STATUS read right behind it sees the bits cleared. An event
  // wins over the clear in the same cycle.
  assign sticky_clear = write_status ? write_ones[STATUS_STICKY_LSB+:STICKY_W] : '0;
  assign sticky_d     = (sticky_q & ~sticky_clear) | sticky_event;

  // A unit raises its last event in the cycle it drops busy, and the event
  // takes two edges to reach the sticky bits and counters. The idle bits
  // therefore rise two cycles after their path goes idle, but fall one cycle
  // after it goes busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_q         <= '0;
      irq_enable_q     <= '0;
      irq_q            <= 1'b0;
      dl_idle_q        <= 1'b1;
      ul_idle_q        <= 1'b1;
      dl_idle_status_q <= 1'b1;
      ul_idle_status_q <= 1'b1;
    end else begin
      sticky_q <= sticky_d;
      if (write_irq_enable) begin
        irq_enable_q <= (irq_enable_q & ~write_mask[STATUS_STICKY_LSB+:STICKY_W])
                      | write_ones[STATUS_STICKY_LSB+:STICKY_W];
      end
      irq_q            <= |(sticky_q & irq_enable_q);
      dl_idle_q        <= dl_idle;
      ul_idle_q        <= ul_idle;
      dl_idle_status_q <= dl_idle_q & dl_idle;
      ul_idle_status_q <= ul_idle_q & ul_idle;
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

  logic [APB_DATA_W-1:0] global_read;
  logic [APB_DATA_W-1:0] counter_read;
  logic [APB_DATA_W-1:0] read_q;

  always_comb begin
    global_read = '0;
    case (word)
      WORD_ID:         global_read = RU_ID;
      WORD_VERSION:    global_read = RU_VERSION;
      WORD_CTRL: begin
        global_read[CTRL_DL_ENABLE_BIT]        = dl_enable_q;
        global_read[CTRL_UL_ENABLE_BIT]        = ul_enable_q;
        global_read[CTRL_WINDOW_LSB+:WINDOW_W] = window_q;
      end
      WORD_STATUS: begin
        global_read[STATUS_DL_IDLE_BIT]          = dl_idle_status_q;
        global_read[STATUS_UL_IDLE_BIT]          = ul_idle_status_q;
        global_read[STATUS_STICKY_LSB+:STICKY_W] = sticky_q;
      end
      WORD_IRQ_ENABLE: global_read[STATUS_STICKY_LSB+:STICKY_W] = irq_enable_q;
      WORD_CONFIG: begin
        global_read[CONFIG_SOURCES_LSB+:CONFIG_SOURCES_W] = CONFIG_SOURCES_W'(CFG.sources);
        global_read[CONFIG_FIFO_LSB+:CONFIG_FIFO_W]       = CONFIG_FIFO_W'(CFG.src_fifo_depth);
        global_read[CONFIG_DESC_LSB+:CONFIG_DESC_W]       = CONFIG_DESC_W'(CFG.desc_depth);
      end
      default:         global_read = '0;
    endcase
  end

  // Counters read zero-extended
  always_comb begin
    counter_read = '0;
    for (int k = 0; k < COUNTERS; k++) begin
      if (counter_hit[k]) begin
        counter_read = APB_DATA_W'(count_q[k]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (fast_capture) begin
      read_q <= global_read;
    end else if (slow_capture) begin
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

  assign unused_inputs = ^{apb_pprot, apb_paddr[1:0], dl_evt, ul_evt};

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
    assert (CFG.sources >= 2 && CFG.sources <= MAX_SOURCES)
    else $fatal(1, "sources must be 2 to %0d", MAX_SOURCES);
    assert (CFG.counter_w >= 2 && CFG.counter_w <= APB_DATA_W)
    else $fatal(1, "counter_w must be 2 to %0d", APB_DATA_W);
    assert (CFG.window_reset >= 1 && CFG.window_reset < (1 << WINDOW_W))
    else $fatal(1, "window_reset must be 1 to %0d", (1 << WINDOW_W) - 1);
    assert (CFG.src_fifo_depth < (1 << CONFIG_FIFO_W) && CFG.desc_depth < (1 << CONFIG_DESC_W))
    else $fatal(1, "FIFO and descriptor depths must fit in their CONFIG fields");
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

  a_fast_read_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    access && !apb_pwrite && !counter_space |-> apb_pready)
  else $error("read below the counters took a wait state");

  a_slow_read_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    slow_capture |-> !apb_pready ##1 apb_pready)
  else $error("counter read did not take exactly one wait state");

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
    !(apb_pready && !apb_pwrite && mapped) |-> apb_prdata == '0)
  else $error("read data outside a completing mapped read");

  // Events
  a_method_defined :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    dl_evt.prb && !dl_evt.fill |-> 32'(dl_evt.method) < METHODS)
  else $error("PRB event of an undefined method code");

  a_no_absent_source_events :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    ((ul_evt.lost | ul_evt.stale | ul_evt.unmarked | ul_evt.late | ul_evt.short_section
      | ul_evt.long_section) & ~PRESENT) == '0)
  else $error("event of a source at or above the configured count");

  // Invariants
  a_stats_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    stats_clear_q |=> !stats_clear_q)
  else $error("STATS_CLEAR pulse longer than one cycle");

  a_stats_clear_wins :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    stats_clear_q |=> count_q == '0)
  else $error("counter not zero after STATS_CLEAR");

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ##1 irq == $past(
      |(sticky_q & irq_enable_q)
  ))
  else $error("irq differs from the enabled status bits of the cycle before");

  a_reserved_status_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !sticky_q[7])
  else $error("STATUS bit 15 set");

  // Idle bits behind the events
  a_dl_idle_after_events :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    dl_idle_status_q |-> count_event_q[COUNT_UL_SECTIONS-1:0] == '0)
  else $error("DL_IDLE set with a downlink event not yet counted");

  a_ul_idle_after_events :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    ul_idle_status_q |-> count_event_q[COUNTERS-1:COUNT_UL_SECTIONS] == '0)
  else $error("UL_IDLE set with an uplink event not yet counted");

  a_dl_idle_falls :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !dl_idle |=> !dl_idle_status_q)
  else $error("DL_IDLE not clear in the cycle after the downlink went busy");

  a_ul_idle_falls :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !ul_idle |=> !ul_idle_status_q)
  else $error("UL_IDLE not clear in the cycle after the uplink went busy");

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
