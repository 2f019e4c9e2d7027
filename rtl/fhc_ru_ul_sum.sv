// =============================================================================
// fhc_ru_ul_sum.sv : uplink source sum, rounding and output FIFO
// =============================================================================

module fhc_ru_ul_sum
  import fhc_ru_pkg::*;
#(
    parameter fhc_ru_cfg_t CFG     = FHC_RU_CFG_DEFAULT,
    parameter type         issue_t = ru_ul_issue_t
) (
    input logic clk,
    input logic rst_n,

    // Issued beats and the source heads they add
    input logic                                        issue_valid,
    input issue_t                                      issue,
    input logic   [CFG.sources-1:0][SAMPLE_DATA_W-1:0] head_data,

    // Uplink samples
    output logic                     m_axis_ul_tvalid,
    input  logic                     m_axis_ul_tready,
    output logic [SAMPLE_DATA_W-1:0] m_axis_ul_tdata,
    output logic [    UL_USER_W-1:0] m_axis_ul_tuser,
    output logic                     m_axis_ul_tlast,

    output logic credit_return,

    output ru_ul_evt_t evt,
    output logic       busy
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned SOURCES = CFG.sources;
  localparam int unsigned PAIR_W  = IQ_W + 1;
  localparam int unsigned SUM_W   = IQ_W + 2;

  localparam logic [MAX_SOURCES-1:0] SOURCE_MASK = MAX_SOURCES'((1 << SOURCES) - 1);

  localparam logic signed [SUM_W:0] OUT_MAX = (SUM_W + 1)'(32767);
  localparam logic signed [SUM_W:0] OUT_MIN = -(SUM_W + 1)'(32768);
  // verilog_format: on

  typedef struct packed {
    logic [SHIFT_W-1:0] shift;
    ru_ul_user_t        user;
    logic               last;
  } meta_t;

  typedef struct packed {
    logic [SAMPLE_DATA_W-1:0] data;
    ru_ul_user_t              user;
    logic                     last;
  } out_beat_t;

  // ===========================================================================
  // Head capture
  // ===========================================================================

  // The heads are taken every cycle, so the issue does not drive a wide
  // enable. Only the beats marked valid go further.
  logic                                              valid_a;
  meta_t                                             meta_a;
  logic  [MAX_SOURCES-1:0]                           add_a;
  logic  [    SOURCES-1:0][BEAT_COMPS-1:0][IQ_W-1:0] data_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
    end else begin
      valid_a <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    meta_a <= '{shift: issue.shift, user: issue.user, last: issue.last};
    add_a  <= issue.add;
    data_a <= head_data;
  end

  // ===========================================================================
  // Pair sums
  // ===========================================================================

  logic                                                      valid_b;
  meta_t                                                     meta_b;
  logic signed [ BEAT_COMPS-1:0][           1:0][PAIR_W-1:0] pair_b;
  logic signed [ BEAT_COMPS-1:0][           1:0][PAIR_W-1:0] pair_sum;
  logic signed [MAX_SOURCES-1:0][BEAT_COMPS-1:0][  IQ_W-1:0] term;

  always_comb begin
    term = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (add_a[s]) begin
        term[s] = data_a[s];
      end
    end
    for (int j = 0; j < BEAT_COMPS; j++) begin
      pair_sum[j][0] = PAIR_W'(signed'(term[0][j])) + PAIR_W'(signed'(term[1][j]));
      pair_sum[j][1] = PAIR_W'(signed'(term[2][j])) + PAIR_W'(signed'(term[3][j]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b <= 1'b0;
    end else begin
      valid_b <= valid_a;
    end
  end

  always_ff @(posedge clk) begin
    meta_b <= meta_a;
    pair_b <= pair_sum;
  end

  // ===========================================================================
  // Source sum
  // ===========================================================================

  logic                                    valid_c;
  meta_t                                   meta_c;
  logic signed [BEAT_COMPS-1:0][SUM_W-1:0] sum_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c <= 1'b0;
    end else begin
      valid_c <= valid_b;
    end
  end

  always_ff @(posedge clk) begin
    meta_c <= meta_b;
    for (int j = 0; j < BEAT_COMPS; j++) begin
      sum_c[j] <= SUM_W'(signed'(pair_b[j][0])) + SUM_W'(signed'(pair_b[j][1]));
    end
  end

  // ===========================================================================
  // Rounding and saturation
  // ===========================================================================

  // Ties go to even. An arithmetic shift floors, so the bits shifted out are
  // the non-negative remainder for either sign.
  function automatic logic signed [SUM_W:0] round_even(input logic signed [SUM_W-1:0] sum,
                                                       input logic [SHIFT_W-1:0] shift);
    logic signed [SUM_W-1:0] floor_value;
    logic                    round_up;
    unique case (shift)
      2'd0: begin
        floor_value = sum;
        round_up    = 1'b0;
      end
      2'd1: begin
        floor_value = sum >>> 1;
        round_up    = sum[0] & floor_value[0];
      end
      default: begin
        floor_value = sum >>> 2;
        round_up    = sum[1] & (sum[0] | floor_value[0]);
      end
    endcase
    return (SUM_W + 1)'(floor_value) + (SUM_W + 1)'(round_up);
  endfunction

  logic [BEAT_COMPS-1:0][IQ_W-1:0] result;
  logic [BEAT_COMPS-1:0]           saturated;

  for (genvar j = 0; j < BEAT_COMPS; j++) begin : g_round
    logic signed [SUM_W:0] rounded;

    assign rounded = round_even(sum_c[j], meta_c.shift);

    always_comb begin
      saturated[j] = 1'b1;
      if (rounded > OUT_MAX) begin
        result[j] = IQ_W'(OUT_MAX);
      end else if (rounded < OUT_MIN) begin
        result[j] = IQ_W'(OUT_MIN);
      end else begin
        result[j]    = IQ_W'(rounded);
        saturated[j] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  // The aligner holds a credit for every beat from issue to FIFO pop, so the
  // FIFO has room for every beat in the stages.
  out_beat_t                              fifo_in;
  out_beat_t                              fifo_head;
  logic                                   fifo_full;
  logic                                   fifo_empty;
  logic                                   fifo_pop;
  logic                                   out_free;
  logic      [$clog2(UL_OUT_SLOTS+1)-1:0] fifo_count;

  assign fifo_in = '{data: result, user: meta_c.user, last: meta_c.last};

  fhc_fifo #(
      .data_t(out_beat_t),
      .DEPTH (UL_OUT_SLOTS)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (valid_c),
      .push_data(fifo_in),
      .pop      (fifo_pop),
      .head     (fifo_head),
      .full     (fifo_full),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // ===========================================================================
  // Output register
  // ===========================================================================

  ru_ul_user_t out_user;
  logic        take;

  assign out_free = !m_axis_ul_tvalid || m_axis_ul_tready;
  assign fifo_pop = out_free && !fifo_empty;
  assign take     = m_axis_ul_tvalid && m_axis_ul_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_ul_tvalid <= 1'b0;
    end else if (out_free) begin
      m_axis_ul_tvalid <= !fifo_empty;
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_pop) begin
      m_axis_ul_tdata <= fifo_head.data;
      out_user        <= fifo_head.user;
      m_axis_ul_tlast <= fifo_head.last;
    end
  end

  assign m_axis_ul_tuser = out_user;
  assign credit_return   = fifo_pop;

  // ===========================================================================
  // Events and busy
  // ===========================================================================

  ru_ul_evt_t evt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q           <= '0;
      evt_q.section   <= take && m_axis_ul_tlast;
      evt_q.beat      <= take;
      evt_q.saturated <= valid_c && (saturated != '0);
    end
  end

  assign evt  = evt_q;
  assign busy = valid_a | valid_b | valid_c | !fifo_empty | m_axis_ul_tvalid;

  logic unused_inputs;
  assign unused_inputs = ^{add_a, fifo_full, fifo_count};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  a_add_built :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    issue_valid |-> (issue.add & ~SOURCE_MASK) == '0)
  else $error("beat adds a source that is not built");

  a_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    issue_valid |-> issue.shift <= SHIFT_W'(2))
  else $error("beat with a shift above 2");

  a_fill_adds_nothing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    issue_valid |-> issue.user.fill == (issue.add == '0))
  else $error("fill flag disagrees with the sources added");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) valid_c |-> !fifo_full)
  else $error("output FIFO overflow, credits lost");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_ul_tvalid && !m_axis_ul_tready |=>
      m_axis_ul_tvalid && $stable(
      m_axis_ul_tdata
  ) && $stable(
      m_axis_ul_tuser
  ) && $stable(
      m_axis_ul_tlast
  ))
  else $error("uplink output changed while held");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !$isunknown(
      {m_axis_ul_tvalid, credit_return, evt, busy}
  ))
  else $error("sum control output unknown");
`endif

endmodule
