// =============================================================================
// fhc_ru_sva.sv : unpack cut and aligner pop checker
// =============================================================================

module fhc_ru_sva
  import fhc_ru_pkg::*;
#(
    parameter fhc_ru_cfg_t CFG         = FHC_RU_CFG_DEFAULT,
    parameter int unsigned SOURCES     = CFG.sources,
    parameter int unsigned DL_CREDIT_W = $clog2(DL_PRB_SLOTS + 1),
    parameter int unsigned UL_CREDIT_W = $clog2(UL_OUT_SLOTS + 1),
    parameter int unsigned BOUND       = 0
) (
    input logic clk,
    input logic rst_n,

    // Packets
    input logic                  s_axis_pkt_tvalid,
    input logic                  s_axis_pkt_tready,
    input logic [PKT_DATA_W-1:0] s_axis_pkt_tdata,
    input logic [ PKT_BYTES-1:0] s_axis_pkt_tkeep,
    input logic                  s_axis_pkt_tlast,

    // Cuts and downlink credits
    input logic                         item_valid,
    input ru_dl_item_t                  item,
    input logic                         dl_credit,
    input logic                         dl_emit,
    input logic        [DL_CREDIT_W-1:0] dl_credits,
    input logic                         dl_cut_valid,

    // Descriptors and window
    input logic                 s_axis_uldesc_tvalid,
    input logic                 s_axis_uldesc_tready,
    input logic [UL_DESC_W-1:0] s_axis_uldesc_tdata,
    input logic [ WINDOW_W-1:0] window,

    // Source ports and heads
    input logic [SOURCES-1:0]                   s_axis_src_tvalid,
    input logic [SOURCES-1:0]                   s_axis_src_tready,
    input logic [SOURCES-1:0]                   head_valid,
    input logic [SOURCES-1:0]                   head_mark,
    input logic [SOURCES-1:0][SECTION_ID_W-1:0] head_id,
    input logic [SOURCES-1:0]                   head_last,
    input logic [SOURCES-1:0]                   pop,

    // Aligner
    input logic                                  issue_valid,
    // verilator lint_off UNUSEDSIGNAL
    input ru_ul_issue_t                          issue,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                  ul_credit,
    input logic        [         UL_CREDIT_W-1:0] ul_credits,
    input logic                                  section_on,
    input logic        [         MAX_SOURCES-1:0] section_mask,
    input logic        [SOURCES-1:0][        2:0] state,
    input logic        [             SOURCES-1:0] persist,
    input logic        [             SOURCES-1:0] discarding,
    input logic        [         MAX_SOURCES-1:0] unmarked_evt,

    // Uplink samples
    input logic                 m_axis_ul_tvalid,
    input logic                 m_axis_ul_tready,
    input logic [UL_USER_W-1:0] m_axis_ul_tuser,
    input logic                 m_axis_ul_tlast
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned FIFO_DEPTH = CFG.src_fifo_depth;
  localparam int unsigned ADDR_W     = $clog2(FIFO_DEPTH);
  localparam int unsigned SECOND_GAP = 4 * CFG.prb_limit + 2;

  localparam logic [MAX_SOURCES-1:0] SOURCE_MASK = MAX_SOURCES'((1 << SOURCES) - 1);

  // Source standing as the aligner encodes it
  localparam logic [2:0] ST_WAIT   = 3'd1;
  localparam logic [2:0] ST_IN     = 3'd2;
  localparam logic [2:0] ST_ABSENT = 3'd3;
  localparam logic [2:0] ST_ENDED  = 3'd4;

  localparam int unsigned PARSE_HEADER  = 0;
  localparam int unsigned PARSE_RECORDS = 1;
  localparam int unsigned PARSE_SKIP    = 2;
  // verilog_format: on

  // Checks start at the first reset, because a simulator may clock the
  // random start state before it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  // ===========================================================================
  // Record header byte
  // ===========================================================================

  function automatic int unsigned record_size(input logic [7:0] code);
    case (code[7:4])
      4'd0:    return 49;
      4'd1:    return 25;
      4'd2:    return 28;
      4'd3:    return 37;
      4'd4:    return 43;
      4'd5:    return 25;
      4'd6:    return 31;
      4'd7:    return 1 + 3 * int'(code[3:0]);
      default: return 0;
    endcase
  endfunction

  function automatic logic record_valid(input logic [7:0] code, input logic step_zero);
    case (code[7:4])
      4'd0:                   return code[3:0] == 4'd0;
      4'd1, 4'd2, 4'd3, 4'd4: return code[3:0] <= 4'd9;
      4'd5, 4'd6:             return 1'b1;
      4'd7:                   return code[3:0] >= 4'd1 && code[3:0] <= 4'd5 && !step_zero;
      default:                return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Expected cuts
  // ===========================================================================

  // Every packet is walked byte by byte as it is accepted. A valid record
  // adds its cut, and a section that breaks adds its zero-filled PRBs, so
  // the queue holds the cuts in the order that they must leave.
  typedef struct packed {
    ru_dl_item_t item;
    logic [5:0]  size;
  } cut_t;

  cut_t                    expect_q           [$];
  logic                    open_q;
  int unsigned             parse_q;
  logic        [      7:0] hdr_q              [SECTION_HDR_BYTES];
  int unsigned             hdr_count_q;
  logic        [      7:0] record_q           [MAX_RECORD_BYTES];
  int unsigned             record_count_q;
  int unsigned             record_size_q;
  int unsigned             index_q;
  logic        [STREAM_W-1:0] sec_stream_q;
  logic        [   PRB_W-1:0] sec_start_q;
  logic        [   PRB_W-1:0] sec_count_q;
  logic        [   SEQ_W-1:0] sec_seq_q;
  logic        [  STEP_W-1:0] sec_step_q;

  function automatic cut_t section_cut(input logic fill);
    cut_t cut;
    cut             = '0;
    cut.item.fill   = fill;
    cut.item.stream = sec_stream_q;
    cut.item.prb    = sec_start_q + PRB_W'(index_q);
    cut.item.seq    = sec_seq_q;
    cut.item.step   = sec_step_q;
    cut.item.first  = index_q == 0;
    cut.item.last   = index_q + 1 == int'(sec_count_q);
    return cut;
  endfunction

  // The rest of a section that breaks is zero filled
  task automatic fill_rest();
    while (index_q < int'(sec_count_q)) begin
      expect_q.push_back(section_cut(1'b1));
      index_q++;
    end
    parse_q = PARSE_SKIP;
  endtask

  task automatic take_byte(input logic [7:0] value);
    logic [47:0] bits;
    cut_t        cut;
    case (parse_q)
      PARSE_HEADER: begin
        hdr_q[hdr_count_q] = value;
        hdr_count_q++;
        if (hdr_count_q == SECTION_HDR_BYTES) begin
          bits = {hdr_q[0], hdr_q[1], hdr_q[2], hdr_q[3], hdr_q[4], hdr_q[5]};
          sec_stream_q = bits[47:44];
          sec_start_q  = bits[43:35];
          sec_count_q  = bits[34:26];
          sec_seq_q    = bits[25:16];
          sec_step_q   = bits[15:0];
          index_q      = 0;
          record_count_q = 0;
          if (sec_count_q == '0 || int'(sec_start_q) + int'(sec_count_q) > int'(CFG.prb_limit)) begin
            parse_q = PARSE_SKIP;
          end else begin
            parse_q = PARSE_RECORDS;
          end
        end
      end
      PARSE_RECORDS: begin
        if (index_q == int'(sec_count_q)) begin
          parse_q = PARSE_SKIP;
        end else if (record_count_q == 0 && !record_valid(value, sec_step_q == '0)) begin
          fill_rest();
        end else begin
          if (record_count_q == 0) begin
            record_size_q = record_size(value);
          end
          record_q[record_count_q] = value;
          record_count_q++;
          if (record_count_q == record_size_q) begin
            cut             = section_cut(1'b0);
            cut.size        = 6'(record_size_q);
            cut.item.method = record_q[0][7:4];
            cut.item.param  = record_q[0][3:0];
            for (int b = 1; b < record_size_q; b++) begin
              cut.item.payload[b-1] = record_q[b];
            end
            expect_q.push_back(cut);
            index_q++;
            record_count_q = 0;
          end
        end
      end
      default: ;
    endcase
  endtask

  // A packet that ends inside its section fills the rest of it
  task automatic end_packet();
    if (parse_q == PARSE_RECORDS) begin
      fill_rest();
    end
    parse_q = PARSE_SKIP;
  endtask

  logic take;
  logic broken;

  assign take   = s_axis_pkt_tvalid && s_axis_pkt_tready;
  assign broken = |(s_axis_pkt_tkeep[PKT_BYTES-1:1] & ~s_axis_pkt_tkeep[PKT_BYTES-2:0]);

  // The walk updates the parse state byte by byte within the cycle
  // verilator lint_off BLKSEQ
  always @(posedge clk) begin
    if (!rst_n) begin
      expect_q.delete();
      open_q <= 1'b0;
    end else begin
      if (item_valid && expect_q.size() != 0) begin
        void'(expect_q.pop_front());
      end
      if (take) begin
        if (!open_q) begin
          parse_q     = PARSE_HEADER;
          hdr_count_q = 0;
        end
        if (broken) begin
          if (parse_q == PARSE_HEADER) begin
            parse_q = PARSE_SKIP;
          end
          end_packet();
        end else begin
          for (int b = 0; b < PKT_BYTES; b++) begin
            if (s_axis_pkt_tkeep[b]) begin
              take_byte(s_axis_pkt_tdata[8*b+:8]);
            end
          end
          if (s_axis_pkt_tlast) begin
            end_packet();
          end
        end
        open_q <= !s_axis_pkt_tlast;
      end
    end
  end
  // verilator lint_on BLKSEQ

  // Payload bytes past the record are whatever followed it in the window
  logic cut_ok;
  cut_t cut_want;

  always_comb begin
    cut_ok   = 1'b0;
    cut_want = '0;
    if (expect_q.size() != 0) begin
      cut_want = expect_q[0];
      cut_ok   = item.fill == cut_want.item.fill && item.method == cut_want.item.method
                 && item.param == cut_want.item.param && item.stream == cut_want.item.stream
                 && item.prb == cut_want.item.prb && item.seq == cut_want.item.seq
                 && item.step == cut_want.item.step && item.first == cut_want.item.first
                 && item.last == cut_want.item.last;
      for (int b = 0; b < MAX_PAYLOAD_BYTES; b++) begin
        if (b + 1 < int'(cut_want.size) && item.payload[b] != cut_want.item.payload[b]) begin
          cut_ok = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions: cuts and downlink credits
  // ===========================================================================

  logic [31:0] dl_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_owed_q <= '0;
    end else begin
      dl_owed_q <= dl_owed_q + 32'(item_valid) - 32'(dl_credit);
    end
  end

  a_cut_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) item_valid |-> cut_ok)
  else
    $error(
        "cut of stream %0d PRB %0d (fill %0d) is not the next record of the packets, %0d expected",
        item.stream,
        item.prb,
        item.fill,
        expect_q.size()
    );

  a_dl_emit_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) dl_emit |-> dl_credits != '0)
  else $error("cut made without a downlink credit");

  a_dl_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(dl_credits) <= DL_PRB_SLOTS)
  else $error("%0d downlink credits for %0d PRB slots", dl_credits, DL_PRB_SLOTS);

  a_dl_credit_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(dl_credits) + dl_owed_q + 32'(dl_cut_valid) + 32'(item_valid) == DL_PRB_SLOTS)
  else $error("downlink credits held and owed do not add up to the PRB slots");

  // ===========================================================================
  // Source standing
  // ===========================================================================

  logic [SOURCES-1:0]                   masked;
  logic [SOURCES-1:0][SECTION_ID_W-1:0] distance;
  logic [SOURCES-1:0]                   marked;
  logic [SOURCES-1:0]                   unmarked;
  logic [SOURCES-1:0]                   paired;
  logic [SOURCES-1:0]                   stale;
  logic [SOURCES-1:0]                   contributing;
  logic [SOURCES-1:0]                   issue_pop;
  logic [SOURCES-1:0]                   discard;
  logic [SOURCES-1:0]                   discard_ok;
  logic [SOURCES-1:0]                   clear_to_issue;
  logic [SOURCES-1:0]                   acts;
  logic [SOURCES-1:0]                   run_q;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      masked[s]       = section_on && section_mask[s];
      distance[s]     = head_id[s] - issue.user.section_id;
      marked[s]       = head_valid[s] && head_mark[s];
      unmarked[s]     = head_valid[s] && !head_mark[s];
      paired[s]       = marked[s] && distance[s] == '0;
      stale[s]        = marked[s] && distance[s][SECTION_ID_W-1];
      contributing[s] = masked[s] && ((state[s] == ST_WAIT && paired[s])
                                   || (state[s] == ST_IN && unmarked[s]));
      issue_pop[s]    = issue_valid && issue.add[s];
      discard[s]      = pop[s] && !issue_pop[s];

      discard_ok[s]   = (masked[s] && state[s] == ST_WAIT && (unmarked[s] || stale[s]))
                      || (run_q[s] && unmarked[s])
                      || (masked[s] && state[s] == ST_ABSENT && (unmarked[s] || paired[s]));

      clear_to_issue[s] = !masked[s] || state[s] == ST_ABSENT || state[s] == ST_ENDED
                        || contributing[s] || (state[s] == ST_IN && marked[s])
                        || (state[s] == ST_WAIT && persist[s]);

      acts[s]         = (masked[s] && state[s] == ST_WAIT && (unmarked[s] || stale[s] || paired[s]))
                      || (masked[s] && state[s] == ST_IN && unmarked[s])
                      || (masked[s] && state[s] == ST_ABSENT && (unmarked[s] || paired[s]))
                      || (run_q[s] && unmarked[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if ((discard[s] && masked[s] && state[s] == ST_WAIT && stale[s] && !head_last[s])
            || (issue_pop[s] && issue.last && !head_last[s])) begin
          run_q[s] <= 1'b1;
        end else if (marked[s] || (pop[s] && head_last[s])) begin
          run_q[s] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions: pops
  // ===========================================================================

  a_issue_add :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    issue_valid |-> issue.add == MAX_SOURCES'(contributing))
  else $error("issue adds sources %b, the contributing sources are %b", issue.add, contributing);

  a_issue_pops :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    issue_valid |-> (issue.add & ~MAX_SOURCES'(pop)) == '0 && (issue.add & ~SOURCE_MASK) == '0)
  else $error("issue adds sources %b but pops %b", issue.add, pop);

  a_issue_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    issue_valid |-> &clear_to_issue)
  else $error("beat issued while sources %b block the section", ~clear_to_issue);

  a_issue_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    issue_valid |-> issue.user.fill == (issue.add == '0))
  else $error("fill flag disagrees with the contributing sources");

  a_discard_cause :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (discard & ~discard_ok) == '0)
  else $error("sources %b discard a beat that no pairing rule discards", discard & ~discard_ok);

  a_run_agrees :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) run_q == discarding)
  else $error("stale or long discard under way at %b, expected %b", discarding, run_q);

  // ===========================================================================
  // Section order
  // ===========================================================================

  ru_ul_desc_t                  desc_in;
  logic        [    PRB_W:0]     desc_end;
  logic                          desc_ok;
  logic                          out_take;
  // verilator lint_off UNUSEDSIGNAL
  ru_ul_user_t                   out_user;
  ru_ul_desc_t                   desc_q    [$];
  logic        [       31:0]     out_pos_q;
  ru_ul_desc_t                   desc_want;
  // verilator lint_on UNUSEDSIGNAL
  logic                          order_ok;

  assign desc_in  = ru_ul_desc_t'(s_axis_uldesc_tdata);
  assign desc_end = (PRB_W + 1)'(desc_in.start_prb) + (PRB_W + 1)'(desc_in.prb_count);
  assign desc_ok  = desc_in.mask != '0 && (desc_in.mask & ~SOURCE_MASK) == '0
                    && desc_in.prb_count != '0 && 32'(desc_end) <= CFG.prb_limit
                    && desc_in.shift <= SHIFT_W'(2);
  assign out_take = m_axis_ul_tvalid && m_axis_ul_tready;
  assign out_user = ru_ul_user_t'(m_axis_ul_tuser);

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_q.delete();
      out_pos_q <= '0;
    end else begin
      if (out_take) begin
        out_pos_q <= m_axis_ul_tlast ? '0 : out_pos_q + 1;
        if (m_axis_ul_tlast && desc_q.size() != 0) begin
          void'(desc_q.pop_front());
        end
      end
      if (s_axis_uldesc_tvalid && s_axis_uldesc_tready && desc_ok) begin
        desc_q.push_back(desc_in);
      end
    end
  end

  always_comb begin
    order_ok  = 1'b0;
    desc_want = '0;
    if (desc_q.size() != 0) begin
      desc_want = desc_q[0];
      order_ok  = out_user.section_id == desc_want.section_id && out_user.tag == desc_want.tag
                  && out_user.mark == (out_pos_q == 0)
                  && m_axis_ul_tlast == (out_pos_q + 1 == 2 * 32'(desc_want.prb_count));
    end
  end

  a_section_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) out_take |-> order_ok)
  else
    $error(
        "output beat %0d of section %0d tag %0d, expected beat of section %0d tag %0d of %0d PRBs",
        out_pos_q,
        out_user.section_id,
        out_user.tag,
        desc_want.section_id,
        desc_want.tag,
        desc_want.prb_count
    );

  // ===========================================================================
  // Assertions: source FIFOs, heads and output credits
  // ===========================================================================

  logic [SOURCES-1:0]              ram_write;
  logic [SOURCES-1:0]              ram_read;
  logic [SOURCES-1:0][ADDR_W:0]    ram_count;
  logic [SOURCES-1:0][31:0]        inside_q;
  logic [       31:0]              ul_owed_q;

  // The port internals are reached by name from the top level
  for (genvar source = 0; source < SOURCES; source++) begin : g_port
    assign ram_write[source] = g_source[source].u_port.write;
    assign ram_read[source]  = g_source[source].u_port.read;
    assign ram_count[source] = g_source[source].u_port.ram_count_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q  <= '0;
      ul_owed_q <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        inside_q[s] <= inside_q[s] + 32'(s_axis_src_tvalid[s] && s_axis_src_tready[s])
                       - 32'(pop[s]);
      end
      ul_owed_q <= ul_owed_q + 32'(issue_valid) - 32'(ul_credit);
    end
  end

  logic fifo_ok;

  always_comb begin
    fifo_ok = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      if ((ram_write[s] && 32'(ram_count[s]) >= FIFO_DEPTH) || (ram_read[s] && ram_count[s] == '0)
          || inside_q[s] > FIFO_DEPTH) begin
        fifo_ok = 1'b0;
      end
    end
  end

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) fifo_ok)
  else $error("source FIFO written while full, read while empty or over its capacity");

  // TREADY rises at the first edge after release, so its rule holds from the
  // edge after that
  logic               ready_on_q;
  logic [SOURCES-1:0] ready_rule;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_on_q <= 1'b0;
    end else begin
      ready_on_q <= 1'b1;
    end
  end

  for (genvar source = 0; source < SOURCES; source++) begin : g_ready_rule
    assign ready_rule[source] = s_axis_src_tready[source] == (inside_q[source] < FIFO_DEPTH);
  end

  a_src_ready_capacity :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ready_on_q |-> &ready_rule)
  else $error("source TREADY %b disagrees with the capacity of %0d beats", s_axis_src_tready,
              FIFO_DEPTH);

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) (pop & ~head_valid) == '0)
  else $error("sources %b popped without a head beat", pop & ~head_valid);

  a_issue_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    issue_valid |-> ul_credits != '0 && ul_owed_q < UL_OUT_SLOTS)
  else $error("beat issued with every output slot taken");

  a_ul_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(ul_credits) + ul_owed_q == UL_OUT_SLOTS)
  else $error("%0d output credits held and %0d owed for %0d slots", ul_credits, ul_owed_q,
              UL_OUT_SLOTS);

  // ===========================================================================
  // Assertions: progress
  // ===========================================================================

  // A head beat that the active section takes or discards waits at most the
  // second expiry of the largest window seen during the wait plus BOUND
  // counted cycles, whatever the sources send. Cycles without an output
  // credit are not counted.
  logic [SOURCES-1:0][31:0] age_q;
  logic [SOURCES-1:0][31:0] limit_q;
  logic [SOURCES-1:0]       waits;
  logic [       31:0]       window_used;
  logic                     ul_room;

  assign window_used = (window == '0) ? 32'd1 : 32'(window);
  assign ul_room     = ul_credits != '0;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      waits[s] = acts[s] && !pop[s];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q   <= '0;
      limit_q <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (!waits[s]) begin
          age_q[s]   <= '0;
          limit_q[s] <= window_used;
        end else begin
          if (ul_room) begin
            age_q[s] <= age_q[s] + 1;
          end
          if (window_used > limit_q[s]) begin
            limit_q[s] <= window_used;
          end
        end
      end
    end
  end

  // An active section stalls in the cycles with a credit and a head beat at
  // some source in which no beat is issued
  logic [31:0] stall_q;
  logic [31:0] stall_limit_q;
  logic        stalls;

  assign stalls = section_on && ul_room && head_valid != '0 && !issue_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_q       <= '0;
      stall_limit_q <= '0;
    end else begin
      if (issue_valid || !section_on) begin
        stall_q       <= '0;
        stall_limit_q <= window_used;
      end else begin
        if (stalls) begin
          stall_q <= stall_q + 1;
        end
        if (window_used > stall_limit_q) begin
          stall_limit_q <= window_used;
        end
      end
    end
  end

  // The window counts the cycles with a credit, a blocking source and some
  // head beat, from the last issue or the section's start. When it reaches
  // the window, every blocking source without a head beat is made absent,
  // and when it reaches the second threshold every blocking source.
  logic [       31:0] window_count_q;
  logic               window_counting;
  logic               window_expire;
  logic               window_second;
  logic               second_q;
  logic [SOURCES-1:0] late_due_q;
  logic [SOURCES-1:0] late_missed;

  assign window_counting = section_on && ul_room && !(&clear_to_issue) && head_valid != '0;
  assign window_expire   = window_counting && window_count_q + 1 >= window_used;
  assign window_second   = window_counting && window_count_q + 1 >= window_used + SECOND_GAP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= '0;
      second_q       <= 1'b0;
      late_due_q     <= '0;
    end else begin
      if (issue_valid || !section_on) begin
        window_count_q <= '0;
        second_q       <= 1'b0;
      end else begin
        if (window_counting && window_count_q < 32'h1_FFFF) begin
          window_count_q <= window_count_q + 1;
        end
        if (window_second) begin
          second_q <= 1'b1;
        end
      end
      late_due_q <= (window_expire ? ~clear_to_issue & ~head_valid : '0)
                    | (window_second ? ~clear_to_issue : '0);
    end
  end

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      late_missed[s] = late_due_q[s] && state[s] != ST_ABSENT;
    end
  end

  a_window_expiry :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) late_missed == '0)
  else $error("sources %b blocked at an expiry but were not made absent", late_missed);

  logic progress_ok;

  always_comb begin
    progress_ok = 1'b1;
    for (int s = 0; s < SOURCES; s++) begin
      if (waits[s] && age_q[s] > limit_q[s] + SECOND_GAP + BOUND) begin
        progress_ok = 1'b0;
      end
    end
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) progress_ok)
  else $error("a source head beat waited past the second expiry");

  a_section_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    stall_q <= stall_limit_q + SECOND_GAP + BOUND)
  else $error("section stalled %0d cycles with a head beat and room", stall_q);

  a_issue_after_second :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    section_on && ul_room && second_q |-> issue_valid)
  else $error("no issue in the first cycle with room after the second expiry");

  // ===========================================================================
  // Assertions: unmarked count
  // ===========================================================================

  // An absent source does not count the rest of a section it was paired in,
  // nor the beats behind a mark with the active ID, up to TLAST or a mark
  logic [SOURCES-1:0] own_q;
  logic [SOURCES-1:0] was_in_q;
  logic [SOURCES-1:0] own;
  logic [SOURCES-1:0] unmarked_due;
  logic [SOURCES-1:0] unmarked_due_q;
  logic               section_end;

  assign section_end = issue_valid && issue.last;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      own[s]          = own_q[s] || (was_in_q[s] && state[s] == ST_ABSENT);
      unmarked_due[s] = discard[s] && unmarked[s] && masked[s] && !run_q[s]
                      && (state[s] == ST_WAIT || (state[s] == ST_ABSENT && !own[s]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q          <= '0;
      was_in_q       <= '0;
      unmarked_due_q <= '0;
    end else begin
      unmarked_due_q <= unmarked_due;
      for (int s = 0; s < SOURCES; s++) begin
        own_q[s]    <= !section_end && masked[s] && state[s] == ST_ABSENT
                       && ((paired[s] && !head_last[s])
                           || (own[s] && !marked[s] && !(pop[s] && head_last[s])));
        was_in_q[s] <= !section_end && masked[s] && state[s] == ST_IN;
      end
    end
  end

  a_unmarked_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    unmarked_evt == MAX_SOURCES'(unmarked_due_q))
  else $error("UL_UNMARKED events %b, expected %b", unmarked_evt, unmarked_due_q);

endmodule

bind fhc_ru_top fhc_ru_sva #(
    .CFG(CFG)
) u_ru_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axis_pkt_tvalid   (s_axis_pkt_tvalid),
    .s_axis_pkt_tready   (s_axis_pkt_tready),
    .s_axis_pkt_tdata    (s_axis_pkt_tdata),
    .s_axis_pkt_tkeep    (s_axis_pkt_tkeep),
    .s_axis_pkt_tlast    (s_axis_pkt_tlast),
    .item_valid          (item_valid),
    .item                (item),
    .dl_credit           (dl_credit),
    .dl_emit             (u_unpack.emit),
    .dl_credits          (u_unpack.credits_q),
    .dl_cut_valid        (u_unpack.cut_valid_q),
    .s_axis_uldesc_tvalid(s_axis_uldesc_tvalid),
    .s_axis_uldesc_tready(s_axis_uldesc_tready),
    .s_axis_uldesc_tdata (s_axis_uldesc_tdata),
    .window              (ctrl.window),
    .s_axis_src_tvalid   (s_axis_src_tvalid),
    .s_axis_src_tready   (s_axis_src_tready),
    .head_valid          (head_valid),
    .head_mark           (head_mark),
    .head_id             (head_id),
    .head_last           (head_last),
    .pop                 (pop),
    .issue_valid         (issue_valid),
    .issue               (issue),
    .ul_credit           (ul_credit),
    .ul_credits          (u_align.credits_q),
    .section_on          (u_align.section_on),
    .section_mask        (u_align.cur_q.mask),
    .state               (u_align.state_q),
    .persist             (u_align.persist_absent),
    .discarding          (u_align.discard_q),
    .unmarked_evt        (u_align.evt.unmarked),
    .m_axis_ul_tvalid    (m_axis_ul_tvalid),
    .m_axis_ul_tready    (m_axis_ul_tready),
    .m_axis_ul_tuser     (m_axis_ul_tuser),
    .m_axis_ul_tlast     (m_axis_ul_tlast)
);

