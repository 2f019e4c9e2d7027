// =============================================================================
// fhc_txw_pkg.sv : transmit-window scheduler types and sizes
// =============================================================================

package fhc_txw_pkg;

  // ===========================================================================
  // Interface sizes
  // ===========================================================================

  localparam int unsigned REQ_DATA_W   = 128;
  localparam int unsigned REL_USER_W   = 1;
  localparam int unsigned PAYLOAD_W    = 96;
  localparam int unsigned TAI_W        = 32;
  localparam int unsigned APB_ADDR_W   = 12;
  localparam int unsigned APB_DATA_W   = 32;

  // ===========================================================================
  // Time fields
  // ===========================================================================

  localparam int unsigned TIME_W       = 32;
  localparam int unsigned FRAME_W      = 10;
  localparam int unsigned SUBFRAME_W   = 4;
  localparam int unsigned SLOT_W       = 2;
  localparam int unsigned SYMBOL_W     = 4;
  localparam int unsigned CLASS_W      = 2;
  localparam int unsigned RESERVED_W   = 10;
  localparam int unsigned SYM_CYCLE_W  = 16;

  localparam int unsigned SYMBOLS      = 14;
  localparam int unsigned SLOTS        = 2;
  localparam int unsigned SUBFRAMES    = 10;
  localparam int unsigned MAX_CLASSES  = 1 << CLASS_W;

  // Edges from the first PPS sample to the alignment cycle, PPS_DELAY aside
  localparam int unsigned PPS_LATENCY  = 6;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned sym0_cycles;
    int unsigned sym_cycles;
    int unsigned frames_per_second;
    int unsigned sfn_frames;
    int unsigned num_classes;
    int unsigned queue_depth;
    int unsigned sync_stages;
    int unsigned enable_reset;
    int unsigned class_enable_reset;
    int unsigned pps_delay_reset;
    int unsigned frame_offset_reset;
    int unsigned pps_tolerance_reset;
    int unsigned open_advance_reset;
    int unsigned close_advance_reset;
  } fhc_txw_cfg_t;

  localparam fhc_txw_cfg_t FHC_TXW_CFG_DEFAULT = '{
    sym0_cycles:         13344,
    sym_cycles:          13152,
    frames_per_second:   100,
    sfn_frames:          1024,
    num_classes:         4,
    queue_depth:         64,
    sync_stages:         2,
    enable_reset:        1,
    class_enable_reset:  1,
    pps_delay_reset:     0,
    frame_offset_reset:  0,
    pps_tolerance_reset: 1,
    open_advance_reset:  0,
    close_advance_reset: 0
  };

  // ===========================================================================
  // Derived periods
  // ===========================================================================

  function automatic longint unsigned slot_cycles(fhc_txw_cfg_t cfg);
    return longint'(cfg.sym0_cycles) + (longint'(SYMBOLS) - 1) * longint'(cfg.sym_cycles);
  endfunction

  function automatic longint unsigned subframe_cycles(fhc_txw_cfg_t cfg);
    return slot_cycles(cfg) * SLOTS;
  endfunction

  function automatic longint unsigned frame_cycles(fhc_txw_cfg_t cfg);
    return subframe_cycles(cfg) * SUBFRAMES;
  endfunction

  function automatic longint unsigned second_cycles(fhc_txw_cfg_t cfg);
    return frame_cycles(cfg) * cfg.frames_per_second;
  endfunction

  function automatic longint unsigned sfn_period(fhc_txw_cfg_t cfg);
    return frame_cycles(cfg) * cfg.sfn_frames;
  endfunction

  // Start cycle of each symbol within its slot, the block's one constant table
  function automatic longint unsigned symbol_start(fhc_txw_cfg_t cfg, int unsigned symbol);
    return (symbol == 0) ? 0 :
        longint'(cfg.sym0_cycles) + (longint'(symbol) - 1) * longint'(cfg.sym_cycles);
  endfunction

  // ===========================================================================
  // Request and queue entry
  // ===========================================================================

  typedef struct packed {
    logic [RESERVED_W-1:0] reserved;
    logic [CLASS_W-1:0]    class_id;
    logic [SYMBOL_W-1:0]   symbol;
    logic [SLOT_W-1:0]     slot;
    logic [SUBFRAME_W-1:0] subframe;
    logic [FRAME_W-1:0]    frame;
    logic [PAYLOAD_W-1:0]  payload;
  } txw_req_t;

  typedef struct packed {
    logic [TIME_W-1:0] close_time;
    logic [TIME_W-1:0] open_time;
    txw_req_t          req;
  } txw_entry_t;

  localparam int unsigned ENTRY_W = $bits(txw_entry_t);

  // ===========================================================================
  // Register fields to the units
  // ===========================================================================

  typedef struct packed {
    logic                                   enable;
    logic                                   flush;
    logic                                   resync;
    logic [TIME_W-1:0]                      pps_delay;
    logic [FRAME_W-1:0]                     frame_offset;
    logic [TIME_W-1:0]                      pps_tolerance;
    logic [MAX_CLASSES-1:0]                 class_enable;
    logic [MAX_CLASSES-1:0]                 late_send;
    logic [MAX_CLASSES-1:0][TIME_W-1:0]     open_advance;
    logic [MAX_CLASSES-1:0][TIME_W-1:0]     close_advance;
  } txw_ctrl_t;

  // ===========================================================================
  // Time from the timer
  // ===========================================================================

  typedef struct packed {
    logic                  locked;
    logic                  holdover;
    logic                  flush;
    logic [TIME_W-1:0]     now;
    logic [FRAME_W-1:0]    frame;
    logic [SUBFRAME_W-1:0] subframe;
    logic                  slot;
    logic [SYMBOL_W-1:0]   symbol;
  } txw_time_t;

  typedef struct packed {
    logic              time_jump;
    logic              missing_pps;
    logic              error_valid;
    logic [TIME_W-1:0] error;
  } txw_timer_evt_t;

  // ===========================================================================
  // Request events to the counters
  // ===========================================================================

  localparam int unsigned FLUSH_COUNT_W = 8;

  typedef struct packed {
    logic                   invalid;
    logic                   order;
    logic                   unlocked;
    logic [MAX_CLASSES-1:0] released;
    logic [MAX_CLASSES-1:0] released_late;
    logic [MAX_CLASSES-1:0] dropped_late;
  } txw_req_evt_t;

  typedef logic [MAX_CLASSES-1:0][FLUSH_COUNT_W-1:0] txw_flush_count_t;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [31:0] TXW_ID      = 32'h5458_5731;
  localparam logic [31:0] TXW_VERSION = 32'h0001_0000;

endpackage
