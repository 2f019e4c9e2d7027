// =============================================================================
// fhc_bfw_pkg.sv : beamforming weight applicator types and sizes
// =============================================================================

package fhc_bfw_pkg;

  // ===========================================================================
  // Interface sizes
  // ===========================================================================

  localparam int unsigned IQ_W = 16;
  localparam int unsigned CPLX_W = 2 * IQ_W;
  localparam int unsigned HALF_RES = 6;
  localparam int unsigned PRB_RES = 2 * HALF_RES;
  localparam int unsigned SAMPLE_DATA_W = HALF_RES * CPLX_W;
  localparam int unsigned SAMPLE_USER_W = 5;
  localparam int unsigned WEIGHTS_PER_BEAT = 8;
  localparam int unsigned WEIGHT_DATA_W = WEIGHTS_PER_BEAT * CPLX_W;
  localparam int unsigned BEAM_W = 8;
  localparam int unsigned WEIGHT_USER_W = BEAM_W;
  localparam int unsigned DESC_DATA_W = 192;
  localparam int unsigned OUT_USER_W = 32;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // ===========================================================================
  // Descriptor fields
  // ===========================================================================

  localparam int unsigned SECTION_ID_W = 16;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned PRB_W = 9;
  localparam int unsigned LAYERS_W = 5;
  localparam int unsigned LAYER_W = 4;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned RE_W = 4;
  localparam int unsigned DESC_BEAMS = 16;
  localparam int unsigned DESC_RESERVED = DESC_DATA_W - DESC_BEAMS * BEAM_W - SECTION_ID_W
                                          - TAG_W - 2 * PRB_W - LAYERS_W - SHIFT_W;

  // Sample TUSER bits
  localparam int unsigned MARK_BIT = 0;
  localparam int unsigned TAG_LSB = 1;

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  localparam int unsigned PRODUCT_W = 2 * IQ_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 4;
  localparam int unsigned ROUND_BASE = 15;

  // ===========================================================================
  // Storage and pipeline
  // ===========================================================================

  localparam int unsigned PRB_SLOTS = 2;
  localparam int unsigned BUF_DEPTH = PRB_SLOTS * DESC_BEAMS * 2;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned BEAM_DEPTH = 1 << BEAM_W;
  localparam int unsigned RESULT_SLOTS = 3;
  localparam int unsigned RSLOT_W = 2;

  // Deepest descriptor queue. A reset loses the queue and the descriptor
  // waiting on the port, and the tag difference tells a lost descriptor from
  // a lost section only while that loss is at most half the tag range.
  localparam int unsigned DESC_DEPTH_MAX = (1 << (TAG_W - 1)) - 1;

  // Cycles from a last-layer step's issue to its results in a result slot.
  // Three result slots sustain a pass every six cycles while this is 11 or
  // less.
  localparam int unsigned MAC_DEPTH = 7;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned antennas;
    int unsigned max_layers;
    int unsigned beams;
    int unsigned prb_limit;
    int unsigned desc_depth;
    int unsigned counter_w;
    int unsigned enable_reset;
  } fhc_bfw_cfg_t;

  localparam fhc_bfw_cfg_t FHC_BFW_CFG_DEFAULT = '{
      antennas: 64,
      max_layers: 16,
      beams: 256,
      prb_limit: 273,
      desc_depth: 7,
      counter_w: 32,
      enable_reset: 1
  };

  // Layout size: the same units at eight antennas
  localparam fhc_bfw_cfg_t FHC_BFW_CFG_SMALL = '{
      antennas: 8,
      max_layers: 16,
      beams: 256,
      prb_limit: 273,
      desc_depth: 7,
      counter_w: 32,
      enable_reset: 1
  };

  // ===========================================================================
  // Descriptor, in its wire layout
  // ===========================================================================

  typedef struct packed {
    logic [DESC_RESERVED-1:0]          reserved;
    logic [SHIFT_W-1:0]                shift;
    logic [LAYERS_W-1:0]               layers;
    logic [PRB_W-1:0]                  prb_count;
    logic [PRB_W-1:0]                  start_prb;
    logic [TAG_W-1:0]                  tag;
    logic [SECTION_ID_W-1:0]           section_id;
    logic [DESC_BEAMS-1:0][BEAM_W-1:0] beams;
  } bfw_desc_t;

  // ===========================================================================
  // PRB job, ingress to sequencer through the PRB buffer
  // ===========================================================================

  typedef struct packed {
    logic [SECTION_ID_W-1:0]           section_id;
    logic [PRB_W-1:0]                  prb;
    logic                              section_last;
    logic [SHIFT_W-1:0]                shift;
    logic [LAYERS_W-1:0]               layers;
    logic [DESC_BEAMS-1:0][BEAM_W-1:0] beams;
  } bfw_job_t;

  // ===========================================================================
  // Result sideband, sequencer to egress through the MAC array
  // ===========================================================================

  typedef struct packed {
    logic [SECTION_ID_W-1:0] section_id;
    logic [PRB_W-1:0]        prb;
    logic                    half;
    logic                    section_last;
  } bfw_meta_t;

  // One step, aligned with the RAM read data it goes with
  typedef struct packed {
    logic               first;
    logic               last;
    logic [SHIFT_W-1:0] shift;
    logic [RSLOT_W-1:0] rslot;
    bfw_meta_t          meta;
  } bfw_step_t;

  // ===========================================================================
  // Register fields and events
  // ===========================================================================

  typedef struct packed {
    logic enable;
    logic clear_beams;
  } bfw_ctrl_t;

  // One pulse per event; each counter sees at most one event a cycle
  typedef struct packed {
    logic section;
    logic prb;
    logic beat;
    logic saturated;
    logic dropped;
    logic invalid;
    logic short_section;
    logic long_section;
    logic orphan_desc;
    logic orphan_section;
    logic unmarked;
    logic unloaded;
    logic weight_written;
    logic weight_discarded;
  } bfw_evt_t;

  // Output TUSER
  typedef struct packed {
    logic [1:0]              reserved;
    logic                    saturated;
    logic [RE_W-1:0]         re;
    logic [PRB_W-1:0]        prb;
    logic [SECTION_ID_W-1:0] section_id;
  } bfw_out_user_t;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [31:0] BFW_ID = 32'h4246_5731;
  localparam logic [31:0] BFW_VERSION = 32'h0001_0000;

endpackage
