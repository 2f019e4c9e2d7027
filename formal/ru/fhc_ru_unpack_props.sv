// =============================================================================
// fhc_ru_unpack_props.sv : formal harness for the downlink unpack unit
// =============================================================================

module fhc_ru_unpack_props
  import fhc_ru_pkg::*;
#(
    parameter  int unsigned PRB_MAX      = 3,
    parameter  bit          FULL_BEATS   = 1'b0,
    parameter  bit          BROKEN_BEATS = 1'b0,
    localparam int unsigned OFFSET_W     = 9
) (
    input logic clk,

    // Packets and control
    input logic                  s_axis_pkt_tvalid,
    input logic [PKT_DATA_W-1:0] s_axis_pkt_tdata,
    input logic [ PKT_BYTES-1:0] s_axis_pkt_tkeep,
    input logic                  s_axis_pkt_tlast,
    input logic                  dl_enable,

    // Output credits
    input logic credit_return,

    // Choice of the watched packet and byte
    input logic                watch_pick,
    input logic [OFFSET_W-1:0] watch_offset
);

  // ===========================================================================
  // Sizes and wire format
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned SIZE_W    = 6;
  localparam int unsigned PENDING_W = 5;
  localparam int unsigned OWED_W    = 5;
  localparam int unsigned CREDIT_W  = $clog2(DL_PRB_SLOTS + 1);
  // verilog_format: on

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [PRB_W-1:0]    start_prb;
    logic [PRB_W-1:0]    prb_count;
    logic [SEQ_W-1:0]    seq;
    logic [STEP_W-1:0]   step;
  } header_t;

  // Record size 1 + 3W by the method table
  function automatic logic [SIZE_W-1:0] record_size(input logic [7:0] code);
    case (code[7:4])
      4'd0:    record_size = SIZE_W'(49);
      4'd1:    record_size = SIZE_W'(25);
      4'd2:    record_size = SIZE_W'(28);
      4'd3:    record_size = SIZE_W'(37);
      4'd4:    record_size = SIZE_W'(43);
      4'd5:    record_size = SIZE_W'(25);
      4'd6:    record_size = SIZE_W'(31);
      4'd7:    record_size = SIZE_W'(1) + SIZE_W'(3) * SIZE_W'(code[3:0]);
      default: record_size = '0;
    endcase
  endfunction

  function automatic logic record_valid(input logic [7:0] code, input logic step_zero);
    case (code[7:4])
      4'd0:                   record_valid = code[3:0] == '0;
      4'd1, 4'd2, 4'd3, 4'd4: record_valid = code[3:0] <= 4'd9;
      4'd5, 4'd6:             record_valid = 1'b1;
      4'd7:                   record_valid = code[3:0] >= 4'd1 && code[3:0] <= 4'd5 && !step_zero;
      default:                record_valid = 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Unpack unit
  // ===========================================================================

  logic        s_axis_pkt_tready;
  logic        item_valid;
  ru_dl_item_t item;
  ru_dl_evt_t  evt;
  logic        busy;

  fhc_ru_unpack #(
      .CFG   (FHC_RU_CFG_SMALL),
      .item_t(ru_dl_item_t)
  ) u_unpack (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_pkt_tvalid(s_axis_pkt_tvalid),
      .s_axis_pkt_tready(s_axis_pkt_tready),
      .s_axis_pkt_tdata (s_axis_pkt_tdata),
      .s_axis_pkt_tkeep (s_axis_pkt_tkeep),
      .s_axis_pkt_tlast (s_axis_pkt_tlast),
      .dl_enable        (dl_enable),
      .item_valid       (item_valid),
      .item             (item),
      .credit_return    (credit_return),
      .evt              (evt),
      .busy             (busy)
  );

  // ===========================================================================
  // Packets
  // ===========================================================================

  // A packet starts at byte 0 of a beat, so its section header is bytes 0 to
  // 5 of its first beat. A beat with TKEEP not contiguous ends its packet
  // without its bytes, and the beats behind it up to TLAST carry none.
  logic                take;
  logic                open_q;
  logic                broken;
  logic                cut_q;
  logic                beat_bytes;
  logic [OFFSET_W-1:0] offset_q;
  logic [OFFSET_W-1:0] beat_base;
  logic [OFFSET_W-1:0] offset_next;
  header_t             first_hdr;
  logic [   PRB_W:0]   first_end;
  logic                packet_start;

  assign take         = s_axis_pkt_tvalid && s_axis_pkt_tready;
  assign packet_start = take && !open_q;
  assign broken       = |(s_axis_pkt_tkeep[PKT_BYTES-1:1] & ~s_axis_pkt_tkeep[PKT_BYTES-2:0]);
  assign beat_bytes   = !broken && !(open_q && cut_q);
  assign beat_base    = open_q ? offset_q : '0;
  assign offset_next  = beat_base + (beat_bytes ? OFFSET_W'($countones(s_axis_pkt_tkeep)) : '0);
  assign first_hdr    = header_t'({s_axis_pkt_tdata[7:0], s_axis_pkt_tdata[15:8],
                                   s_axis_pkt_tdata[23:16], s_axis_pkt_tdata[31:24],
                                   s_axis_pkt_tdata[39:32], s_axis_pkt_tdata[47:40]});
  assign first_end    = (PRB_W + 1)'(first_hdr.start_prb) + (PRB_W + 1)'(first_hdr.prb_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      cut_q  <= 1'b0;
    end else if (take) begin
      open_q   <= !s_axis_pkt_tlast;
      offset_q <= offset_next;
      cut_q    <= !s_axis_pkt_tlast && (broken || (open_q && cut_q));
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // Packets have a valid section header of at most PRB_MAX PRBs in a
  // first beat whose TKEEP is contiguous. Later beats have a contiguous
  // TKEEP unless BROKEN_BEATS is set, and with FULL_BEATS set every beat
  // but a packet's last is full or broken. Records are free, so any record
  // may be undefined and any packet short or long. Credits come back only
  // for items sent.
  logic [OWED_W-1:0] owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(item_valid) - OWED_W'(credit_return);
    end
  end

  always_comb begin
    if (s_axis_pkt_tvalid) begin
      assume (BROKEN_BEATS || !broken);
      assume (!FULL_BEATS || s_axis_pkt_tlast || s_axis_pkt_tkeep == '1 || !beat_bytes);
    end
    if (s_axis_pkt_tvalid && !open_q) begin
      assume (!broken && s_axis_pkt_tkeep[SECTION_HDR_BYTES-1]);
      assume (first_hdr.prb_count != '0 && 32'(first_hdr.prb_count) <= PRB_MAX
              && 32'(first_end) <= FHC_RU_CFG_SMALL.prb_limit);
    end
    assume (!credit_return || owed_q != '0);
  end

  // ===========================================================================
  // Watched packet and byte
  // ===========================================================================

  // The watched packet may be any packet, and its byte any offset in it. Its
  // distance counts the sections that start at the output ahead of it.
  logic                 section_start;
  logic [PENDING_W-1:0] pending_q;

  assign section_start = item_valid && item.first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PENDING_W'(packet_start) - PENDING_W'(section_start);
    end
  end

  logic                 watch_start;
  logic                 watch_in_q;
  logic                 watch_armed_q;
  logic                 watch_done_q;
  logic [OFFSET_W-1:0]  watch_offset_q;
  logic [OFFSET_W-1:0]  watch_len_q;
  logic                 watch_closed_q;
  logic                 watch_broken_q;
  logic                 watch_has_q;
  logic [         7:0]  watch_value_q;
  header_t              watch_hdr_q;
  logic [PENDING_W-1:0] watch_ahead_q;
  logic                 watch_behind_q;
  logic                 watch_open_q;
  logic                 watch_filling_q;
  logic [   PRB_W-1:0]  watch_index_q;
  logic [OFFSET_W-1:0]  watch_at_q;
  logic                 watch_hit_q;
  logic [OFFSET_W-1:0]  watch_target;
  logic                 watch_beat;
  logic [OFFSET_W-1:0]  watch_lane;
  logic                 watch_here;
  logic [         7:0]  watch_byte;

  assign watch_start  = rst_n && packet_start && watch_pick && !watch_armed_q && !watch_done_q;
  assign watch_target = watch_start ? watch_offset : watch_offset_q;
  assign watch_beat   = take && (watch_start || watch_in_q);
  assign watch_lane   = watch_target - beat_base;
  assign watch_here   = watch_beat && watch_target >= beat_base && watch_target < offset_next;

  always_comb begin
    watch_byte = '0;
    for (int b = 0; b < PKT_BYTES; b++) begin
      if (32'(watch_lane) == b) begin
        watch_byte = s_axis_pkt_tdata[8*b+:8];
      end
    end
  end

  // Output side of the watched section
  logic                watch_item;
  logic [PRB_W-1:0]    index_now;
  logic [OFFSET_W-1:0] item_at;
  logic [OFFSET_W-1:0] item_end;
  logic [OFFSET_W-1:0] item_rel;
  logic                item_covers;
  logic [   SIZE_W-1:0] item_size;
  logic [         7:0] item_code;
  logic [         7:0] item_byte;
  logic                fill_at_watch;
  logic                fill_cause;

  assign watch_item    = watch_armed_q && item_valid
                         && (watch_open_q || (item.first && watch_ahead_q == '0));
  assign index_now     = item.first ? '0 : watch_index_q;
  assign item_code     = {item.method, item.param};
  assign item_size     = record_size(item_code);
  assign item_at       = item.first ? OFFSET_W'(SECTION_HDR_BYTES) : watch_at_q;
  assign item_end      = item_at + OFFSET_W'(item_size);
  assign item_rel      = watch_offset_q - item_at;
  assign item_covers   = !item.fill && watch_offset_q >= item_at && watch_offset_q < item_end;

  // The first zero-filled PRB of a section stands where the next record
  // would start. A record there must be undefined or cut off by the end of
  // the packet.
  assign fill_at_watch = item.fill && !watch_filling_q && watch_offset_q == item_at;
  assign fill_cause    = (watch_has_q && !record_valid(watch_value_q, watch_hdr_q.step == '0))
                         || (watch_closed_q
                             && watch_len_q < item_at + (watch_has_q ? OFFSET_W'(record_size(watch_value_q))
                                                                    : OFFSET_W'(1)));

  always_comb begin
    item_byte = item_code;
    for (int b = 0; b < MAX_PAYLOAD_BYTES; b++) begin
      if (32'(item_rel) == b + 1) begin
        item_byte = item.payload[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_in_q    <= 1'b0;
      watch_armed_q <= 1'b0;
      watch_done_q  <= 1'b0;
      watch_open_q  <= 1'b0;
    end else begin
      if (watch_start) begin
        watch_armed_q <= 1'b1;
      end else if (watch_item && item.last) begin
        watch_armed_q <= 1'b0;
        watch_done_q  <= 1'b1;
      end
      if (watch_beat) begin
        watch_in_q <= !s_axis_pkt_tlast;
      end
      if (watch_item) begin
        watch_open_q <= !item.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      watch_offset_q  <= watch_offset;
      watch_hdr_q     <= first_hdr;
      watch_has_q     <= 1'b0;
      watch_hit_q     <= 1'b0;
      watch_closed_q  <= 1'b0;
      watch_broken_q  <= 1'b0;
      watch_filling_q <= 1'b0;
      watch_ahead_q   <= pending_q - PENDING_W'(section_start);
      watch_behind_q  <= pending_q != PENDING_W'(section_start);
    end else if (watch_armed_q && section_start && watch_ahead_q != '0) begin
      watch_ahead_q <= watch_ahead_q - 1'b1;
    end
    if (watch_beat && !(open_q && cut_q)) begin
      watch_len_q    <= offset_next;
      watch_closed_q <= s_axis_pkt_tlast || broken;
      watch_broken_q <= broken;
    end
    if (watch_here) begin
      watch_has_q   <= 1'b1;
      watch_value_q <= watch_byte;
    end
    if (watch_item) begin
      watch_index_q   <= index_now + 1'b1;
      watch_at_q      <= item_end;
      watch_filling_q <= item.fill;
      if (item_covers) begin
        watch_hit_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions: bytes
  // ===========================================================================

  a_byte_value :
  assert property (@(posedge clk)
    !rst_n || !watch_item || !item_covers || (watch_has_q && item_byte == watch_value_q));

  a_byte_once :
  assert property (@(posedge clk) !rst_n || !watch_item || !item_covers || !watch_hit_q);

  a_record_valid :
  assert property (@(posedge clk)
    !rst_n || !watch_item || item.fill || record_valid(item_code, watch_hdr_q.step == '0));

  a_fill_cause :
  assert property (@(posedge clk) !rst_n || !watch_item || !fill_at_watch || fill_cause);

  a_fill_rest :
  assert property (@(posedge clk) !rst_n || !watch_item || item.first || !watch_filling_q || item.fill);

  a_sideband :
  assert property (@(posedge clk)
    !rst_n || !watch_item || (item.stream == watch_hdr_q.stream && item.seq == watch_hdr_q.seq
                              && item.step == watch_hdr_q.step
                              && item.prb == watch_hdr_q.start_prb + index_now));

  a_section_ends :
  assert property (@(posedge clk)
    !rst_n || !watch_item || item.last == (index_now + 1'b1 == watch_hdr_q.prb_count));

  a_section_first :
  assert property (@(posedge clk) !rst_n || !watch_item || item.first == !watch_open_q);

  a_pending :
  assert property (@(posedge clk) !rst_n || !section_start || pending_q != '0);

  // ===========================================================================
  // Assertions: window and cutter state
  // ===========================================================================

  // Induction aids, each also a concurrent assertion of the RU top-level
  // tests
  localparam int unsigned RING_BYTES = WINDOW_BYTES + PKT_BYTES;
  localparam int unsigned PTR_W      = $clog2(RING_BYTES) + 1;

  logic [PTR_W-1:0] used;
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] end_count;
  logic             ends_empty;
  logic [      1:0] mode;
  logic             filling;
  logic [PRB_W-1:0] section_left;

  assign used         = u_unpack.u_window.used_q;
  assign write_ptr    = u_unpack.u_window.write_ptr_q;
  assign read_ptr     = u_unpack.u_window.read_ptr_q;
  assign end_count    = u_unpack.u_window.end_count;
  assign ends_empty   = u_unpack.u_window.ends_empty;
  assign mode         = u_unpack.mode_q;
  assign filling      = u_unpack.filling_q;
  assign section_left = u_unpack.section_left_q;

  a_window_count :
  assert property (@(posedge clk) !rst_n || used == PTR_W'(write_ptr - read_ptr));

  a_window_bound :
  assert property (@(posedge clk) !rst_n || 32'(used) <= RING_BYTES);

  a_window_end :
  assert property (@(posedge clk) !rst_n || ends_empty || end_count <= used);

  // Queued packet ends lie in the window, oldest first
  localparam int unsigned ENDS = 4;

  logic [           2:0]            ends_count;
  logic [           1:0]            ends_write;
  logic [           1:0]            ends_read;
  logic [      ENDS-1:0][PTR_W-1:0] end_offset;
  logic                             ends_inside;
  logic                             ends_ordered;

  assign ends_count = u_unpack.u_window.u_ends.count_q;
  assign ends_write = u_unpack.u_window.u_ends.write_ptr_q;
  assign ends_read  = u_unpack.u_window.u_ends.read_ptr_q;

  always_comb begin
    ends_inside  = 1'b1;
    ends_ordered = 1'b1;
    for (int k = 0; k < ENDS; k++) begin
      end_offset[k] = u_unpack.u_window.u_ends.slots_q[2'(ends_read + k)][PTR_W:1] - read_ptr;
    end
    for (int k = 0; k < ENDS; k++) begin
      if (k < 32'(ends_count) && end_offset[k] > used) begin
        ends_inside = 1'b0;
      end
      if (k + 1 < 32'(ends_count) && end_offset[k] > end_offset[k+1]) begin
        ends_ordered = 1'b0;
      end
    end
  end

  a_ends_count :
  assert property (@(posedge clk) !rst_n || 32'(ends_count) <= ENDS);

  a_ends_pointers :
  assert property (@(posedge clk) !rst_n || 2'(ends_write - ends_read) == 2'(ends_count));

  a_ends_inside :
  assert property (@(posedge clk) !rst_n || ends_inside);

  a_ends_ordered :
  assert property (@(posedge clk) !rst_n || ends_ordered);

  // Beats in the input buffer carry the byte count and break flag of their
  // TKEEP
  localparam int unsigned BEAT_COUNT_W = $clog2(PKT_BYTES + 1);

  function automatic logic beat_sound(input logic [PKT_BYTES+BEAT_COUNT_W+1:0] beat);
    logic [PKT_BYTES-1:0] keep;
    keep       = beat[PKT_BYTES+BEAT_COUNT_W+1:BEAT_COUNT_W+2];
    beat_sound = beat[BEAT_COUNT_W+1:2] == BEAT_COUNT_W'($countones(keep))
                 && beat[1] == |(keep[PKT_BYTES-1:1] & ~keep[PKT_BYTES-2:0]);
  endfunction

  logic skid_main;
  logic skid_spare;

  assign skid_main  = u_unpack.u_window.u_skid.main_valid_q;
  assign skid_spare = u_unpack.u_window.u_skid.spare_valid_q;

  a_skid_state :
  assert property (@(posedge clk) !rst_n || !skid_spare || (skid_main && !u_unpack.u_window.u_skid.ready_q));

  a_skid_beats :
  assert property (@(posedge clk)
    !rst_n || ((!skid_main || beat_sound(u_unpack.u_window.u_skid.main_data_q[PKT_BYTES+BEAT_COUNT_W+1:0]))
               && (!skid_spare || beat_sound(u_unpack.u_window.u_skid.spare_data_q[PKT_BYTES+BEAT_COUNT_W+1:0]))));

  // A decision reads the head as it stands, since every move of the head is
  // followed by a cycle without one
  a_peek_count :
  assert property (@(posedge clk) !rst_n || u_unpack.settle_q || u_unpack.peek_count_q == u_unpack.head_count);

  a_peek_closed :
  assert property (@(posedge clk) !rst_n || u_unpack.settle_q || u_unpack.peek_closed_q == !ends_empty);

  a_cutter_record :
  assert property (@(posedge clk) !rst_n || mode != 2'd1 || (section_left != '0 && !filling));

  a_cutter_fill :
  assert property (@(posedge clk) !rst_n || !filling || section_left != '0);

  // Sections owed to the output: packets in the input buffer, in the window
  // and in the cut and item stages, less the one whose header the cutter
  // has taken
  logic       win_open_q;
  logic       skid_main_last;
  logic       skid_spare_last;
  logic       input_open;
  logic       header_taken;
  logic [2:0] skid_starts;
  logic [1:0] first_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_open_q <= 1'b0;
    end else if (u_unpack.u_window.beat_pop && !u_unpack.u_window.drop_q) begin
      win_open_q <= !(u_unpack.u_window.beat[0] || u_unpack.u_window.beat[1]);
    end
  end

  assign skid_main_last  = u_unpack.u_window.u_skid.main_data_q[0];
  assign skid_spare_last = u_unpack.u_window.u_skid.spare_data_q[0];
  assign input_open      = skid_spare ? !skid_spare_last
                         : skid_main  ? !skid_main_last : (win_open_q || u_unpack.u_window.drop_q);
  assign header_taken    = mode != 2'd0;
  assign skid_starts     = 3'(skid_main && !win_open_q && !u_unpack.u_window.drop_q)
                         + 3'(skid_spare && skid_main_last);
  assign first_out       = 2'(u_unpack.cut_valid_q && u_unpack.cut_first_q)
                         + 2'(u_unpack.item_valid_q && u_unpack.item_q.first);

  a_window_open :
  assert property (@(posedge clk) !rst_n || !(win_open_q && u_unpack.u_window.drop_q));

  a_input_open :
  assert property (@(posedge clk) !rst_n || open_q == input_open);

  a_section_held :
  assert property (@(posedge clk) !rst_n || !header_taken || ends_count != '0 || win_open_q);

  a_cutter_tail :
  assert property (@(posedge clk) !rst_n || mode != 2'd2 || !filling);

  // Every packet in the window whose header the cutter has not taken holds
  // a valid header and at least its six bytes
  logic [RING_BYTES-1:0][7:0] ring;
  logic [     ENDS:0]         start_here;
  logic [     ENDS:0][PTR_W-1:0] start_offset;
  logic [     ENDS:0][PTR_W-1:0] stop_offset;
  logic                       starts_sound;
  logic                       window_tail;

  assign ring = u_unpack.u_window.ring_q;

  function automatic logic header_at(input logic [RING_BYTES-1:0][7:0] bytes,
                                     input logic [PTR_W-1:0] at);
    header_t             header;
    logic    [PRB_W:0]   range_end;
    logic    [8*SECTION_HDR_BYTES-1:0] raw;
    for (int i = 0; i < SECTION_HDR_BYTES; i++) begin
      raw[8*(SECTION_HDR_BYTES-1-i)+:8] = bytes[(PTR_W-1)'(at + PTR_W'(i))];
    end
    header    = header_t'(raw);
    range_end = (PRB_W + 1)'(header.start_prb) + (PRB_W + 1)'(header.prb_count);
    header_at = header.prb_count != '0 && 32'(range_end) <= FHC_RU_CFG_SMALL.prb_limit;
  endfunction

  always_comb begin
    // slot 0 is the head packet, slot k + 1 the packet behind end k
    start_here[0]   = mode == 2'd0 && (ends_count != '0 || win_open_q);
    start_offset[0] = '0;
    stop_offset[0]  = ends_count != '0 ? end_offset[0] : used;
    for (int k = 0; k < ENDS; k++) begin
      start_here[k+1]   = k < 32'(ends_count) && (k + 1 < 32'(ends_count) || win_open_q);
      start_offset[k+1] = end_offset[k];
      stop_offset[k+1]  = (k + 1 < ENDS && k + 1 < 32'(ends_count)) ? end_offset[(k+1)%ENDS] : used;
    end
    starts_sound = 1'b1;
    for (int k = 0; k <= ENDS; k++) begin
      if (start_here[k] && (stop_offset[k] - start_offset[k] < PTR_W'(SECTION_HDR_BYTES)
                            || !header_at(ring, read_ptr + start_offset[k]))) begin
        starts_sound = 1'b0;
      end
    end
    window_tail = win_open_q || (ends_count == '0 ? used == '0 : end_offset[2'(ends_count - 1'b1)] == used);
  end

  // A packet's first beat in the input buffer is whole up to its header,
  // which is valid
  function automatic logic first_beat_sound(input logic [PKT_DATA_W+PKT_BYTES+BEAT_COUNT_W+1:0] beat);
    logic [PKT_BYTES-1:0]              keep;
    logic [RING_BYTES-1:0][7:0]        bytes;
    keep  = beat[PKT_BYTES+BEAT_COUNT_W+1:BEAT_COUNT_W+2];
    bytes = '0;
    for (int i = 0; i < SECTION_HDR_BYTES; i++) begin
      bytes[i] = beat[PKT_BYTES+BEAT_COUNT_W+2+8*i+:8];
    end
    first_beat_sound = keep[SECTION_HDR_BYTES-1] && !beat[1] && header_at(bytes, '0);
  endfunction

  a_skid_starts :
  assert property (@(posedge clk)
    !rst_n || ((!(skid_main && !win_open_q && !u_unpack.u_window.drop_q)
                || first_beat_sound(u_unpack.u_window.u_skid.main_data_q))
               && (!(skid_spare && skid_main_last) || first_beat_sound(u_unpack.u_window.u_skid.spare_data_q))));

  a_starts_sound :
  assert property (@(posedge clk) !rst_n || starts_sound);

  a_window_tail :
  assert property (@(posedge clk) !rst_n || window_tail);

  a_peek_header :
  assert property (@(posedge clk)
    !rst_n || u_unpack.settle_q || mode != 2'd0 || !u_unpack.peek_has_header_q || u_unpack.peek_header_ok_q);

  a_pending_count :
  assert property (@(posedge clk)
    !rst_n || pending_q == PENDING_W'(skid_starts) + PENDING_W'(ends_count) + PENDING_W'(win_open_q)
                           + PENDING_W'(first_out) - PENDING_W'(header_taken));

  // ===========================================================================
  // Assertions: credits
  // ===========================================================================

  logic [CREDIT_W-1:0] credits;
  logic                emit;
  logic [         1:0] in_flight;

  assign credits   = u_unpack.credits_q;
  assign emit      = u_unpack.emit;
  assign in_flight = 2'(u_unpack.cut_valid_q) + 2'(u_unpack.item_valid_q);

  a_emit_credit :
  assert property (@(posedge clk) !rst_n || !emit || credits != '0);

  a_credit_range :
  assert property (@(posedge clk) !rst_n || 32'(credits) <= DL_PRB_SLOTS);

  a_items_owed :
  assert property (@(posedge clk) !rst_n || 32'(owed_q) + 32'(item_valid) <= DL_PRB_SLOTS);

  a_credit_count :
  assert property (@(posedge clk)
    !rst_n || 32'(credits) + 32'(owed_q) + 32'(in_flight) == DL_PRB_SLOTS);

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_byte_record_code :
  cover property (@(posedge clk) rst_n && watch_item && item_covers && item_rel == '0 && !item.first);

  c_byte_payload_end :
  cover property (@(posedge clk) rst_n && watch_item && item_covers && item_rel == item_size - 1'b1
                  && item.last && !item.first);

  c_byte_behind :
  cover property (@(posedge clk) rst_n && watch_item && item_covers && watch_behind_q
                  && watch_offset_q > OFFSET_W'(PKT_BYTES));

  c_fill_undefined :
  cover property (@(posedge clk) rst_n && watch_item && fill_at_watch && watch_has_q
                  && !record_valid(watch_value_q, watch_hdr_q.step == '0));

  c_fill_short :
  cover property (@(posedge clk) rst_n && watch_item && fill_at_watch && watch_has_q && watch_closed_q
                  && record_valid(watch_value_q, watch_hdr_q.step == '0));

  c_fill_broken :
  cover property (@(posedge clk) rst_n && watch_item && fill_at_watch && watch_broken_q);

  c_section_end :
  cover property (@(posedge clk) rst_n && watch_item && item.last && !item.fill
                  && 32'(watch_hdr_q.prb_count) == PRB_MAX);

  c_credits_out :
  cover property (@(posedge clk) rst_n && credits == '0 && !emit && u_unpack.peek_has_code_q);

endmodule
