// =============================================================================
// fhc_ru_ul_port.sv : uplink source port with a prefetched FIFO head
// =============================================================================

module fhc_ru_ul_port
  import fhc_ru_pkg::*;
#(
    parameter int unsigned DEPTH  = 128,
    parameter type         beat_t = ru_src_beat_t
) (
    input logic clk,
    input logic rst_n,

    // Source samples
    input  logic                     s_tvalid,
    output logic                     s_tready,
    input  logic [SAMPLE_DATA_W-1:0] s_tdata,
    input  logic [   SRC_USER_W-1:0] s_tuser,
    input  logic                     s_tlast,

    // FIFO head
    output logic  head_valid,
    output beat_t head,
    input  logic  pop,

    output logic busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned BEAT_W  = $bits(beat_t);
  localparam int unsigned ADDR_W  = $clog2(DEPTH);
  localparam int unsigned COUNT_W = ADDR_W + 1;

  localparam logic [COUNT_W-1:0] FULL_COUNT   = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] ALMOST_COUNT = COUNT_W'(DEPTH - 1);
  // verilog_format: on

  // ===========================================================================
  // Port occupancy
  // ===========================================================================

  // held_q counts every beat in the port, from the input register to the
  // head. The RAM holds at most DEPTH beats less the ones held elsewhere, so
  // a write never finds it full and the input needs no skid buffer.
  logic               ready_q;
  logic [COUNT_W-1:0] held_q;
  logic               accept;

  assign accept = s_tvalid & ready_q;

  // The ready flop resets low and rises at the first edge after release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      held_q  <= '0;
    end else begin
      ready_q <= pop || (accept ? (held_q != ALMOST_COUNT) : (held_q != FULL_COUNT));
      case ({
        accept, pop
      })
        2'b10:   held_q <= held_q + 1'b1;
        2'b01:   held_q <= held_q - 1'b1;
        default: held_q <= held_q;
      endcase
    end
  end

  assign s_tready = ready_q;

  // ===========================================================================
  // Input register
  // ===========================================================================

  ru_src_user_t user_in;
  beat_t        beat_in;
  beat_t        in_beat_q;
  logic         in_valid_q;

  assign user_in = ru_src_user_t'(s_tuser);

  always_comb begin
    beat_in            = '0;
    beat_in.data       = s_tdata;
    beat_in.mark       = user_in.mark;
    beat_in.section_id = user_in.section_id;
    beat_in.last       = s_tlast;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_beat_q <= beat_in;
    end
  end

  // ===========================================================================
  // Beat RAM
  // ===========================================================================

  logic [ ADDR_W-1:0] write_addr_q;
  logic [ ADDR_W-1:0] read_addr_q;
  logic [COUNT_W-1:0] ram_count_q;
  logic               write;
  logic               read;
  logic [ BEAT_W-1:0] read_data;

  assign write = in_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
      ram_count_q  <= '0;
    end else begin
      if (write) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (read) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      case ({
        write, read
      })
        2'b10:   ram_count_q <= ram_count_q + 1'b1;
        2'b01:   ram_count_q <= ram_count_q - 1'b1;
        default: ram_count_q <= ram_count_q;
      endcase
    end
  end

  fhc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write),
      .wr_addr(write_addr_q),
      .wr_data(in_beat_q),
      .rd_en  (read),
      .rd_addr(read_addr_q),
      .rd_data(read_data)
  );

  // ===========================================================================
  // Prefetched head
  // ===========================================================================

  // Two registers hold the head and the beat behind it. A read is started
  // only when its data will find a free register, so the read data never has
  // to wait in the RAM's output register.
  logic        head_valid_q;
  logic        next_valid_q;
  logic        read_pending_q;
  beat_t       head_q;
  beat_t       next_q;
  beat_t       read_beat;
  logic  [1:0] held_after_pop;

  assign read_beat      = beat_t'(read_data);
  assign held_after_pop = 2'(head_valid_q) + 2'(next_valid_q) - 2'(pop) + 2'(read_pending_q);
  assign read           = (ram_count_q != '0) && (held_after_pop <= 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q   <= 1'b0;
      next_valid_q   <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read;
      if (head_valid_q && !pop) begin
        next_valid_q <= next_valid_q | read_pending_q;
      end else if (next_valid_q) begin
        next_valid_q <= read_pending_q;
      end else begin
        head_valid_q <= read_pending_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid_q && !pop) begin
      if (!next_valid_q) begin
        next_q <= read_beat;
      end
    end else if (next_valid_q) begin
      head_q <= next_q;
      next_q <= read_beat;
    end else begin
      head_q <= read_beat;
    end
  end

  assign head_valid = head_valid_q;
  assign head       = head_q;
  assign busy       = held_q != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 8 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "source FIFO depth must be a power of two, 8 or more");
  end

  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      checks_on <= 1'b1;
    end
  end

  logic [COUNT_W+1:0] stage_sum;

  assign stage_sum = (COUNT_W + 2)'(in_valid_q) + (COUNT_W + 2)'(ram_count_q)
                     + (COUNT_W + 2)'(read_pending_q) + (COUNT_W + 2)'(head_valid_q)
                     + (COUNT_W + 2)'(next_valid_q);

  a_pop_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) pop |-> head_valid_q)
  else $error("pop of an empty source head");

  a_next_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) next_valid_q |-> head_valid_q)
  else $error("second head register filled before the head");

  a_read_lands :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    read_pending_q |-> !(head_valid_q && next_valid_q && !pop))
  else $error("RAM read data with no free head register");

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) held_q <= FULL_COUNT)
  else $error("source port holds more than its depth");

  a_held_stages :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    stage_sum == (COUNT_W + 2)'(held_q))
  else $error("source port count disagrees with its stages");

  // The first edge after release raises TREADY, so the rule is checked from
  // the edge after it
  a_capacity :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    1'b1 |=> s_tready == (held_q != FULL_COUNT))
  else $error("source TREADY disagrees with the port's capacity");

  a_ram_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) write |-> ram_count_q < FULL_COUNT)
  else $error("write into a full source FIFO");

  a_ram_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) read |-> ram_count_q != '0)
  else $error("read from an empty source FIFO");

  a_ram_pointers_agree :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    (ram_count_q == '0 || ram_count_q == FULL_COUNT) |-> write_addr_q == read_addr_q)
  else $error("source FIFO pointers disagree with the count");

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    head_valid_q && !pop |=> head_valid_q && $stable(
      head_q
  ))
  else $error("source head changed without a pop");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) !$isunknown(
      {s_tready, head_valid_q, busy}
  ))
  else $error("source port control output unknown");
`endif

endmodule
