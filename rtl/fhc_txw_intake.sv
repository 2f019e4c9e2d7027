// =============================================================================
// fhc_txw_intake.sv : request intake, checks and window times
// =============================================================================

module fhc_txw_intake
  import fhc_txw_pkg::*;
#(
    parameter fhc_txw_cfg_t CFG     = FHC_TXW_CFG_DEFAULT,
    parameter type          req_t   = txw_req_t,
    parameter type          entry_t = txw_entry_t
) (
    input logic clk,
    input logic rst_n,

    // Section requests
    input  logic                  s_axis_req_tvalid,
    output logic                  s_axis_req_tready,
    input  logic [REQ_DATA_W-1:0] s_axis_req_tdata,

    // Registers and time, of which only some fields are read here
    // verilator lint_off UNUSEDSIGNAL
    input txw_ctrl_t ctrl,
    input txw_time_t now_time,
    // verilator lint_on UNUSEDSIGNAL
    input logic      flush,

    // Class queues
    output logic   [MAX_CLASSES-1:0] push,
    output entry_t                   push_entry,
    input  logic   [MAX_CLASSES-1:0] queue_full,

    // Events and counts
    output logic             evt_invalid,
    output logic             evt_order,
    output logic             evt_unlocked,
    output txw_flush_count_t flushed,
    output logic             busy
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned EPOCH_W      = 2;
  localparam int unsigned DIFF_W       = TIME_W + 2;
  localparam int unsigned SLOT_INDEX_W = SUBFRAME_W + 1;
  localparam int unsigned TABLE_ROWS   = 1 << SYMBOL_W;

  localparam longint unsigned PERIOD = sfn_period(CFG);
  localparam longint unsigned HALF   = PERIOD / 2;

  localparam logic [TIME_W-1:0] FRAME_CYCLES = TIME_W'(frame_cycles(CFG));
  localparam logic [TIME_W-1:0] SLOT_CYCLES  = TIME_W'(slot_cycles(CFG));

  localparam logic signed [DIFF_W-1:0] PERIOD_DIFF = DIFF_W'(PERIOD);
  localparam logic signed [DIFF_W-1:0] HALF_DIFF   = DIFF_W'(HALF);
  localparam logic signed [DIFF_W-1:0] WRAP_LIMIT  = DIFF_W'(HALF) - DIFF_W'(PERIOD);

  localparam logic [SUBFRAME_W-1:0] LAST_SUBFRAME = SUBFRAME_W'(SUBFRAMES - 1);
  localparam logic [SLOT_W-1:0]     LAST_SLOT     = SLOT_W'(SLOTS - 1);
  localparam logic [SYMBOL_W-1:0]   LAST_SYMBOL   = SYMBOL_W'(SYMBOLS - 1);
  // verilog_format: on

  typedef logic [TABLE_ROWS-1:0][TIME_W-1:0] start_table_t;

  // Rows past the last symbol belong to invalid requests and read zero
  function automatic start_table_t start_table(input fhc_txw_cfg_t cfg);
    start_table_t rows;
    for (int symbol = 0; symbol < TABLE_ROWS; symbol++) begin
      rows[symbol] = (symbol < SYMBOLS) ? TIME_W'(symbol_start(cfg, symbol)) : '0;
    end
    return rows;
  endfunction

  localparam start_table_t SYMBOL_START = start_table(CFG);

  // Shift-and-add product with a constant, one term for each set bit
  function automatic logic [TIME_W-1:0] times_constant(input logic [TIME_W-1:0] value,
                                                       input logic [TIME_W-1:0] constant);
    logic [TIME_W-1:0] sum;
    sum = '0;
    for (int position = 0; position < TIME_W; position++) begin
      if (constant[position]) begin
        sum += value << position;
      end
    end
    return sum;
  endfunction

  // Modulo-P window time of a target less an advance below P/2
  function automatic logic [TIME_W-1:0] window_time(input logic [TIME_W-1:0] target,
                                                    input logic [TIME_W-1:0] advance);
    logic signed [DIFF_W-1:0] early;
    early = $signed(DIFF_W'(target)) - $signed(DIFF_W'(advance));
    return (early < 0) ? TIME_W'(early + PERIOD_DIFF) : TIME_W'(early);
  endfunction

  typedef struct packed {
    req_t               req;
    logic [EPOCH_W-1:0] epoch;
    logic               locked;
  } tagged_t;

  // ===========================================================================
  // Flush epoch
  // ===========================================================================

  // Each request carries the epoch of its transfer cycle, counting a flush in
  // that cycle. A request is classified within three cycles of the first
  // flush after its transfer, because nothing ahead of it can stall then, so
  // it trails the current epoch by at most two and a 2-bit epoch never wraps
  // onto it.
  logic [EPOCH_W-1:0] epoch_q;
  logic [EPOCH_W-1:0] transfer_epoch;

  assign transfer_epoch = epoch_q + EPOCH_W'(flush);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= transfer_epoch;
    end
  end

  // ===========================================================================
  // Input skid and tag
  // ===========================================================================

  tagged_t transfer;
  tagged_t skid_out;
  logic    skid_valid;
  logic    skid_take;

  always_comb begin
    transfer.req    = req_t'(s_axis_req_tdata);
    transfer.epoch  = transfer_epoch;
    transfer.locked = now_time.locked;
  end

  fhc_skid #(
      .data_t(tagged_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axis_req_tvalid),
      .in_ready (s_axis_req_tready),
      .in_data  (transfer),
      .out_valid(skid_valid),
      .out_ready(skid_take),
      .out_data (skid_out)
  );

  // ===========================================================================
  // Field checks and target time
  // ===========================================================================

  logic [SLOT_INDEX_W-1:0] slot_index;
  logic                    field_bad;
  logic [      TIME_W-1:0] frame_term;
  logic [      TIME_W-1:0] slot_term;
  logic [      TIME_W-1:0] target;

  assign slot_index = {skid_out.req.subframe, skid_out.req.slot[0]};

  // Frame and class are compared in 32 bits, since their limits may equal
  // the field range.
  assign field_bad = (32'(skid_out.req.frame) >= CFG.sfn_frames)
                   | (skid_out.req.subframe > LAST_SUBFRAME)
                   | (skid_out.req.slot > LAST_SLOT)
                   | (skid_out.req.symbol > LAST_SYMBOL)
                   | (32'(skid_out.req.class_id) >= CFG.num_classes);

  assign frame_term = times_constant(TIME_W'(skid_out.req.frame), FRAME_CYCLES);
  assign slot_term = times_constant(TIME_W'(slot_index), SLOT_CYCLES);
  assign target = frame_term + slot_term + SYMBOL_START[skid_out.req.symbol];

  logic                 check_valid_q;
  tagged_t              check_q;
  logic                 check_bad_q;
  logic    [TIME_W-1:0] check_target_q;
  logic                 check_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
    end else if (check_ready) begin
      check_valid_q <= skid_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (check_ready && skid_valid) begin
      check_q        <= skid_out;
      check_bad_q    <= field_bad;
      check_target_q <= target;
    end
  end

  assign skid_take = check_ready;

  // ===========================================================================
  // Classification and window times
  // ===========================================================================

  logic        [    CLASS_W-1:0]              check_class;
  logic                                       invalid;
  logic                                       ordered_before;
  logic                                       order_bad;
  logic                                       accept;
  logic                                       stale;
  logic                                       classify;
  logic        [MAX_CLASSES-1:0]              accepted_class;
  logic        [     TIME_W-1:0]              ref_time;
  logic                                       ref_match;
  logic signed [     DIFF_W-1:0]              order_diff;

  // Order reference of each class, with the epoch that set it
  logic        [MAX_CLASSES-1:0]              ref_valid_q;
  logic        [MAX_CLASSES-1:0][EPOCH_W-1:0] ref_epoch_q;
  logic        [MAX_CLASSES-1:0][ TIME_W-1:0] ref_time_q;

  assign check_class = check_q.req.class_id;
  assign invalid = check_bad_q | ~ctrl.class_enable[check_class];
  assign stale = (check_q.epoch != epoch_q);

  // The target is earlier than the reference when (ref - t) mod P is in
  // 1 to P/2 - 1, which splits into two ranges of the signed difference.
  assign ref_time = ref_time_q[check_class];
  assign ref_match = ref_valid_q[check_class] & (ref_epoch_q[check_class] == check_q.epoch);
  assign order_diff = $signed(DIFF_W'(ref_time)) - $signed(DIFF_W'(check_target_q));
  assign ordered_before = (order_diff > 0 && order_diff < HALF_DIFF) || order_diff < WRAP_LIMIT;
  assign order_bad = ref_match & ordered_before;

  assign accept = ~invalid & check_q.locked & ~order_bad;

  // A stale reference is cleared at the flush that would bring its epoch
  // round again, and a newer request never compares against it before that.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
      ref_epoch_q <= '0;
    end else begin
      for (int c = 0; c < MAX_CLASSES; c++) begin
        if (accepted_class[c]) begin
          ref_valid_q[c] <= 1'b1;
          ref_epoch_q[c] <= check_q.epoch;
        end else if (flush && ref_epoch_q[c] == transfer_epoch) begin
          ref_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      if (accepted_class[c]) begin
        ref_time_q[c] <= check_target_q;
      end
    end
  end

  // ===========================================================================
  // Push stage
  // ===========================================================================

  // One-hot class of the held request, fresh or stale
  logic   [MAX_CLASSES-1:0] fresh_q;
  logic   [MAX_CLASSES-1:0] stale_q;
  entry_t                   entry_q;
  logic                     hold;

  assign hold        = ~flush & |(fresh_q & queue_full);
  assign check_ready = ~check_valid_q | ~hold;
  assign classify    = check_valid_q & ~hold;

  always_comb begin
    accepted_class = '0;
    accepted_class[check_class] = classify & accept;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
      stale_q <= '0;
    end else if (!hold) begin
      fresh_q <= (stale || flush) ? '0 : accepted_class;
      stale_q <= (stale || flush) ? accepted_class : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (classify) begin
      entry_q.req        <= check_q.req;
      entry_q.open_time  <= window_time(check_target_q, ctrl.open_advance[check_class]);
      entry_q.close_time <= window_time(check_target_q, ctrl.close_advance[check_class]);
    end
  end

  assign push       = fresh_q & ~queue_full & {MAX_CLASSES{~flush}};
  assign push_entry = entry_q;

  // ===========================================================================
  // Events and flush counts
  // ===========================================================================

  logic                   invalid_q;
  logic                   order_q;
  logic                   unlocked_q;
  logic [MAX_CLASSES-1:0] flushed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid_q  <= 1'b0;
      order_q    <= 1'b0;
      unlocked_q <= 1'b0;
      flushed_q  <= '0;
    end else begin
      invalid_q  <= classify & invalid;
      unlocked_q <= classify & ~invalid & ~check_q.locked;
      order_q    <= classify & ~invalid & check_q.locked & order_bad;
      flushed_q  <= stale_q | (fresh_q & {MAX_CLASSES{flush}});
    end
  end

  assign evt_invalid  = invalid_q;
  assign evt_order    = order_q;
  assign evt_unlocked = unlocked_q;

  always_comb begin
    for (int c = 0; c < MAX_CLASSES; c++) begin
      flushed[c] = FLUSH_COUNT_W'(flushed_q[c]);
    end
  end

  assign busy = skid_valid | check_valid_q | (|fresh_q) | (|stale_q) | (|flushed_q)
              | invalid_q | order_q | unlocked_q;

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
    assert (CFG.num_classes >= 1 && CFG.num_classes <= MAX_CLASSES)
    else $fatal(1, "num_classes must be 1 to %0d", MAX_CLASSES);
    assert (PERIOD < 64'h1_0000_0000)
    else $fatal(1, "the SFN period must fit in %0d bits", TIME_W);
  end

  a_ready_low_in_reset :
  assert property (@(posedge clk) disable iff (!checks_on) !rst_n |-> !s_axis_req_tready)
  else $error("request TREADY high in reset");

  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(push))
  else $error("more than one queue pushed in a cycle");

  a_no_push_to_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (push & queue_full) == '0)
  else $error("push into a full queue");

  a_no_push_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) flush |-> push == '0)
  else $error("push in a flush cycle");

  a_one_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0({fresh_q, stale_q}))
  else $error("push stage holds more than one request");

  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) $onehot0(
      {evt_invalid, evt_order, evt_unlocked}
  ))
  else $error("more than one drop event in a cycle");

  a_epoch_distance :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    check_valid_q |-> EPOCH_W'(epoch_q - check_q.epoch) <= EPOCH_W'(2))
  else $error("request trails the flush epoch by more than two");

  a_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) hold |=> $stable(
      fresh_q
  ) && $stable(
      entry_q
  ))
  else $error("held request changed");
`endif

endmodule