// =============================================================================
// Unpack window and cutter state
// =============================================================================

// The induction aids of the unpack proofs, run on every unpack instance
module fhc_ru_unpack_sva
  import fhc_ru_pkg::*;
#(
    parameter int unsigned PRB_LIMIT  = 273,
    parameter int unsigned RING_BYTES = WINDOW_BYTES + PKT_BYTES,
    parameter int unsigned PTR_W      = $clog2(RING_BYTES) + 1,
    parameter int unsigned COUNT_W    = $clog2(PKT_BYTES + 1),
    parameter int unsigned ENDS       = 4,
    parameter int unsigned BEAT_W     = PKT_BYTES + COUNT_W + 2 + 8 * SECTION_HDR_BYTES
) (
    input logic clk,
    input logic rst_n,

    // Packets and items
    input logic                  s_axis_pkt_tvalid,
    input logic                  s_axis_pkt_tready,
    input logic [PKT_DATA_W-1:0] s_axis_pkt_tdata,
    input logic [ PKT_BYTES-1:0] s_axis_pkt_tkeep,
    input logic                  s_axis_pkt_tlast,
    input logic                  item_valid,
    input logic                  item_first,
    input logic                  cut_valid,
    input logic                  cut_first,

    // Window input and ring
    input logic                              beat_pop,
    input logic                              beat_last,
    input logic                              beat_broken,
    input logic                              drop,
    input logic [RING_BYTES-1:0][7:0]        ring,

    // Byte window
    input logic [PTR_W-1:0] used,
    input logic [PTR_W-1:0] write_ptr,
    input logic [PTR_W-1:0] read_ptr,
    input logic [PTR_W-1:0] end_count,
    input logic             ends_empty,

    // Packet ends
    input logic [$clog2(ENDS+1)-1:0]       ends_count,
    input logic [  $clog2(ENDS)-1:0]       ends_write,
    input logic [  $clog2(ENDS)-1:0]       ends_read,
    input logic [          ENDS-1:0][PTR_W:0] ends_slots,

    // Input buffer, with each beat's first header bytes, TKEEP, count, break
    // flag and TLAST
    input logic                             skid_main,
    input logic                             skid_spare,
    input logic                             skid_ready,
    input logic [BEAT_W-1:0] skid_main_beat,
    input logic [BEAT_W-1:0] skid_spare_beat,

    // Cutter
    input logic             settle,
    input logic [PTR_W-1:0] peek_count,
    input logic [PTR_W-1:0] head_count,
    input logic             peek_closed,
    input logic             peek_has_header,
    input logic             peek_header_ok,
    input logic [      1:0] mode,
    input logic             filling,
    input logic [PRB_W-1:0] section_left
);

  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  function automatic logic beat_sound(input logic [BEAT_W-1:0] beat);
    logic [PKT_BYTES-1:0] keep;
    keep       = beat[PKT_BYTES+COUNT_W+1:COUNT_W+2];
    beat_sound = beat[COUNT_W+1:2] == COUNT_W'($countones(keep))
                 && beat[1] == |(keep[PKT_BYTES-1:1] & ~keep[PKT_BYTES-2:0]);
  endfunction

  // Queued ends as offsets from the read pointer, oldest first
  logic [ENDS-1:0][PTR_W-1:0] end_offset;
  logic                       ends_inside;
  logic                       ends_ordered;

  always_comb begin
    ends_inside  = 1'b1;
    ends_ordered = 1'b1;
    for (int k = 0; k < ENDS; k++) begin
      end_offset[k] = PTR_W'(ends_slots[($clog2(ENDS))'(ends_read + k)][PTR_W:1] - read_ptr);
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

  a_window_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) used == PTR_W'(write_ptr - read_ptr))
  else $error("window byte count disagrees with its pointers");

  a_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    32'(used) <= WINDOW_BYTES + PKT_BYTES)
  else $error("window over its ring");

  a_window_end :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !ends_empty |-> end_count <= used)
  else $error("head packet end outside the window");

  a_ends_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) 32'(ends_count) <= ENDS)
  else $error("packet end count over the queue");

  a_ends_pointers :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    ($clog2(ENDS))'(ends_write - ends_read) == ($clog2(ENDS))'(ends_count))
  else $error("packet end pointers disagree with the count");

  a_ends_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ends_inside)
  else $error("queued packet end outside the window");

  a_ends_ordered :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) ends_ordered)
  else $error("queued packet ends out of order");

  a_skid_state :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    skid_spare |-> skid_main && !skid_ready)
  else $error("input buffer spare beat without a main beat");

  a_skid_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (!skid_main || beat_sound(skid_main_beat)) && (!skid_spare || beat_sound(skid_spare_beat)))
  else $error("buffered beat count or break flag disagrees with its TKEEP");

  a_peek_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !settle |-> peek_count == head_count)
  else $error("decision on a byte count that is not the head's");

  a_peek_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !settle |-> peek_closed == !ends_empty)
  else $error("decision on a packet end that is not the head's");

  a_cutter_record :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    mode == 2'd1 |-> section_left != '0 && !filling)
  else $error("record mode outside an open section");

  a_cutter_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) filling |-> section_left != '0)
  else $error("zero fill with no PRB left");

  a_cutter_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) mode == 2'd2 |-> !filling)
  else $error("zero fill while the cutter waits for a packet's end");

  // Packets open at the port and in the window, and sections owed
  logic       port_open_q;
  logic       win_open_q;
  logic       clean_q;
  logic [5:0] pending_q;
  logic       take;
  logic       main_last;
  logic       spare_last;
  logic       input_open;
  logic       header_taken;
  logic [5:0] owed;

  function automatic logic header_ok(input logic [8*SECTION_HDR_BYTES-1:0] raw);
    logic [PRB_W-1:0] start_prb;
    logic [PRB_W-1:0] prb_count;
    start_prb = raw[8*SECTION_HDR_BYTES-STREAM_W-1-:PRB_W];
    prb_count = raw[8*SECTION_HDR_BYTES-STREAM_W-PRB_W-1-:PRB_W];
    header_ok = prb_count != '0 && 32'(start_prb) + 32'(prb_count) <= PRB_LIMIT;
  endfunction

  // Header bytes in wire order, first byte most significant
  function automatic logic [8*SECTION_HDR_BYTES-1:0] header_bytes(
      input logic [8*SECTION_HDR_BYTES-1:0] lanes);
    for (int i = 0; i < SECTION_HDR_BYTES; i++) begin
      header_bytes[8*(SECTION_HDR_BYTES-1-i)+:8] = lanes[8*i+:8];
    end
  endfunction

  function automatic logic first_beat_sound(input logic [BEAT_W-1:0] beat);
    logic [PKT_BYTES-1:0] keep;
    keep = beat[PKT_BYTES+COUNT_W+1:COUNT_W+2];
    first_beat_sound = keep[SECTION_HDR_BYTES-1] && !beat[1]
                       && header_ok(header_bytes(beat[BEAT_W-1-:8*SECTION_HDR_BYTES]));
  endfunction

  assign take         = s_axis_pkt_tvalid && s_axis_pkt_tready;
  assign main_last    = skid_main_beat[0];
  assign spare_last   = skid_spare_beat[0];
  assign input_open   = skid_spare ? !spare_last : skid_main ? !main_last : (win_open_q || drop);
  assign header_taken = mode != 2'd0;
  assign owed         = 6'(skid_main && !win_open_q && !drop) + 6'(skid_spare && main_last)
                      + 6'(ends_count) + 6'(win_open_q) + 6'(cut_valid && cut_first)
                      + 6'(item_valid && item_first) - 6'(header_taken);

  // The checks below hold only while every packet since reset has begun
  // with a whole, valid section header, as in the proof
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
      win_open_q  <= 1'b0;
      clean_q     <= 1'b1;
      pending_q   <= '0;
    end else begin
      if (take) begin
        port_open_q <= !s_axis_pkt_tlast;
      end
      if (beat_pop && !drop) begin
        win_open_q <= !(beat_last || beat_broken);
      end
      if (take && !port_open_q
          && !(s_axis_pkt_tkeep[SECTION_HDR_BYTES-1]
               && (s_axis_pkt_tkeep & (s_axis_pkt_tkeep + 1'b1)) == '0
               && header_ok(header_bytes(s_axis_pkt_tdata[8*SECTION_HDR_BYTES-1:0])))) begin
        clean_q <= 1'b0;
      end
      pending_q <= pending_q + 6'(take && !port_open_q) - 6'(item_valid && item_first);
    end
  end

  // Packets in the window whose header is not yet taken
  logic [ENDS:0]             start_here;
  logic [ENDS:0][PTR_W-1:0] start_offset;
  logic [ENDS:0][PTR_W-1:0] stop_offset;
  logic                      starts_sound;
  logic                      window_tail;
  logic [8*SECTION_HDR_BYTES-1:0] raw;

  always_comb begin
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
      for (int i = 0; i < SECTION_HDR_BYTES; i++) begin
        raw[8*(SECTION_HDR_BYTES-1-i)+:8] = ring[(PTR_W-1)'(read_ptr + start_offset[k] + PTR_W'(i))];
      end
      if (start_here[k] && (PTR_W'(stop_offset[k] - start_offset[k]) < PTR_W'(SECTION_HDR_BYTES)
                            || !header_ok(raw))) begin
        starts_sound = 1'b0;
      end
    end
    window_tail = win_open_q
                  || (ends_count == '0 ? used == '0 : end_offset[($clog2(ENDS))'(ends_count - 1'b1)] == used);
  end

  a_window_open :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !(win_open_q && drop))
  else $error("window packet open while its rest is dropped");

  a_window_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) window_tail)
  else $error("window bytes behind the last packet end with no packet open");

  a_input_open :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) port_open_q == input_open)
  else $error("input buffer disagrees with the packet port on an open packet");

  a_section_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    header_taken |-> ends_count != '0 || win_open_q)
  else $error("cutter inside a section whose packet left the window");

  a_skid_starts :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on || !clean_q)
    (!(skid_main && !win_open_q && !drop) || first_beat_sound(skid_main_beat))
    && (!(skid_spare && main_last) || first_beat_sound(skid_spare_beat)))
  else $error("buffered first beat without a whole, valid header");

  a_starts_sound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on || !clean_q) starts_sound)
  else $error("packet in the window without a whole, valid header");

  a_peek_header :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on || !clean_q)
    !settle && mode == 2'd0 && peek_has_header |-> peek_header_ok)
  else $error("decision on a header that is not valid");

  a_pending_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on || !clean_q) pending_q == owed)
  else $error("sections owed disagree with the packets in the unit");

