// =============================================================================
// fhc_pkg.sv : shared types, sizes and candidate table
// =============================================================================

package fhc_pkg;

  // ===========================================================================
  // Interface sizes
  // ===========================================================================

  localparam int unsigned COMP_W = 16;
  localparam int unsigned BEAT_COMPS = 12;
  localparam int unsigned PRB_COMPS = 24;
  localparam int unsigned IQ_DATA_W = BEAT_COMPS * COMP_W;
  localparam int unsigned IQ_TAG_W = 4;
  localparam int unsigned IQ_USER_W = 1 + IQ_TAG_W;
  localparam int unsigned DESC_DATA_W = 96;
  localparam int unsigned EGRESS_BYTES = 32;
  localparam int unsigned EGRESS_DATA_W = 8 * EGRESS_BYTES;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // ===========================================================================
  // Field widths
  // ===========================================================================

  localparam int unsigned NUM_STREAMS = 16;
  localparam int unsigned STREAM_W = 4;
  localparam int unsigned PRB_W = 9;
  localparam int unsigned MASK_W = 7;
  localparam int unsigned QAM_W = 3;
  localparam int unsigned STEP_W = 16;
  localparam int unsigned RECIP_W = 17;
  localparam int unsigned RECIP_FRAC_W = 16;
  localparam int unsigned BUDGET_W = 5;
  localparam int unsigned SEQ_W = 10;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned MOD_IDX_W = 5;
  localparam int unsigned TIMEOUT_W = 8;

  localparam int unsigned NUM_BFP = 4;
  localparam int unsigned MU8_W = 8;
  localparam int unsigned MU10_W = 10;
  localparam int unsigned NUM_CAND = 8;
  localparam int unsigned NUM_COMP_CAND = 7;
  localparam int unsigned NUM_ERR_CAND = 6;
  localparam int unsigned NUM_STAT = 5;

  localparam int unsigned SIG_ENERGY_W = 35;
  localparam int unsigned ERR_ENERGY_W = 36;

  // ===========================================================================
  // Egress record
  // ===========================================================================

  localparam int unsigned SEC_HDR_BYTES = 6;
  localparam int unsigned MAX_RECORD_BYTES = 55;
  localparam int unsigned RECORD_LEN_W = 6;
  localparam int unsigned KEEP_COUNT_W = 6;
  localparam int unsigned RESERVE_W = 2;

  // ===========================================================================
  // Fixed unit latencies
  // ===========================================================================

  // Encoder outputs follow the exponent unit's beat by ENC_LATENCY cycles,
  // and the check result follows the encoders' beat B by CHECK_LATENCY.
  localparam int unsigned ENC_LATENCY = 3;
  localparam int unsigned CHECK_LATENCY = 9;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned prb_limit;
    int unsigned desc_fifo_depth;
    int unsigned egress_fifo_depth;
    int unsigned flush_timeout_reset;
    int unsigned budget_reset;
    int unsigned global_enable_reset;
    int unsigned stream_enable_reset;
  } fhc_cfg_t;

  localparam fhc_cfg_t FHC_CFG_DEFAULT = '{
      prb_limit: 273,
      desc_fifo_depth: 5,
      egress_fifo_depth: 64,
      flush_timeout_reset: 8,
      budget_reset: 12,
      global_enable_reset: 1,
      stream_enable_reset: 1
  };

  localparam int unsigned FIFO_LEVEL_W = 7;
  localparam int unsigned RESERVED_W = 8;

  // ===========================================================================
  // Candidates, methods and statistics
  // ===========================================================================

  // Candidate index is the selector's order of preference and the mask bit
  typedef enum logic [2:0] {
    CAND_MOD   = 3'd0,
    CAND_BFP8  = 3'd1,
    CAND_MU8   = 3'd2,
    CAND_BFP9  = 3'd3,
    CAND_MU10  = 3'd4,
    CAND_BFP12 = 3'd5,
    CAND_BFP14 = 3'd6,
    CAND_PASS  = 3'd7
  } fhc_cand_e;

  // Method code carried in bits 7:4 of the PRB header byte
  typedef enum logic [3:0] {
    METHOD_PASS    = 4'd0,
    METHOD_BFP8    = 4'd1,
    METHOD_BFP9    = 4'd2,
    METHOD_BFP12   = 4'd3,
    METHOD_BFP14   = 4'd4,
    METHOD_MULAW8  = 4'd5,
    METHOD_MULAW10 = 4'd6,
    METHOD_MODCOMP = 4'd7
  } fhc_method_e;

  typedef enum logic [2:0] {
    STAT_MOD      = 3'd0,
    STAT_BFP      = 3'd1,
    STAT_MULAW    = 3'd2,
    STAT_PASS     = 3'd3,
    STAT_FALLBACK = 3'd4
  } fhc_stat_e;

  // Error energy slots, in mask order without modulation compression
  localparam int unsigned ERR_BFP8 = 0;
  localparam int unsigned ERR_MU8 = 1;
  localparam int unsigned ERR_BFP9 = 2;
  localparam int unsigned ERR_MU10 = 3;
  localparam int unsigned ERR_BFP12 = 4;
  localparam int unsigned ERR_BFP14 = 5;

  // BFP slots: 0 is 8 bits, 1 is 9, 2 is 12, 3 is 14
  function automatic int unsigned fhc_bfp_width(input int unsigned slot);
    case (slot)
      0:       return 8;
      1:       return 9;
      2:       return 12;
      default: return 14;
    endcase
  endfunction

  // ===========================================================================
  // Descriptor, as carried on the descriptor stream's TDATA
  // ===========================================================================

  typedef struct packed {
    logic [14:0]         reserved_hi;
    logic [RECIP_W-1:0]  recip;
    logic [11:0]         reserved_mid;
    logic [IQ_TAG_W-1:0] tag;
    logic [STEP_W-1:0]   step;
    logic [QAM_W-1:0]    qam_bits;
    logic [MASK_W-1:0]   mask;
    logic [PRB_W-1:0]    prb_count;
    logic [PRB_W-1:0]    start_prb;
    logic [STREAM_W-1:0] stream;
  } fhc_desc_t;

  // ===========================================================================
  // Inter-unit payloads
  // ===========================================================================

  typedef logic signed [COMP_W-1:0] fhc_comp_t;
  typedef fhc_comp_t [BEAT_COMPS-1:0] fhc_comps_t;

  // Section context, captured once per section
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [PRB_W-1:0]    start_prb;
    logic [PRB_W-1:0]    prb_count;
    logic [MASK_W-1:0]   mask;
    logic [QAM_W-1:0]    qam_bits;
    logic [STEP_W-1:0]   step;
    logic [RECIP_W-1:0]  recip;
    logic [BUDGET_W-1:0] budget;
    logic [SEQ_W-1:0]    seq;
  } fhc_sec_t;

  // Ingress to PRB exponent
  typedef struct packed {
    fhc_sec_t   sec;
    logic       sec_first;
    logic       sec_last;
    logic       beat_b;
    fhc_comps_t comps;
  } fhc_beat_t;

  // PRB exponent to the encoders
  typedef struct packed {
    fhc_beat_t                     beat;
    logic [NUM_BFP-1:0][EXP_W-1:0] bfp_exp;
    logic [SHIFT_W-1:0]            mu_shift;
  } fhc_exp_beat_t;

  // Block-floating-point bank output
  typedef struct packed {
    fhc_exp_beat_t               ctx;
    logic [BEAT_COMPS-1:0][13:0] mant14;
    logic [BEAT_COMPS-1:0][11:0] mant12;
    logic [BEAT_COMPS-1:0][8:0]  mant9;
    logic [BEAT_COMPS-1:0][7:0]  mant8;
  } fhc_bfp_beat_t;

  // Mu-law encoder output: sign, 3-bit segment, mantissa
  typedef struct packed {
    logic [BEAT_COMPS-1:0][MU10_W-1:0] code10;
    logic [BEAT_COMPS-1:0][MU8_W-1:0]  code8;
  } fhc_mulaw_beat_t;

  // Modulation compressor output
  typedef struct packed {
    logic [BEAT_COMPS-1:0][MOD_IDX_W-1:0] index;
    logic                                 ok;
  } fhc_mod_beat_t;

  // Inline check result, one per PRB
  typedef struct packed {
    fhc_exp_beat_t                             ctx;
    logic [NUM_COMP_CAND-1:0]                  pass;
    logic [SIG_ENERGY_W-1:0]                   sig_energy;
    logic [NUM_ERR_CAND-1:0][ERR_ENERGY_W-1:0] err_energy;
  } fhc_check_res_t;

  // ===========================================================================
  // Registers, errors and statistics
  // ===========================================================================

  typedef struct packed {
    logic                                 global_enable;
    logic [NUM_STREAMS-1:0]               stream_enable;
    logic [NUM_STREAMS-1:0][BUDGET_W-1:0] stream_budget;
    logic [TIMEOUT_W-1:0]                 flush_timeout;
  } fhc_ctrl_t;

  typedef struct packed {
    logic orphan_sec;
    logic orphan_desc;
    logic unmarked_beat;
    logic long_sec;
    logic short_sec;
    logic disabled_sec;
    logic invalid_desc;
  } fhc_err_evt_t;

  localparam int unsigned NUM_ERR = 7;

  typedef struct packed {
    logic                valid;
    logic [STREAM_W-1:0] stream;
    fhc_stat_e           category;
  } fhc_stat_evt_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Egress FIFO beats reserved for a PRB by its place in the section
  function automatic logic [RESERVE_W-1:0] fhc_reserve_beats(input logic sec_first,
                                                             input logic sec_last);
    case ({
      sec_first, sec_last
    })
      2'b10:   return 2'd1;
      2'b00:   return 2'd2;
      2'b01:   return 2'd3;
      default: return 2'd2;
    endcase
  endfunction

endpackage
