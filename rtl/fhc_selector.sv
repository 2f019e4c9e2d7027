// =============================================================================
// fhc_selector.sv : payload delay, candidate selection and record assembly
// =============================================================================

module fhc_selector
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t CFG     = FHC_CFG_DEFAULT,
    parameter type      bfp_t   = fhc_bfp_beat_t,
    parameter type      mulaw_t = fhc_mulaw_beat_t,
    parameter type      mod_t   = fhc_mod_beat_t,
    parameter type      res_t   = fhc_check_res_t
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Encoder beats and check result
    input logic   enc_valid,
    input bfp_t   bfp_beat,
    input mulaw_t mulaw_beat,
    input mod_t   mod_beat,
    input logic   res_valid,
    input res_t   res,

    // Records
    output logic                          rec_valid,
    output logic [8*MAX_RECORD_BYTES-1:0] rec_data,
    output logic [      RECORD_LEN_W-1:0] rec_len,
    output logic [      RECORD_LEN_W-1:0] rec_hdr_off,
    output logic                          rec_last,
    output logic [         RESERVE_W-1:0] rec_credit,

    output fhc_stat_evt_t stat_evt,
    output logic          busy
);

  // ===========================================================================
  // Sizes and formats
  // ===========================================================================

  localparam int unsigned BODY_BYTES = 1 + 3 * COMP_W;
  localparam int unsigned STAGES = CHECK_LATENCY + 1;
  localparam int unsigned STAGE_B = CHECK_LATENCY - 1;
  localparam int unsigned STAGE_A = CHECK_LATENCY;
  localparam int unsigned NUM_FORMATS = 12;
  localparam int unsigned FMT_PASS = 11;
  localparam int unsigned MOD_K_MAX = 5;

  // Formats 0 to 4 are modulation with k = 1 to 5, then BFP 8, mu-law 8,
  // BFP 9, mu-law 10, BFP 12, BFP 14 and passthrough
  function automatic int unsigned format_width(input int unsigned fmt);
    case (fmt)
      0, 1, 2, 3, 4: return fmt + 1;
      5, 6:          return 8;
      7:             return 9;
      8:             return 10;
      9:             return 12;
      10:            return 14;
      default:       return 16;
    endcase
  endfunction

  // ===========================================================================
  // Payload delay line
  // ===========================================================================

  typedef struct packed {
    logic [BEAT_COMPS-1:0][13:0]          mant14;
    logic [BEAT_COMPS-1:0][11:0]          mant12;
    logic [BEAT_COMPS-1:0][8:0]           mant9;
    logic [BEAT_COMPS-1:0][7:0]           mant8;
    logic [BEAT_COMPS-1:0][MU10_W-1:0]    code10;
    logic [BEAT_COMPS-1:0][MU8_W-1:0]     code8;
    logic [BEAT_COMPS-1:0][MOD_IDX_W-1:0] index;
    fhc_comps_t                           comps;
  } payload_t;

  // Stages are separate registers, never an addressed array, so that they
  // stay flops and shift every cycle.
  payload_t              entry;
  payload_t [STAGES-1:0] line_q;
  logic     [STAGES-1:0] line_valid_q;
  logic     [STAGES-1:0] line_beat_b_q;

  assign entry = '{
          mant14: bfp_beat.mant14,
          mant12: bfp_beat.mant12,
          mant9: bfp_beat.mant9,
          mant8: bfp_beat.mant8,
          code10: mulaw_beat.code10,
          code8: mulaw_beat.code8,
          index: mod_beat.index,
          comps: bfp_beat.ctx.beat.comps
      };

  always_ff @(posedge clk) begin
    line_q <= {line_q[STAGES-2:0], entry};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid_q  <= '0;
      line_beat_b_q <= '0;
    end else begin
      line_valid_q  <= {line_valid_q[STAGES-2:0], enc_valid};
      line_beat_b_q <= {line_beat_b_q[STAGES-2:0], enc_valid & bfp_beat.ctx.beat.beat_b};
    end
  end

  // ===========================================================================
  // Candidate choice
  // ===========================================================================

  logic      [NUM_COMP_CAND-1:0] usable;
  logic      [  NUM_FORMATS-1:0] chosen;
  logic      [              7:0] hdr_byte;
  logic      [ RECORD_LEN_W-1:0] body_len;
  fhc_stat_e                     category;
  logic                          k_ok;
  fhc_sec_t                      sec;

  assign sec = res.ctx.beat.sec;
  assign k_ok = (sec.qam_bits != '0) && (32'(sec.qam_bits) <= MOD_K_MAX);
  assign usable = sec.mask & res.pass & {{(NUM_COMP_CAND - 1) {1'b1}}, k_ok};

  always_comb begin
    chosen   = '0;
    hdr_byte = {METHOD_PASS, 4'd0};
    category = (sec.mask == '0) ? STAT_PASS : STAT_FALLBACK;
    if (usable[CAND_MOD]) begin
      chosen[32'(sec.qam_bits)-1] = 1'b1;
      hdr_byte = {METHOD_MODCOMP, 4'(sec.qam_bits)};
      category = STAT_MOD;
    end else if (usable[CAND_BFP8]) begin
      chosen[5] = 1'b1;
      hdr_byte  = {METHOD_BFP8, res.ctx.bfp_exp[0]};
      category  = STAT_BFP;
    end else if (usable[CAND_MU8]) begin
      chosen[6] = 1'b1;
      hdr_byte  = {METHOD_MULAW8, res.ctx.mu_shift};
      category  = STAT_MULAW;
    end else if (usable[CAND_BFP9]) begin
      chosen[7] = 1'b1;
      hdr_byte  = {METHOD_BFP9, res.ctx.bfp_exp[1]};
      category  = STAT_BFP;
    end else if (usable[CAND_MU10]) begin
      chosen[8] = 1'b1;
      hdr_byte  = {METHOD_MULAW10, res.ctx.mu_shift};
      category  = STAT_MULAW;
    end else if (usable[CAND_BFP12]) begin
      chosen[9] = 1'b1;
      hdr_byte  = {METHOD_BFP12, res.ctx.bfp_exp[2]};
      category  = STAT_BFP;
    end else if (usable[CAND_BFP14]) begin
      chosen[10] = 1'b1;
      hdr_byte   = {METHOD_BFP14, res.ctx.bfp_exp[3]};
      category   = STAT_BFP;
    end else begin
      chosen[FMT_PASS] = 1'b1;
    end
  end

  // ===========================================================================
  // Record bodies
  // ===========================================================================

  payload_t beat_a;
  payload_t beat_b;

  assign beat_a = line_q[STAGE_A];
  assign beat_b = line_q[STAGE_B];

  // Fields of every format, zero-extended, component order
  logic [NUM_FORMATS-1:0][PRB_COMPS-1:0][COMP_W-1:0] field;

  always_comb begin
    for (int i = 0; i < PRB_COMPS; i++) begin
      payload_t src;
      int       j;
      src = (i < BEAT_COMPS) ? beat_a : beat_b;
      j   = i % BEAT_COMPS;
      for (int f = 0; f <= 4; f++) begin
        field[f][i] = COMP_W'(src.index[j]);
      end
      field[5][i]  = COMP_W'(src.mant8[j]);
      field[6][i]  = COMP_W'(src.code8[j]);
      field[7][i]  = COMP_W'(src.mant9[j]);
      field[8][i]  = COMP_W'(src.code10[j]);
      field[9][i]  = COMP_W'(src.mant12[j]);
      field[10][i] = COMP_W'(src.mant14[j]);
      field[11][i] = src.comps[j];
    end
  end

  logic [NUM_FORMATS-1:0][8*BODY_BYTES-1:0] body;

  for (genvar f = 0; f < NUM_FORMATS; f++) begin : g_format
    localparam int unsigned W = format_width(f);

    logic [PRB_COMPS*W-1:0] bits;

    for (genvar i = 0; i < PRB_COMPS; i++) begin : g_field
      assign bits[(PRB_COMPS-1-i)*W+:W] = field[f][i][W-1:0];
    end

    // Byte 0 is left for the header byte
    assign body[f][7:0] = '0;
    for (genvar b = 0; b < 3 * W; b++) begin : g_byte
      assign body[f][8*(b+1)+:8] = bits[(3*W-1-b)*8+:8];
    end
    if (3 * W + 1 < BODY_BYTES) begin : g_pad
      assign body[f][8*BODY_BYTES-1:8*(3*W+1)] = '0;
    end
  end

  logic [8*BODY_BYTES-1:0] body_sel;

  always_comb begin
    body_sel = '0;
    body_len = '0;
    for (int f = 0; f < NUM_FORMATS; f++) begin
      if (chosen[f]) begin
        body_sel = body_sel | body[f];
        body_len = body_len | RECORD_LEN_W'(1 + 3 * format_width(f));
      end
    end
    body_sel[7:0] = hdr_byte;
  end

  // ===========================================================================
  // Section header and record register
  // ===========================================================================

  logic      [   8*SEC_HDR_BYTES-1:0] sec_hdr;
  logic      [8*MAX_RECORD_BYTES-1:0] record;
  logic      [          STREAM_W-1:0] stat_stream_q;
  fhc_stat_e                          stat_category_q;

  // Sent most significant byte first, so byte 0 holds bits 47:40
  always_comb begin
    logic [8*SEC_HDR_BYTES-1:0] value;
    value = {sec.stream, sec.start_prb, sec.prb_count, sec.seq, sec.step};
    for (int b = 0; b < SEC_HDR_BYTES; b++) begin
      sec_hdr[8*b+:8] = value[8*(SEC_HDR_BYTES-1-b)+:8];
    end
  end

  assign record = res.ctx.beat.sec_first ? {body_sel, sec_hdr} : (8 * MAX_RECORD_BYTES)'(body_sel);

  always_ff @(posedge clk) begin
    if (res_valid) begin
      rec_data        <= record;
      rec_len         <= body_len + (res.ctx.beat.sec_first ? RECORD_LEN_W'(SEC_HDR_BYTES) : '0);
      rec_hdr_off     <= res.ctx.beat.sec_first ? RECORD_LEN_W'(SEC_HDR_BYTES) : '0;
      rec_last        <= res.ctx.beat.sec_last;
      rec_credit      <= fhc_reserve_beats(res.ctx.beat.sec_first, res.ctx.beat.sec_last);
      stat_stream_q   <= sec.stream;
      stat_category_q <= category;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else begin
      rec_valid <= res_valid;
    end
  end

  assign stat_evt = '{valid: rec_valid, stream: stat_stream_q, category: stat_category_q};

  assign busy = (|line_valid_q) | rec_valid;

  // Energies, the modulation flag and the budget are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{mod_beat.ok, res.sig_energy, res.err_energy, sec.recip, sec.budget,
                           res.ctx.beat.comps, res.ctx.beat.beat_b};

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

  a_res_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    res_valid |-> line_valid_q[STAGE_B] && line_beat_b_q[STAGE_B]
      && line_valid_q[STAGE_A] && !line_beat_b_q[STAGE_A])
  else $error("check result without its two encoder beats");

  a_one_choice :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) res_valid |-> $onehot(chosen))
  else $error("selection not one-hot");

  a_mod_k :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    res_valid && sec.mask[CAND_MOD] && res.pass[CAND_MOD] |-> k_ok)
  else $error("modulation candidate passed with k outside 1 to 5");

  a_record_len :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    rec_valid |-> rec_len >= RECORD_LEN_W'(4) && 32'(rec_len) <= MAX_RECORD_BYTES)
  else $error("record length outside 4 to 55 bytes");
`endif

endmodule
