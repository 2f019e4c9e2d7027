// =============================================================================
// fhc_ru_unpack_window.sv : packet byte window and packet ends
// =============================================================================

module fhc_ru_unpack_window
  import fhc_ru_pkg::*;
#(
    parameter  fhc_ru_cfg_t CFG        = FHC_RU_CFG_DEFAULT,
    localparam int unsigned RING_BYTES = WINDOW_BYTES + PKT_BYTES,
    localparam int unsigned PTR_W      = $clog2(RING_BYTES) + 1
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

    // Window head
    output logic [MAX_CUT_BYTES-1:0][7:0] head_bytes,
    output logic [        PTR_W-1:0]      head_count,
    output logic [        PTR_W-1:0]      next_count,
    output logic                          next_closed,
    output logic                          next_tkeep,
    output logic [        PTR_W-1:0]      read_ptr,
    input  logic                          read_load,
    input  logic [        PTR_W-1:0]      read_ptr_next,
    input  logic [        PTR_W-1:0]      read_advance,
    input  logic                          end_pop,

    output logic busy
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned INDEX_W      = PTR_W - 1;
  localparam int unsigned BEAT_INDEX_W = $clog2(PKT_BYTES);
  localparam int unsigned COUNT_W      = $clog2(PKT_BYTES + 1);
  localparam int unsigned RING_W       = 8 * RING_BYTES;
  localparam int unsigned ENDS         = 4;
  // verilog_format: on

  typedef struct packed {
    logic [PKT_DATA_W-1:0] data;
    logic [PKT_BYTES-1:0]  keep;
    logic [COUNT_W-1:0]    count;
    logic                  broken;
    logic                  last;
  } beat_t;

  // A packet ends where the write pointer stands after its last kept byte
  typedef struct packed {
    logic [PTR_W-1:0] ptr;
    logic             tkeep;
  } pkt_end_t;

  // ===========================================================================
  // Port
  // ===========================================================================

  logic  open_q;
  logic  port_open;
  logic  port_valid;
  logic  port_take;
  logic  skid_ready;
  beat_t beat_in;

  // DL_ENABLE holds the port only between packets
  assign port_open         = dl_enable | open_q;
  assign port_valid        = s_axis_pkt_tvalid & port_open;
  assign s_axis_pkt_tready = skid_ready & port_open;
  assign port_take         = s_axis_pkt_tvalid & s_axis_pkt_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (port_take) begin
      open_q <= ~s_axis_pkt_tlast;
    end
  end

  // A contiguous TKEEP has no kept byte above a dropped one
  always_comb begin
    beat_in.data   = s_axis_pkt_tdata;
    beat_in.keep   = s_axis_pkt_tkeep;
    beat_in.count  = COUNT_W'($countones(s_axis_pkt_tkeep));
    beat_in.broken = |(s_axis_pkt_tkeep[PKT_BYTES-1:1] & ~s_axis_pkt_tkeep[PKT_BYTES-2:0]);
    beat_in.last   = s_axis_pkt_tlast;
  end

  // ===========================================================================
  // Skid buffer
  // ===========================================================================

  beat_t beat;
  logic  beat_valid;
  logic  beat_pop;

  fhc_skid #(
      .data_t(beat_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (port_valid),
      .in_ready (skid_ready),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat)
  );

  // ===========================================================================
  // Append
  // ===========================================================================

  logic     [PTR_W-1:0] write_ptr_q;
  logic     [PTR_W-1:0] read_ptr_q;
  logic     [PTR_W-1:0] write_ptr_full;
  logic     [PTR_W-1:0] write_ptr_next;
  logic     [PTR_W-1:0] used_q;
  logic     [PTR_W-1:0] used_full;
  logic     [PTR_W-1:0] used_next;
  logic                 room;
  logic                 drop_q;
  logic                 beat_write;
  logic                 end_push;
  logic                 ends_full;
  logic                 ends_empty;
  pkt_end_t             end_in;
  pkt_end_t             end_head;

  // A broken beat ends its packet without its bytes, and the rest of the
  // packet is dropped here up to TLAST.
  assign room           = (used_q <= PTR_W'(WINDOW_BYTES)) & ~ends_full;
  assign beat_pop       = beat_valid & (drop_q | room);
  assign beat_write     = beat_pop & ~drop_q & ~beat.broken;
  assign end_push       = beat_pop & ~drop_q & (beat.last | beat.broken);

  // Sums with the beat are formed ahead of the pop, which selects them late
  assign write_ptr_full = write_ptr_q + PTR_W'(beat.count);
  assign used_full      = used_q + PTR_W'(beat.count);
  assign write_ptr_next = beat_write ? write_ptr_full : write_ptr_q;

  // The byte count is kept in its own register rather than taken from the
  // pointers, whose load from the rotations would slow the pop.
  assign used_next      = (beat_write ? used_full : used_q) - (read_load ? read_advance : '0);
  assign end_in         = '{ptr: write_ptr_next, tkeep: beat.broken};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      used_q      <= '0;
      drop_q      <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_next;
      used_q      <= used_next;
      if (read_load) begin
        read_ptr_q <= read_ptr_next;
      end
      if (beat_pop) begin
        drop_q <= drop_q ? ~beat.last : beat.broken & ~beat.last;
      end
    end
  end

  // ===========================================================================
  // Ring
  // ===========================================================================

  logic [  RING_BYTES-1:0][7:0] ring_q;
  logic [     INDEX_W-1:0]      write_index;
  logic [     INDEX_W-1:0]      read_index;
  logic [2*RING_BYTES-1:0]      keep_wide;
  logic [  RING_BYTES-1:0]      write_en;
  logic [2*PKT_DATA_W-1:0]      data_wide;
  logic [   PKT_BYTES-1:0][7:0] data_rotated;
  logic [    2*RING_W-1:0]      ring_wide;

  assign write_index  = write_ptr_q[INDEX_W-1:0];
  assign read_index   = read_ptr_q[INDEX_W-1:0];

  // Kept bytes and data rotated to the write pointer
  assign keep_wide    = {RING_BYTES'(0), RING_BYTES'(beat.keep)} << write_index;
  assign write_en     = keep_wide[RING_BYTES-1:0] | keep_wide[2*RING_BYTES-1:RING_BYTES];
  assign data_wide    = {beat.data, beat.data} << {write_index[BEAT_INDEX_W-1:0], 3'b000};
  assign data_rotated = data_wide[2*PKT_DATA_W-1:PKT_DATA_W];

  always_ff @(posedge clk) begin
    for (int b = 0; b < RING_BYTES; b++) begin
      if (beat_write && write_en[b]) begin
        ring_q[b] <= data_rotated[b%PKT_BYTES];
      end
    end
  end

  // Head bytes from the read pointer
  assign ring_wide  = {ring_q, ring_q} >> {read_index, 3'b000};
  assign head_bytes = ring_wide[8*MAX_CUT_BYTES-1:0];

  // ===========================================================================
  // Packet ends
  // ===========================================================================

  logic [$clog2(ENDS+1)-1:0] ends_count;
  logic [         PTR_W-1:0] end_count;

  fhc_fifo #(
      .data_t(pkt_end_t),
      .DEPTH (ENDS)
  ) u_ends (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (end_push),
      .push_data(end_in),
      .pop      (end_pop),
      .head     (end_head),
      .full     (ends_full),
      .empty    (ends_empty),
      .count    (ends_count)
  );

  // The head packet is the one that the oldest queued end closes. Its bytes
  // in the next cycle count this cycle's beat, as long as the read pointer
  // and the queued ends stay as they are.
  assign end_count   = end_head.ptr - read_ptr_q;
  assign head_count  = ends_empty ? used_q : end_count;
  assign next_count  = !ends_empty ? end_count : beat_write ? used_full : used_q;
  assign next_closed = ~ends_empty | end_push;
  assign next_tkeep  = ends_empty ? beat.broken : end_head.tkeep;
  assign read_ptr    = read_ptr_q;

  assign busy        = open_q | beat_valid | drop_q | (used_q != '0) | ~ends_empty;

  logic unused_bits;
  assign unused_bits = ^{ends_count, data_wide[PKT_DATA_W-1:0], ring_wide[2*RING_W-1:8*MAX_CUT_BYTES]};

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
    assert ((RING_BYTES & (RING_BYTES - 1)) == 0)
    else $fatal(1, "ring size must be a power of two");
    assert (RING_BYTES >= MAX_CUT_BYTES + PKT_BYTES)
    else $fatal(1, "ring smaller than a cut and a beat");
  end

  a_ready_in_reset :
  assert property (@(posedge clk) reset_checks_on && !rst_n |-> !s_axis_pkt_tready)
  else $error("packet TREADY high in reset");

  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) used_q <= PTR_W'(RING_BYTES))
  else $error("byte window over its capacity");

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    beat_write |-> used_q <= PTR_W'(WINDOW_BYTES))
  else $error("beat written without room for it");

  a_read_behind_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    read_load |-> read_advance <= used_q && read_ptr_next == PTR_W'(read_ptr_q + read_advance))
  else $error("read pointer moved past the written bytes");

  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    used_q == PTR_W'(write_ptr_q - read_ptr_q))
  else $error("window byte count disagrees with its pointers");

  a_end_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    !ends_empty |-> end_count <= used_q)
  else $error("packet end outside the window");

  a_pop_needs_end :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) end_pop |-> !ends_empty)
  else $error("packet end popped while none is queued");

  a_port_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    port_take && !open_q |-> dl_enable)
  else $error("packet started while DL_ENABLE is clear");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !$isunknown(
      {s_axis_pkt_tready, head_count, next_count, next_closed, busy}
  ))
  else $error("window control output unknown");

`ifdef FHC_ASSUME_AXI_INPUTS
  a_pkt_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    s_axis_pkt_tvalid && !s_axis_pkt_tready |=> s_axis_pkt_tvalid
      && $stable(
      s_axis_pkt_tdata
  ) && $stable(
      s_axis_pkt_tkeep
  ) && $stable(
      s_axis_pkt_tlast
  ))
  else $error("packet master changed a held beat");
`endif
`endif

endmodule
