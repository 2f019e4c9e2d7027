// =============================================================================
// fhc_ru_unpack.sv : downlink packet checks and record cuts
// =============================================================================

module fhc_ru_unpack
  import fhc_ru_pkg::*;
#(
    parameter fhc_ru_cfg_t CFG    = FHC_RU_CFG_DEFAULT,
    parameter type         item_t = ru_dl_item_t
) (
    input logic clk,
    input logic rst_n,

    // Packets
    input  logic                  s_axis_pkt_tvalid,
    output logic                  s_axis_pkt_tready,
    input  logic [PKT_DATA_W-1:0] s_axis_pkt_tdata,
    input  logic [ PKT_BYTES-1:0] s_axis_pkt_tkeep,
    input  logic                  s_axis_pkt_tlast,

    input logic dl_enable,

    // Items to the expander
    output logic  item_valid,
    output item_t item,
    input  logic  credit_return,

    output ru_dl_evt_t evt,
    output logic       busy
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned RING_BYTES = WINDOW_BYTES + PKT_BYTES;
  localparam int unsigned PTR_W      = $clog2(RING_BYTES) + 1;
  localparam int unsigned LEN_W      = $clog2(MAX_CUT_BYTES + 1);
  localparam int unsigned LIMIT_W    = PRB_W + 1;
  localparam int unsigned CREDIT_W   = $clog2(DL_PRB_SLOTS + 1);

  localparam logic [LIMIT_W-1:0]  PRB_LIMIT   = LIMIT_W'(CFG.prb_limit);
  localparam logic [CREDIT_W-1:0] CREDITS     = CREDIT_W'(DL_PRB_SLOTS);
  localparam logic [PTR_W-1:0]    HEADER_SIZE = PTR_W'(SECTION_HDR_BYTES);
  // verilog_format: on

  typedef enum logic [1:0] {
    MODE_HEADER,
    MODE_RECORD,
    MODE_TAIL,
    MODE_DISCARD
  } mode_e;

  typedef enum logic [1:0] {
    ADVANCE_NONE,
    ADVANCE_CUT,
    ADVANCE_DROP
  } advance_e;

  // Section header, most significant byte first on the wire
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [PRB_W-1:0]    start_prb;
    logic [PRB_W-1:0]    prb_count;
    logic [SEQ_W-1:0]    seq;
    logic [STEP_W-1:0]   step;
  } section_header_t;

  typedef logic [MAX_RECORD_BYTES-1:0][7:0] record_bytes_t;

  // ===========================================================================
  // Record header byte
  // ===========================================================================

  // A record is its header byte and 24 fields of W bits
  function automatic logic [LEN_W-1:0] size_of(input logic [PARAM_W:0] width);
    size_of = LEN_W'(1) + LEN_W'(3) * LEN_W'(width);
  endfunction

  // Record size, 0 for a method that is not defined
  function automatic logic [LEN_W-1:0] record_size(input logic [7:0] code);
    logic [METHOD_W-1:0] method;
    logic [ PARAM_W-1:0] param;
    method = code[7:4];
    param  = code[3:0];
    unique case (method)
      METHOD_PASS:    record_size = size_of(16);
      METHOD_BFP8:    record_size = size_of(8);
      METHOD_BFP9:    record_size = size_of(9);
      METHOD_BFP12:   record_size = size_of(12);
      METHOD_BFP14:   record_size = size_of(14);
      METHOD_MULAW8:  record_size = size_of(8);
      METHOD_MULAW10: record_size = size_of(10);
      METHOD_MOD:     record_size = size_of({1'b0, param});
      default:        record_size = '0;
    endcase
  endfunction

  function automatic logic record_defined(input logic [7:0] code, input logic step_zero);
    logic [METHOD_W-1:0] method;
    logic [ PARAM_W-1:0] param;
    method = code[7:4];
    param  = code[3:0];
    unique case (method)
      METHOD_PASS: record_defined = (param == '0);
      METHOD_BFP8, METHOD_BFP9, METHOD_BFP12, METHOD_BFP14:
      record_defined = (param <= PARAM_W'(BFP_MAX_EXPONENT));
      METHOD_MULAW8, METHOD_MULAW10: record_defined = 1'b1;
      METHOD_MOD: record_defined = (param != '0) && (param <= PARAM_W'(MOD_MAX_BITS)) && !step_zero;
      default: record_defined = 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Byte window
  // ===========================================================================

  logic [MAX_CUT_BYTES-1:0][7:0] head_bytes;
  logic [        PTR_W-1:0]      head_count;
  logic [        PTR_W-1:0]      next_count;
  logic                          next_closed;
  logic                          next_tkeep;
  logic [        PTR_W-1:0]      read_ptr;
  logic                          read_load;
  logic [        PTR_W-1:0]      read_ptr_next;
  logic [        PTR_W-1:0]      read_advance;
  logic                          end_pop;
  logic                          window_busy;

  fhc_ru_unpack_window #(
      .CFG(CFG)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_pkt_tvalid(s_axis_pkt_tvalid),
      .s_axis_pkt_tready(s_axis_pkt_tready),
      .s_axis_pkt_tdata (s_axis_pkt_tdata),
      .s_axis_pkt_tkeep (s_axis_pkt_tkeep),
      .s_axis_pkt_tlast (s_axis_pkt_tlast),
      .dl_enable        (dl_enable),
      .head_bytes       (head_bytes),
      .head_count       (head_count),
      .next_count       (next_count),
      .next_closed      (next_closed),
      .next_tkeep       (next_tkeep),
      .read_ptr         (read_ptr),
      .read_load        (read_load),
      .read_ptr_next    (read_ptr_next),
      .read_advance     (read_advance),
      .end_pop          (end_pop),
      .busy             (window_busy)
  );

  // ===========================================================================
  // Section state
  // ===========================================================================

  mode_e                mode_q;
  logic                 filling_q;
  logic                 settle_q;
  logic  [STREAM_W-1:0] section_stream_q;
  logic  [   SEQ_W-1:0] section_seq_q;
  logic  [  STEP_W-1:0] section_step_q;
  logic                 section_step_zero_q;
  logic  [   PRB_W-1:0] section_prb_q;
  logic  [   PRB_W-1:0] section_left_q;
  logic                 use_header;

  // In header mode the next item is the section's first, unless the section
  // before is still being filled.
  assign use_header = (mode_q == MODE_HEADER) & ~filling_q;

  // ===========================================================================
  // Head snapshot
  // ===========================================================================

  // The header and the record header byte are decoded from the bytes at the
  // head in one cycle and used by the decision in the next, which is skipped
  // after every cycle that moved the head. The byte count, packet end and
  // record bytes are those of the decision cycle, one cycle newer.
  section_header_t               head_header;
  logic            [LIMIT_W-1:0] head_range_end;
  logic            [  LEN_W-1:0] first_size;
  logic            [  LEN_W-1:0] next_size;
  logic                          first_defined;
  logic                          next_defined;
  logic            [  PTR_W-1:0] code_offset;

  assign head_header = {
    head_bytes[0], head_bytes[1], head_bytes[2], head_bytes[3], head_bytes[4], head_bytes[5]
  };
  assign head_range_end = LIMIT_W'(head_header.start_prb) + LIMIT_W'(head_header.prb_count);
  assign first_size = record_size(head_bytes[SECTION_HDR_BYTES]);
  assign first_defined = record_defined(head_bytes[SECTION_HDR_BYTES], head_header.step == '0);
  assign next_size = record_size(head_bytes[0]);
  assign next_defined = record_defined(head_bytes[0], section_step_zero_q);
  assign code_offset = use_header ? HEADER_SIZE : '0;

  section_header_t             peek_header_q;
  logic                        peek_header_ok_q;
  logic                        peek_has_header_q;
  logic                        peek_has_code_q;
  logic                        peek_defined_q;
  logic            [LEN_W-1:0] peek_size_q;
  logic            [PTR_W-1:0] peek_count_q;
  logic                        peek_closed_q;
  logic                        peek_tkeep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peek_header_ok_q  <= 1'b0;
      peek_has_header_q <= 1'b0;
      peek_has_code_q   <= 1'b0;
      peek_defined_q    <= 1'b0;
      peek_size_q       <= '0;
      peek_count_q      <= '0;
      peek_closed_q     <= 1'b0;
      peek_tkeep_q      <= 1'b0;
    end else begin
      peek_header_ok_q   <= (head_header.prb_count != '0) && (head_range_end <= PRB_LIMIT);
      peek_has_header_q  <= (head_count >= HEADER_SIZE);
      peek_has_code_q <= (head_count > code_offset);
      peek_count_q    <= next_count;
      peek_closed_q   <= next_closed;
      peek_tkeep_q    <= next_tkeep;
      if (use_header) begin
        peek_defined_q <= first_defined;
        peek_size_q    <= LEN_W'(SECTION_HDR_BYTES) + first_size;
      end else begin
        peek_defined_q <= next_defined;
        peek_size_q    <= next_size;
      end
    end
  end

  always_ff @(posedge clk) begin
    peek_header_q <= head_header;
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic       [CREDIT_W-1:0] credits_q;
  logic                      credit_ok;
  logic                      known;
  logic                      complete;
  logic                      header_short;
  logic                      empty;
  logic                      short_end;
  logic                      overrun;
  logic                      section_one;
  logic                      act;
  logic                      emit;
  logic                      emit_fill;
  logic                      take_header;
  logic                      close_pop;
  logic                      fill_rest;
  advance_e                  advance;
  mode_e                     mode_next;
  logic                      filling_next;
  ru_dl_evt_t                flag;

  assign credit_ok = (credits_q != '0);
  assign known = peek_has_code_q & peek_defined_q;
  assign complete = known & (peek_count_q >= PTR_W'(peek_size_q));
  assign header_short = (peek_count_q < HEADER_SIZE);
  assign empty = (peek_count_q == code_offset);
  assign short_end = peek_closed_q & (empty | (known & ~complete));
  assign overrun = (peek_count_q > PTR_W'(peek_size_q));
  assign section_one = use_header ? (peek_header_q.prb_count == PRB_W'(1)) : (section_left_q == PRB_W'(1));

  always_comb begin
    act          = 1'b0;
    emit         = 1'b0;
    emit_fill    = 1'b0;
    take_header  = 1'b0;
    close_pop    = 1'b0;
    fill_rest    = 1'b0;
    advance      = ADVANCE_NONE;
    mode_next    = mode_q;
    filling_next = filling_q;
    flag         = '0;

    if (!settle_q) begin
      // Zero fill of a broken section, one PRB a decision
      if (filling_q && credit_ok) begin
        act       = 1'b1;
        emit      = 1'b1;
        emit_fill = 1'b1;
        if (section_left_q == PRB_W'(1)) begin
          filling_next = 1'b0;
        end
      end

      unique case (mode_q)
        MODE_HEADER: begin
          if (filling_q) begin
            // the next header waits for the fill
          end else if (header_short) begin
            // A packet that ends inside its header is dropped
            if (peek_closed_q) begin
              act             = 1'b1;
              advance         = ADVANCE_DROP;
              close_pop       = 1'b1;
              flag.tkeep      = peek_tkeep_q;
              flag.bad_header = ~peek_tkeep_q;
            end
          end else if (!peek_has_header_q) begin
            // the header is in but not yet decoded
          end else if (!peek_header_ok_q) begin
            act             = 1'b1;
            advance         = ADVANCE_DROP;
            flag.bad_header = 1'b1;
          end else if (credit_ok) begin
            if (peek_has_code_q && !peek_defined_q) begin
              act             = 1'b1;
              take_header     = 1'b1;
              fill_rest       = 1'b1;
              flag.bad_record = 1'b1;
            end else if (complete) begin
              act         = 1'b1;
              take_header = 1'b1;
              advance     = ADVANCE_CUT;
            end else if (short_end) begin
              act               = 1'b1;
              take_header       = 1'b1;
              fill_rest         = 1'b1;
              flag.tkeep        = peek_tkeep_q;
              flag.short_packet = ~peek_tkeep_q;
            end
          end
        end

        MODE_RECORD: begin
          if (credit_ok) begin
            if (peek_has_code_q && !peek_defined_q) begin
              act             = 1'b1;
              fill_rest       = 1'b1;
              flag.bad_record = 1'b1;
            end else if (complete) begin
              act     = 1'b1;
              advance = ADVANCE_CUT;
            end else if (short_end) begin
              act               = 1'b1;
              fill_rest         = 1'b1;
              flag.tkeep        = peek_tkeep_q;
              flag.short_packet = ~peek_tkeep_q;
            end
          end
        end

        MODE_TAIL: begin
          if (peek_count_q != '0) begin
            act              = 1'b1;
            advance          = ADVANCE_DROP;
            flag.long_packet = 1'b1;
          end else if (peek_closed_q) begin
            act        = 1'b1;
            close_pop  = 1'b1;
            mode_next  = MODE_HEADER;
            flag.tkeep = peek_tkeep_q;
          end
        end

        MODE_DISCARD: begin
          if (peek_closed_q || peek_count_q != '0) begin
            act     = 1'b1;
            advance = ADVANCE_DROP;
          end
        end

        default: ;
      endcase

      // Item of a record, or the first fill of a section that breaks here
      if (advance == ADVANCE_CUT || fill_rest) begin
        emit      = 1'b1;
        emit_fill = fill_rest;
        mode_next = MODE_RECORD;
        if (fill_rest) begin
          advance      = ADVANCE_DROP;
          filling_next = ~section_one;
        end else if (section_one) begin
          // The section's last record: the packet must end right behind it
          if (overrun) begin
            advance          = ADVANCE_DROP;
            flag.long_packet = 1'b1;
          end else if (peek_closed_q) begin
            advance    = ADVANCE_DROP;
            close_pop  = 1'b1;
            mode_next  = MODE_HEADER;
            flag.tkeep = peek_tkeep_q;
          end else begin
            mode_next = MODE_TAIL;
          end
        end
      end

      // Bytes dropped through the packet end, or through the window when the
      // end is not in yet
      if (advance == ADVANCE_DROP && !close_pop) begin
        if (peek_closed_q) begin
          close_pop = 1'b1;
          mode_next = MODE_HEADER;
        end else begin
          mode_next = MODE_DISCARD;
        end
      end
    end
  end

  // ===========================================================================
  // Read pointer
  // ===========================================================================

  logic [PTR_W-1:0] cut_ptr;
  logic [PTR_W-1:0] drop_ptr;

  assign cut_ptr       = read_ptr + PTR_W'(peek_size_q);
  assign drop_ptr      = read_ptr + peek_count_q;
  assign read_load     = (advance != ADVANCE_NONE);
  assign read_ptr_next = (advance == ADVANCE_CUT) ? cut_ptr : drop_ptr;
  assign read_advance  = (advance == ADVANCE_CUT) ? PTR_W'(peek_size_q) : peek_count_q;
  assign end_pop       = close_pop;

  // ===========================================================================
  // Section registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q              <= MODE_HEADER;
      filling_q           <= 1'b0;
      settle_q            <= 1'b1;
      section_stream_q    <= '0;
      section_seq_q       <= '0;
      section_step_q      <= '0;
      section_step_zero_q <= 1'b1;
      section_prb_q       <= '0;
      section_left_q      <= '0;
    end else begin
      mode_q    <= mode_next;
      filling_q <= filling_next;
      settle_q  <= act;
      if (take_header) begin
        section_stream_q    <= peek_header_q.stream;
        section_seq_q       <= peek_header_q.seq;
        section_step_q      <= peek_header_q.step;
        section_step_zero_q <= (peek_header_q.step == '0);
        section_prb_q       <= peek_header_q.start_prb + 1'b1;
        section_left_q      <= peek_header_q.prb_count - 1'b1;
      end else if (emit) begin
        section_prb_q  <= section_prb_q + 1'b1;
        section_left_q <= section_left_q - 1'b1;
      end
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CREDITS;
    end else begin
      credits_q <= credits_q + CREDIT_W'(credit_return) - CREDIT_W'(emit);
    end
  end

  // ===========================================================================
  // Sequence numbers
  // ===========================================================================

  logic [STREAMS-1:0]            seq_seen_q;
  logic [STREAMS-1:0][SEQ_W-1:0] seq_expected_q;
  logic                          seq_gap;

  assign seq_gap = take_header && seq_seen_q[peek_header_q.stream]
                 && (seq_expected_q[peek_header_q.stream] != peek_header_q.seq);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_seen_q <= '0;
    end else if (take_header) begin
      seq_seen_q[peek_header_q.stream] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_header) begin
      seq_expected_q[peek_header_q.stream] <= peek_header_q.seq + 1'b1;
    end
  end

  // ===========================================================================
  // Cut and item stages
  // ===========================================================================

  logic                         cut_valid_q;
  logic                         cut_fill_q;
  logic                         cut_first_q;
  logic                         cut_last_q;
  logic          [STREAM_W-1:0] cut_stream_q;
  logic          [   SEQ_W-1:0] cut_seq_q;
  logic          [  STEP_W-1:0] cut_step_q;
  logic          [   PRB_W-1:0] cut_prb_q;
  record_bytes_t                cut_record_q;
  logic                         item_valid_q;
  item_t                        item_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid_q  <= 1'b0;
      cut_fill_q   <= 1'b0;
      item_valid_q <= 1'b0;
    end else begin
      cut_valid_q  <= emit;
      cut_fill_q   <= emit_fill;
      item_valid_q <= cut_valid_q;
    end
  end

  // Record bytes straight from the window, one cycle after the snapshot
  always_ff @(posedge clk) begin
    cut_record_q <= use_header ? head_bytes[SECTION_HDR_BYTES+:MAX_RECORD_BYTES]
                               : head_bytes[0+:MAX_RECORD_BYTES];
    cut_first_q <= use_header;
    cut_last_q <= section_one;
    if (use_header) begin
      cut_stream_q <= peek_header_q.stream;
      cut_seq_q    <= peek_header_q.seq;
      cut_step_q   <= peek_header_q.step;
      cut_prb_q    <= peek_header_q.start_prb;
    end else begin
      cut_stream_q <= section_stream_q;
      cut_seq_q    <= section_seq_q;
      cut_step_q   <= section_step_q;
      cut_prb_q    <= section_prb_q;
    end
  end

  // A zero-filled PRB carries no method and no payload
  always_ff @(posedge clk) begin
    if (cut_valid_q) begin
      item_q        <= '0;
      item_q.fill   <= cut_fill_q;
      item_q.step   <= cut_step_q;
      item_q.stream <= cut_stream_q;
      item_q.prb    <= cut_prb_q;
      item_q.seq    <= cut_seq_q;
      item_q.first  <= cut_first_q;
      item_q.last   <= cut_last_q;
      if (!cut_fill_q) begin
        item_q.method  <= cut_record_q[0][7:4];
        item_q.param   <= cut_record_q[0][3:0];
        item_q.payload <= cut_record_q[MAX_RECORD_BYTES-1:1];
      end
    end
  end

  assign item_valid = item_valid_q;
  assign item       = item_q;

  // ===========================================================================
  // Events and busy
  // ===========================================================================

  ru_dl_evt_t evt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q         <= flag;
      evt_q.seq_gap <= seq_gap;
      evt_q.prb     <= cut_valid_q;
      evt_q.fill    <= cut_valid_q & cut_fill_q;
      evt_q.method  <= (cut_valid_q && !cut_fill_q) ? cut_record_q[0][7:4] : '0;
    end
  end

  assign evt  = evt_q;
  assign busy = window_busy | (mode_q != MODE_HEADER) | filling_q | cut_valid_q | item_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Checks start after the first clock edge in reset, which sets every flop
  // that starts at random. The checks of the reset itself start one edge
  // later, since a simulator may read the flags after that edge's update.
  bit checks_on;
  bit reset_checks_on;

  initial begin
    checks_on       = 1'b0;
    reset_checks_on = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on       <= 1'b1;
      reset_checks_on <= checks_on;
    end
  end

  initial begin
    assert (CFG.prb_limit >= 1 && CFG.prb_limit < (1 << PRB_W))
    else $fatal(1, "PRB limit out of range");
  end

  a_item_in_reset :
  assert property (@(posedge clk) reset_checks_on && !rst_n |-> !item_valid)
  else $error("item valid in reset");

  a_emit_needs_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) emit |-> credit_ok)
  else $error("item cut without a credit");

  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) credits_q <= CREDITS)
  else $error("more credits than output PRB slots");

  a_item_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) item_valid |=> !item_valid)
  else $error("items in consecutive cycles");

  a_decide_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) act |-> !settle_q)
  else $error("decision on a stale head snapshot");

  a_record_open :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    mode_q == MODE_RECORD |-> section_left_q != '0 && !filling_q)
  else $error("record expected outside an open section");

  a_fill_open :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) filling_q |-> section_left_q != '0)
  else $error("zero fill with no PRB left");

  a_cut_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    read_load |-> PTR_W'(read_ptr_next - read_ptr) <= peek_count_q)
  else $error("cut beyond the bytes of the head packet");

  a_pop_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) end_pop |-> peek_closed_q)
  else $error("packet closed before its end arrived");

  a_item_prb :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    item_valid |-> LIMIT_W'(item.prb) < PRB_LIMIT)
  else $error("item PRB beyond the PRB limit");

  a_evt_with_item :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) evt.prb == item_valid)
  else $error("PRB event apart from its item");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !$isunknown(
      {item_valid, evt, busy, s_axis_pkt_tready}
  ))
  else $error("unpack control output unknown");

  a_item_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) item_valid |-> !$isunknown(
      {
        item.fill,
        item.method,
        item.param,
        item.stream,
        item.prb,
        item.seq,
        item.step,
        item.first,
        item.last
      }
  ))
  else $error("item sideband unknown");
`endif

endmodule
