// =============================================================================
// fhc_ru_expand.sv : downlink field select and expansion
// =============================================================================

module fhc_ru_expand
  import fhc_ru_pkg::*;
#(
    parameter type item_t = ru_dl_item_t,
    parameter type prb_t  = ru_dl_prb_t
) (
    input logic clk,
    input logic rst_n,

    // Cut records
    input logic  item_valid,
    input item_t item,

    // Expanded PRBs
    output logic prb_valid,
    output prb_t prb,

    output ru_dl_evt_t evt,
    output logic       busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned PAYLOAD_W       = 8 * MAX_PAYLOAD_BYTES;
  localparam int unsigned WIDTH_W         = $clog2(IQ_W + 1);
  localparam int unsigned WIDTHS          = 11;
  localparam int unsigned BFP8_W          = 8;
  localparam int unsigned BFP9_W          = 9;
  localparam int unsigned BFP12_W         = 12;
  localparam int unsigned BFP14_W         = 14;
  localparam int unsigned SEGMENT_W       = 3;
  localparam int unsigned MU8_MANTISSA_W  = 4;
  localparam int unsigned MU10_MANTISSA_W = 6;
  localparam int unsigned MU8_W           = 1 + SEGMENT_W + MU8_MANTISSA_W;
  localparam int unsigned MU10_W          = 1 + SEGMENT_W + MU10_MANTISSA_W;
  localparam int unsigned MU8_STEP_LOG    = 8 - MU8_MANTISSA_W;
  localparam int unsigned MU10_STEP_LOG   = 8 - MU10_MANTISSA_W;
  localparam int unsigned NORMAL_W        = 1 + MU8_MANTISSA_W + MU8_STEP_LOG;
  localparam int unsigned SEGMENT_SHIFT   = (1 << SEGMENT_W) - 2;
  localparam int unsigned MAGNITUDE_W     = NORMAL_W + SEGMENT_SHIFT;
  localparam int unsigned MULAW_LARGEST   = 32512;
  localparam int unsigned LEVEL_W         = MOD_MAX_BITS + 1;
  localparam int unsigned PRODUCT_W       = LEVEL_W + STEP_W + 1;
  localparam int unsigned WIDE_W          = BFP14_W + BFP_MAX_EXPONENT;
  localparam int unsigned LATENCY         = 5;

  localparam logic [IQ_W-1:0] IQ_MAX = {1'b0, {(IQ_W - 1) {1'b1}}};
  localparam logic [IQ_W-1:0] IQ_MIN = {1'b1, {(IQ_W - 1) {1'b0}}};
  // verilog_format: on

  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_PASS,
    KIND_BFP,
    KIND_MULAW,
    KIND_MOD
  } kind_e;

  typedef struct packed {
    logic                fill;
    logic [STREAM_W-1:0] stream;
    logic [PRB_W-1:0]    prb;
    logic [SEQ_W-1:0]    seq;
    logic                first;
    logic                last;
  } side_t;

  // Field widths, one select line each
  function automatic int unsigned width_of(input int unsigned code);
    case (code)
      0:       return 1;
      1:       return 2;
      2:       return 3;
      3:       return 4;
      4:       return 5;
      5:       return BFP8_W;
      6:       return BFP9_W;
      7:       return MU10_W;
      8:       return BFP12_W;
      9:       return BFP14_W;
      default: return IQ_W;
    endcase
  endfunction

  // ===========================================================================
  // Record decode
  // ===========================================================================

  kind_e               kind_next;
  logic  [WIDTH_W-1:0] width_next;
  logic  [ WIDTHS-1:0] select_next;
  side_t               side_next;

  always_comb begin
    kind_next  = KIND_NONE;
    width_next = '0;
    case (item.method)
      METHOD_PASS: begin
        if (item.param == '0) begin
          kind_next  = KIND_PASS;
          width_next = WIDTH_W'(IQ_W);
        end
      end
      METHOD_BFP8: begin
        kind_next  = KIND_BFP;
        width_next = WIDTH_W'(BFP8_W);
      end
      METHOD_BFP9: begin
        kind_next  = KIND_BFP;
        width_next = WIDTH_W'(BFP9_W);
      end
      METHOD_BFP12: begin
        kind_next  = KIND_BFP;
        width_next = WIDTH_W'(BFP12_W);
      end
      METHOD_BFP14: begin
        kind_next  = KIND_BFP;
        width_next = WIDTH_W'(BFP14_W);
      end
      METHOD_MULAW8: begin
        kind_next  = KIND_MULAW;
        width_next = WIDTH_W'(MU8_W);
      end
      METHOD_MULAW10: begin
        kind_next  = KIND_MULAW;
        width_next = WIDTH_W'(MU10_W);
      end
      METHOD_MOD: begin
        if (item.param != '0 && item.param <= PARAM_W'(MOD_MAX_BITS)) begin
          kind_next  = KIND_MOD;
          width_next = WIDTH_W'(item.param);
        end
      end
      default: ;
    endcase

    if (kind_next == KIND_BFP && item.param > PARAM_W'(BFP_MAX_EXPONENT)) begin
      kind_next = KIND_NONE;
    end
    if (item.fill) begin
      kind_next = KIND_NONE;
    end
  end

  for (genvar code = 0; code < WIDTHS; code++) begin : g_select
    assign select_next[code] = kind_next != KIND_NONE && 32'(width_next) == width_of(code);
  end

  always_comb begin
    side_next        = '0;
    side_next.fill   = item.fill;
    side_next.stream = item.stream;
    side_next.prb    = item.prb;
    side_next.seq    = item.seq;
    side_next.first  = item.first;
    side_next.last   = item.last;
  end

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  logic record_valid;
  logic field_valid;
  logic operand_valid;
  logic wide_valid;
  logic saturated;
  logic wide_saturated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid  <= 1'b0;
      field_valid   <= 1'b0;
      operand_valid <= 1'b0;
      wide_valid    <= 1'b0;
      prb_valid     <= 1'b0;
      saturated     <= 1'b0;
    end else begin
      record_valid  <= item_valid;
      field_valid   <= record_valid;
      operand_valid <= field_valid;
      wide_valid    <= operand_valid;
      prb_valid     <= wide_valid;
      saturated     <= wide_valid && wide_saturated;
    end
  end

  // ===========================================================================
  // Stage 1: record
  // ===========================================================================

  side_t                              record_side;
  kind_e                              record_kind;
  logic  [          WIDTH_W-1:0]      record_width;
  logic  [           WIDTHS-1:0]      record_select;
  logic  [          PARAM_W-1:0]      record_param;
  logic  [           STEP_W-1:0]      record_step;
  logic  [MAX_PAYLOAD_BYTES-1:0][7:0] record_payload;
  logic  [        PAYLOAD_W-1:0]      record_bits;

  always_ff @(posedge clk) begin
    if (item_valid) begin
      record_side    <= side_next;
      record_kind    <= kind_next;
      record_width   <= width_next;
      record_select  <= select_next;
      record_param   <= item.param;
      record_step    <= item.step;
      record_payload <= item.payload;
    end
  end

  // Payload byte 0 leads, so it takes the top of the bit string
  for (genvar index = 0; index < MAX_PAYLOAD_BYTES; index++) begin : g_byte
    assign record_bits[PAYLOAD_W-1-8*index-:8] = record_payload[index];
  end

  // ===========================================================================
  // Stage 2: fields
  // ===========================================================================

  side_t                           field_side;
  kind_e                           field_kind;
  logic  [  WIDTH_W-1:0]           field_width;
  logic  [  PARAM_W-1:0]           field_param;
  logic  [   STEP_W-1:0]           field_step;
  logic  [PRB_COMPS-1:0][IQ_W-1:0] fields;
  logic  [PRB_COMPS-1:0][IQ_W-1:0] fields_next;

  always_ff @(posedge clk) begin
    if (record_valid) begin
      field_side  <= record_side;
      field_kind  <= record_kind;
      field_width <= record_width;
      field_param <= record_param;
      field_step  <= record_step;
      fields      <= fields_next;
    end
  end

  // Shared by the lanes of the next stage
  logic             field_mu10;
  logic [ IQ_W-1:0] field_half;
  logic [LEVEL_W:0] field_offset;

  assign field_mu10   = 32'(field_width) == MU10_W;
  assign field_half   = (field_param == '0) ? '0 : IQ_W'(1) << (field_param - PARAM_W'(1));
  assign field_offset = (LEVEL_W + 1)'(1) << field_param;

  // ===========================================================================
  // Stage 3: operands
  // ===========================================================================

  side_t                           operand_side;
  kind_e                           operand_kind;
  logic  [  PARAM_W-1:0]           operand_param;
  logic  [   STEP_W-1:0]           operand_step;
  logic  [PRB_COMPS-1:0][IQ_W-1:0] operands;
  logic  [PRB_COMPS-1:0][IQ_W-1:0] operands_next;
  logic  [PRB_COMPS-1:0]           operand_sign;
  logic  [PRB_COMPS-1:0]           operand_sign_next;

  always_ff @(posedge clk) begin
    if (field_valid) begin
      operand_side  <= field_side;
      operand_kind  <= field_kind;
      operand_param <= field_param;
      operand_step  <= field_step;
      operands      <= operands_next;
      operand_sign  <= operand_sign_next;
    end
  end

  // ===========================================================================
  // Stage 4: wide values
  // ===========================================================================

  // Every method meets one saturation here, but only modulation reports it,
  // because the engine's own BFP records saturate (m = 64 at e = 9).

  side_t                             wide_side;
  kind_e                             wide_kind;
  logic  [PRB_COMPS-1:0][WIDE_W-1:0] wides;
  logic  [PRB_COMPS-1:0][WIDE_W-1:0] wides_next;
  logic  [PRB_COMPS-1:0]             wide_over;

  always_ff @(posedge clk) begin
    if (operand_valid) begin
      wide_side <= operand_side;
      wide_kind <= operand_kind;
      wides     <= wides_next;
    end
  end

  assign wide_saturated = wide_kind == KIND_MOD && |wide_over;

  // ===========================================================================
  // Components
  // ===========================================================================

  logic [PRB_COMPS-1:0][IQ_W-1:0] comps_next;

  for (genvar comp = 0; comp < PRB_COMPS; comp++) begin : g_comp

    // Field select
    logic [WIDTHS-1:0][IQ_W-1:0] candidates;

    for (genvar code = 0; code < WIDTHS; code++) begin : g_width
      localparam int unsigned FIELD_W = width_of(code);
      localparam int unsigned FIELD_TOP = PAYLOAD_W - 1 - comp * FIELD_W;

      assign candidates[code] = IQ_W'(record_bits[FIELD_TOP-:FIELD_W]);
    end

    always_comb begin
      fields_next[comp] = '0;
      for (int code = 0; code < WIDTHS; code++) begin
        fields_next[comp] = fields_next[comp] | (candidates[code] & {IQ_W{record_select[code]}});
      end
    end

    // BFP mantissa
    logic [IQ_W-1:0] field;
    logic [IQ_W-1:0] mantissa;

    assign field = fields[comp];

    always_comb begin
      case (32'(field_width))
        BFP8_W:  mantissa = IQ_W'($signed(field[BFP8_W-1:0]));
        BFP9_W:  mantissa = IQ_W'($signed(field[BFP9_W-1:0]));
        BFP12_W: mantissa = IQ_W'($signed(field[BFP12_W-1:0]));
        BFP14_W: mantissa = IQ_W'($signed(field[BFP14_W-1:0]));
        default: mantissa = field;
      endcase
    end

    // Mu-law magnitude plus half of the shift step
    logic                   code_sign;
    logic [  SEGMENT_W-1:0] segment;
    logic [   NORMAL_W-1:0] normal;
    logic [MAGNITUDE_W-1:0] magnitude;
    logic [       IQ_W-1:0] rounding;

    always_comb begin
      if (field_mu10) begin
        code_sign = field[MU10_W-1];
        segment   = field[MU10_MANTISSA_W+:SEGMENT_W];
        normal    = {segment != '0, field[MU10_MANTISSA_W-1:0], MU10_STEP_LOG'(0)};
      end else begin
        code_sign = field[MU8_W-1];
        segment   = field[MU8_MANTISSA_W+:SEGMENT_W];
        normal    = {segment != '0, field[MU8_MANTISSA_W-1:0], MU8_STEP_LOG'(0)};
      end
    end

    assign magnitude = (segment == '0) ? MAGNITUDE_W'(normal) :
        MAGNITUDE_W'(normal) << (segment - SEGMENT_W'(1));
    assign rounding = IQ_W'(magnitude) + field_half;

    // Constellation level 2 * index + 1 - 2^k
    logic signed [LEVEL_W:0] level;

    assign level = $signed({1'b0, field[LEVEL_W-2:0], 1'b1}) - $signed(field_offset);

    // Operand by method
    always_comb begin
      operand_sign_next[comp] = 1'b0;
      case (field_kind)
        KIND_PASS: operands_next[comp] = field;
        KIND_BFP:  operands_next[comp] = mantissa;
        KIND_MULAW: begin
          operands_next[comp]     = rounding;
          operand_sign_next[comp] = code_sign;
        end
        KIND_MOD:  operands_next[comp] = IQ_W'(level);
        default:   operands_next[comp] = '0;
      endcase
    end

    // Scale by method
    logic        [     IQ_W-1:0] operand;
    logic        [     IQ_W-1:0] restored;
    logic signed [  LEVEL_W-1:0] factor;
    logic signed [     STEP_W:0] step;
    logic signed [PRODUCT_W-1:0] product;

    assign operand  = operands[comp];
    assign restored = operand >> operand_param;
    assign factor   = operand[LEVEL_W-1:0];
    assign step     = {1'b0, operand_step};
    assign product  = PRODUCT_W'(factor) * PRODUCT_W'(step);

    always_comb begin
      case (operand_kind)
        KIND_PASS: wides_next[comp] = WIDE_W'($signed(operand));
        KIND_BFP:  wides_next[comp] = WIDE_W'($signed(operand)) <<< operand_param;
        KIND_MULAW: begin
          if (operand_sign[comp]) begin
            wides_next[comp] = -WIDE_W'(restored);
          end else begin
            wides_next[comp] = WIDE_W'(restored);
          end
        end
        KIND_MOD:  wides_next[comp] = WIDE_W'(product);
        default:   wides_next[comp] = '0;
      endcase
    end

    // Saturate to 16 bits
    logic [WIDE_W-1:0] wide;
    logic              above;
    logic              below;

    assign wide = wides[comp];
    assign above = !wide[WIDE_W-1] && |wide[WIDE_W-2:IQ_W-1];
    assign below = wide[WIDE_W-1] && !(&wide[WIDE_W-2:IQ_W-1]);
    assign wide_over[comp] = above || below;

    always_comb begin
      if (above) begin
        comps_next[comp] = IQ_MAX;
      end else if (below) begin
        comps_next[comp] = IQ_MIN;
      end else begin
        comps_next[comp] = wide[IQ_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  prb_t prb_next;

  always_comb begin
    prb_next        = '0;
    prb_next.comps  = comps_next;
    prb_next.fill   = wide_side.fill;
    prb_next.stream = wide_side.stream;
    prb_next.prb    = wide_side.prb;
    prb_next.seq    = wide_side.seq;
    prb_next.first  = wide_side.first;
    prb_next.last   = wide_side.last;
  end

  always_ff @(posedge clk) begin
    if (wide_valid) begin
      prb <= prb_next;
    end
  end

  always_comb begin
    evt           = '0;
    evt.saturated = saturated;
  end

  assign busy = record_valid || field_valid || operand_valid || wide_valid || prb_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (PRODUCT_W <= WIDE_W)
    else $fatal(1, "modulation product wider than the scale stage");
    assert (MAGNITUDE_W < IQ_W)
    else $fatal(1, "mu-law magnitude leaves no room for the rounding half");
  end

  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  // Reset shadow of the pipeline timing
  logic [LATENCY-1:0] valid_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_shadow <= '0;
    end else begin
      valid_shadow <= {valid_shadow[LATENCY-2:0], item_valid};
    end
  end

  // Payload bytes past the record are not read, so only the header must be known
  a_item_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) item_valid |-> !$isunknown(
      {item.fill, item.method, item.param, side_next}
  ))
  else $error("item with unknown header bits");

  a_item_defined :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    item_valid && !item.fill |->
      kind_next != KIND_NONE && !(kind_next == KIND_MOD && item.step == '0))
  else $error("undefined record, method %0d parameter %0d", item.method, item.param);

  a_prb_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    prb_valid == valid_shadow[LATENCY-1])
  else $error("expanded PRB out of step with its item");

  a_fill_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    prb_valid && prb.fill |-> prb.comps == '0)
  else $error("zero-filled PRB with a component not zero");

  for (genvar comp = 0; comp < PRB_COMPS; comp++) begin : g_check
    a_mulaw_range :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
      wide_valid && wide_kind == KIND_MULAW |->
        $signed(
        wides[comp]
    ) <= $signed(
        WIDE_W'(MULAW_LARGEST)
    ) && $signed(
        wides[comp]
    ) >= -$signed(
        WIDE_W'(MULAW_LARGEST)
    ))
    else $error("mu-law component %0d outside the code range", comp);
  end

  a_saturated_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) evt.saturated |-> prb_valid)
  else $error("saturation event without an expanded PRB");

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) busy == (valid_shadow != '0))
  else $error("busy disagrees with the items in flight");
`endif

endmodule
