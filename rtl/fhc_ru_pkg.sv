// =============================================================================
// fhc_ru_pkg.sv : RU decompressor and uplink combiner types and sizes
// =============================================================================

package fhc_ru_pkg;

  // ===========================================================================
  // Interface sizes
  // ===========================================================================

  localparam int unsigned IQ_W = 16;
  localparam int unsigned HALF_RES = 6;
  localparam int unsigned PRB_RES = 2 * HALF_RES;
  localparam int unsigned PRB_COMPS = 2 * PRB_RES;
  localparam int unsigned BEAT_COMPS = 2 * HALF_RES;
  localparam int unsigned SAMPLE_DATA_W = BEAT_COMPS * IQ_W;
  localparam int unsigned PKT_BYTES = 32;
  localparam int unsigned PKT_DATA_W = 8 * PKT_BYTES;
  localparam int unsigned MAX_SOURCES = 4;
  localparam int unsigned UL_DESC_W = 64;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // ===========================================================================
  // Field widths
  // ===========================================================================

  localparam int unsigned STREAMS = 16;
  localparam int unsigned STREAM_W = 4;
  localparam int unsigned PRB_W = 9;
  localparam int unsigned SEQ_W = 10;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned METHOD_W = 4;
  localparam int unsigned PARAM_W = 4;
  localparam int unsigned SECTION_ID_W = 16;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned SHIFT_W = 2;
  localparam int unsigned WINDOW_W = 16;

  // ===========================================================================
  // Wire format
  // ===========================================================================

  localparam int unsigned SECTION_HDR_BYTES = 6;
  localparam int unsigned MAX_PAYLOAD_BYTES = 48;
  localparam int unsigned MAX_RECORD_BYTES = 1 + MAX_PAYLOAD_BYTES;
  localparam int unsigned MAX_CUT_BYTES = SECTION_HDR_BYTES + MAX_RECORD_BYTES;
  localparam int unsigned WINDOW_BYTES = 96;

  // Method codes of the record header byte
  localparam logic [METHOD_W-1:0] METHOD_PASS = 4'd0;
  localparam logic [METHOD_W-1:0] METHOD_BFP8 = 4'd1;
  localparam logic [METHOD_W-1:0] METHOD_BFP9 = 4'd2;
  localparam logic [METHOD_W-1:0] METHOD_BFP12 = 4'd3;
  localparam logic [METHOD_W-1:0] METHOD_BFP14 = 4'd4;
  localparam logic [METHOD_W-1:0] METHOD_MULAW8 = 4'd5;
  localparam logic [METHOD_W-1:0] METHOD_MULAW10 = 4'd6;
  localparam logic [METHOD_W-1:0] METHOD_MOD = 4'd7;
  localparam int unsigned METHODS = 8;

  localparam int unsigned BFP_MAX_EXPONENT = 9;
  localparam int unsigned MOD_MAX_BITS = 5;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned sources;
    int unsigned src_fifo_depth;
    int unsigned desc_depth;
    int unsigned prb_limit;
    int unsigned counter_w;
    int unsigned dl_enable_reset;
    int unsigned ul_enable_reset;
    int unsigned window_reset;
  } fhc_ru_cfg_t;

  localparam fhc_ru_cfg_t FHC_RU_CFG_DEFAULT = '{
      sources: 4,
      src_fifo_depth: 128,
      desc_depth: 8,
      prb_limit: 273,
      counter_w: 32,
      dl_enable_reset: 1,
      ul_enable_reset: 1,
      window_reset: 512
  };

  // Test size: two sources, short FIFOs and 4-bit counters that wrap quickly
  localparam fhc_ru_cfg_t FHC_RU_CFG_SMALL = '{
      sources: 2,
      src_fifo_depth: 16,
      desc_depth: 4,
      prb_limit: 273,
      counter_w: 4,
      dl_enable_reset: 1,
      ul_enable_reset: 1,
      window_reset: 64
  };

  // Medium size: three sources on 64-word register files, both enables
  // cleared at reset
  localparam fhc_ru_cfg_t FHC_RU_CFG_MEDIUM = '{
      sources: 3,
      src_fifo_depth: 64,
      desc_depth: 6,
      prb_limit: 273,
      counter_w: 16,
      dl_enable_reset: 0,
      ul_enable_reset: 0,
      window_reset: 300
  };

  // ===========================================================================
  // Port layouts
  // ===========================================================================

  // Uplink descriptor, one beat a section
  typedef struct packed {
    logic [UL_DESC_W-SECTION_ID_W-TAG_W-2*PRB_W-MAX_SOURCES-SHIFT_W-1:0] reserved;
    logic [SHIFT_W-1:0]                                                   shift;
    logic [MAX_SOURCES-1:0]                                               mask;
    logic [PRB_W-1:0]                                                     prb_count;
    logic [PRB_W-1:0]                                                     start_prb;
    logic [TAG_W-1:0]                                                     tag;
    logic [SECTION_ID_W-1:0]                                              section_id;
  } ru_ul_desc_t;

  // Downlink sample TUSER
  typedef struct packed {
    logic                fill;
    logic [SEQ_W-1:0]    seq;
    logic [PRB_W-1:0]    prb;
    logic [STREAM_W-1:0] stream;
    logic                mark;
  } ru_dl_user_t;

  // Uplink source TUSER; the section ID is read on the marked beat only
  typedef struct packed {
    logic [SECTION_ID_W-1:0] section_id;
    logic                    mark;
  } ru_src_user_t;

  // Uplink sample TUSER; bits 4:0 are the engine's sample-port TUSER
  typedef struct packed {
    logic                    fill;
    logic [SECTION_ID_W-1:0] section_id;
    logic [TAG_W-1:0]        tag;
    logic                    mark;
  } ru_ul_user_t;

  localparam int unsigned DL_USER_W = $bits(ru_dl_user_t);
  localparam int unsigned SRC_USER_W = $bits(ru_src_user_t);
  localparam int unsigned UL_USER_W = $bits(ru_ul_user_t);

  // ===========================================================================
  // Downlink internal
  // ===========================================================================

  // PRB slots of the output FIFO that the unpack unit holds credits for
  localparam int unsigned DL_PRB_SLOTS = 8;

  // One cut from the unpack unit: a record or a zero-filled PRB. payload[0]
  // is the first payload byte, so field 0 starts at payload[0][7].
  typedef struct packed {
    logic                                   fill;
    logic [METHOD_W-1:0]                    method;
    logic [PARAM_W-1:0]                     param;
    logic [MAX_PAYLOAD_BYTES-1:0][7:0]      payload;
    logic [STEP_W-1:0]                      step;
    logic [STREAM_W-1:0]                    stream;
    logic [PRB_W-1:0]                       prb;
    logic [SEQ_W-1:0]                       seq;
    logic                                   first;
    logic                                   last;
  } ru_dl_item_t;

  // One expanded PRB, both beats, from the expander to the output unit.
  // comps[i] is component i of the PRB (beat A holds 0 to 11).
  typedef struct packed {
    logic [PRB_COMPS-1:0][IQ_W-1:0] comps;
    logic                           fill;
    logic [STREAM_W-1:0]            stream;
    logic [PRB_W-1:0]               prb;
    logic [SEQ_W-1:0]               seq;
    logic                           first;
    logic                           last;
  } ru_dl_prb_t;

  // ===========================================================================
  // Uplink internal
  // ===========================================================================

  // One source beat as held in the source FIFO
  typedef struct packed {
    logic [SAMPLE_DATA_W-1:0] data;
    logic                     mark;
    logic [SECTION_ID_W-1:0]  section_id;
    logic                     last;
  } ru_src_beat_t;

  // Output beat slots that the aligner holds credits for
  localparam int unsigned UL_OUT_SLOTS = 8;

  // One issued output beat, aligner to sum. add has a bit for every source
  // whose head beat contributes.
  typedef struct packed {
    logic [MAX_SOURCES-1:0] add;
    logic [SHIFT_W-1:0]     shift;
    ru_ul_user_t            user;
    logic                   last;
  } ru_ul_issue_t;

  // ===========================================================================
  // Control and events
  // ===========================================================================

  typedef struct packed {
    logic                dl_enable;
    logic                ul_enable;
    logic [WINDOW_W-1:0] window;
  } ru_ctrl_t;

  // Downlink events, one pulse each. prb goes with method and fill.
  typedef struct packed {
    logic                section;
    logic                prb;
    logic [METHOD_W-1:0] method;
    logic                fill;
    logic                bad_header;
    logic                bad_record;
    logic                short_packet;
    logic                long_packet;
    logic                tkeep;
    logic                seq_gap;
    logic                saturated;
  } ru_dl_evt_t;

  // Uplink events; the per-source fields have one bit a source
  typedef struct packed {
    logic                   section;
    logic                   beat;
    logic                   invalid;
    logic                   zero_section;
    logic                   saturated;
    logic [MAX_SOURCES-1:0] lost;
    logic [MAX_SOURCES-1:0] stale;
    logic [MAX_SOURCES-1:0] unmarked;
    logic [MAX_SOURCES-1:0] late;
    logic [MAX_SOURCES-1:0] short_section;
    logic [MAX_SOURCES-1:0] long_section;
  } ru_ul_evt_t;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [31:0] RU_ID = 32'h5255_4331;
  localparam logic [31:0] RU_VERSION = 32'h0001_0000;

endpackage