endmodule

bind fhc_ru_unpack fhc_ru_unpack_sva #(
    .PRB_LIMIT(CFG.prb_limit)
) u_unpack_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axis_pkt_tvalid(s_axis_pkt_tvalid),
    .s_axis_pkt_tready(s_axis_pkt_tready),
    .s_axis_pkt_tdata (s_axis_pkt_tdata),
    .s_axis_pkt_tkeep (s_axis_pkt_tkeep),
    .s_axis_pkt_tlast (s_axis_pkt_tlast),
    .item_valid       (item_valid_q),
    .item_first       (item_q.first),
    .cut_valid        (cut_valid_q),
    .cut_first        (cut_first_q),
    .beat_pop         (u_window.beat_pop),
    .beat_last        (u_window.beat[0]),
    .beat_broken      (u_window.beat[1]),
    .drop             (u_window.drop_q),
    .ring             (u_window.ring_q),
    .used           (u_window.used_q),
    .write_ptr      (u_window.write_ptr_q),
    .read_ptr       (u_window.read_ptr_q),
    .end_count      (u_window.end_count),
    .ends_empty     (u_window.ends_empty),
    .ends_count     (u_window.u_ends.count_q),
    .ends_write     (u_window.u_ends.write_ptr_q),
    .ends_read      (u_window.u_ends.read_ptr_q),
    .ends_slots     ({u_window.u_ends.slots_q[3], u_window.u_ends.slots_q[2],
                      u_window.u_ends.slots_q[1], u_window.u_ends.slots_q[0]}),
    .skid_main      (u_window.u_skid.main_valid_q),
    .skid_spare     (u_window.u_skid.spare_valid_q),
    .skid_ready     (u_window.u_skid.ready_q),
    .skid_main_beat (u_window.u_skid.main_data_q[PKT_BYTES+$clog2(PKT_BYTES+1)+1+8*SECTION_HDR_BYTES:0]),
    .skid_spare_beat(u_window.u_skid.spare_data_q[PKT_BYTES+$clog2(PKT_BYTES+1)+1+8*SECTION_HDR_BYTES:0]),
    .settle         (settle_q),
    .peek_count     (peek_count_q),
    .head_count     (head_count),
    .peek_closed    (peek_closed_q),
    .peek_has_header(peek_has_header_q),
    .peek_header_ok (peek_header_ok_q),
    .mode           (mode_q),
    .filling        (filling_q),
    .section_left   (section_left_q)
);
