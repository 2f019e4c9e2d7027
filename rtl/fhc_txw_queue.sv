// =============================================================================
// fhc_txw_queue.sv : class queue with prefetched head entries
// =============================================================================

module fhc_txw_queue
  import fhc_txw_pkg::*;
#(
    parameter  fhc_txw_cfg_t CFG     = FHC_TXW_CFG_DEFAULT,
    parameter  type          entry_t = txw_entry_t,
    localparam int unsigned  LEVEL_W = $clog2(CFG.queue_depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Entries from the intake
    input  logic                 push,
    input  entry_t               push_entry,
    output logic                 full,
    output logic   [LEVEL_W-1:0] level,

    // Flush
    input  logic                     flush,
    output logic [FLUSH_COUNT_W-1:0] flushed,

    // Entries to the release
    output logic   head_valid,
    output entry_t head,
    output logic   next_valid,
    output entry_t next_entry,
    input  logic   pop
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned DEPTH   = CFG.queue_depth;
  localparam int unsigned ADDR_W  = $clog2(DEPTH);
  localparam int unsigned ENTRY_BITS = $bits(entry_t);
  localparam int unsigned PREFETCH   = 3;

  localparam logic [LEVEL_W-1:0] FULL_LEVEL = LEVEL_W'(DEPTH);
  // verilog_format: on

  typedef logic [PREFETCH-1:0] slot_mask_t;

  // ===========================================================================
  // Prefetch slots and RAM occupancy
  // ===========================================================================

  // The slots hold the oldest entries in order, slot 0 first, and their valid
  // bits are a thermometer. A RAM read lands in the first free slot a cycle
  // after it is issued, and a bypassed push lands behind it.
  entry_t                   slot_q          [PREFETCH];
  slot_mask_t               slot_valid_q;
  logic                     fetch_q;
  logic       [ ADDR_W-1:0] wr_ptr_q;
  logic       [ ADDR_W-1:0] rd_ptr_q;
  logic       [LEVEL_W-1:0] ram_count_q;
  logic       [LEVEL_W-1:0] level_q;
  logic                     full_q;
  logic       [LEVEL_W-1:0] flushed_q;

  entry_t                   rd_entry;
  logic                     ram_empty;
  slot_mask_t               kept;
  slot_mask_t               fetched;
  slot_mask_t               fetch_slot;
  slot_mask_t               bypass_slot;
  slot_mask_t               slot_valid_next;
  logic                     bypass;
  logic                     committed;
  logic                     ram_write;
  logic                     ram_read;
  logic       [LEVEL_W-1:0] level_next;

  function automatic logic [ADDR_W-1:0] next_ptr(input logic [ADDR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // ===========================================================================
  // Slot control
  // ===========================================================================

  assign ram_empty = (ram_count_q == '0);

  assign kept = pop ? (slot_valid_q >> 1) : slot_valid_q;
  assign fetch_slot = fetch_q ? (~kept & {kept[PREFETCH-2:0], 1'b1}) : '0;
  assign fetched = fetch_q ? {kept[PREFETCH-2:0], 1'b1} : kept;

  // A push goes round the RAM only when nothing older waits there or in
  // flight, and a slot is free behind the fetched entry.
  assign bypass = push & ram_empty & ~fetched[PREFETCH-1];
  assign bypass_slot = bypass ? (~fetched & {fetched[PREFETCH-2:0], 1'b1}) : '0;
  assign ram_write = push & ~bypass;

  assign slot_valid_next = bypass ? {fetched[PREFETCH-2:0], 1'b1} : fetched;

  // A read is issued when its data finds a free slot even if no pop follows
  assign committed = slot_valid_q[PREFETCH-1] | (slot_valid_q[PREFETCH-2] & fetch_q);
  assign ram_read = ~ram_empty & ~flush & (pop | ~committed);

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  assign level_next = level_q + LEVEL_W'(push) - LEVEL_W'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      fetch_q      <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      level_q      <= '0;
      full_q       <= 1'b0;
      flushed_q    <= '0;
    end else if (flush) begin
      slot_valid_q <= '0;
      fetch_q      <= 1'b0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      level_q      <= '0;
      full_q       <= 1'b0;
      flushed_q    <= level_q;
    end else begin
      slot_valid_q <= slot_valid_next;
      fetch_q      <= ram_read;
      if (ram_write) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (ram_read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      ram_count_q <= ram_count_q + LEVEL_W'(ram_write) - LEVEL_W'(ram_read);
      level_q     <= level_next;
      full_q      <= (level_next == FULL_LEVEL);
      flushed_q   <= '0;
    end
  end

  // ===========================================================================
  // Slot data
  // ===========================================================================

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < PREFETCH; slot++) begin
      if (fetch_slot[slot]) begin
        slot_q[slot] <= rd_entry;
      end else if (bypass_slot[slot]) begin
        slot_q[slot] <= push_entry;
      end else if (pop && slot < PREFETCH - 1) begin
        slot_q[slot] <= slot_q[slot+1];
      end
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  fhc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_BITS)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_q),
      .wr_data(push_entry),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(rd_entry)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign full       = full_q;
  assign level      = level_q;
  assign flushed    = FLUSH_COUNT_W'(flushed_q);
  assign head_valid = slot_valid_q[0];
  assign head       = slot_q[0];
  assign next_valid = slot_valid_q[1];
  assign next_entry = slot_q[1];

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
    assert (CFG.queue_depth >= 4 && CFG.queue_depth < (1 << FLUSH_COUNT_W))
    else $fatal(1, "queue_depth must be 4 to %0d", (1 << FLUSH_COUNT_W) - 1);
  end

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) push |-> !full)
  else $error("push into a full class queue");

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pop |-> head_valid)
  else $error("pop from an empty class queue");

  a_no_push_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) flush |-> !push)
  else $error("push in a flush cycle");

  a_no_pop_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) flush |-> !pop)
  else $error("pop in a flush cycle");

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) level_q <= FULL_LEVEL)
  else $error("class queue level out of range");

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) full_q == (level_q == FULL_LEVEL))
  else $error("class queue full flag disagrees with its level");

  a_level_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) 32'(level_q) == $countones(
      slot_valid_q
  ) + 32'(fetch_q) + 32'(ram_count_q))
  else $error("class queue level disagrees with its slots and RAM");

  a_slots_thermometer :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (slot_valid_q & (slot_valid_q + 1'b1)) == '0)
  else $error("class queue slots not filled in order");

  // Entries wait in the RAM or in flight only behind three prefetched ones,
  // which keeps head and next valid whenever two entries are held
  a_prefetch_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (ram_count_q != '0 || fetch_q) |-> $countones(
      slot_valid_q
  ) + 32'(fetch_q) == PREFETCH)
  else $error("class queue RAM holds entries while a slot is free");

  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    head_valid == (level_q != '0) && next_valid == (level_q >= LEVEL_W'(2)))
  else $error("class queue head or next missing");

  a_ram_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    ram_write |-> 32'(ram_count_q) < DEPTH)
  else $error("class queue RAM overflow");
`endif

endmodule
