// =============================================================================
// fhc_ru_port_props.sv : formal harness for one uplink source port
// =============================================================================

module fhc_ru_port_props
  import fhc_ru_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 8
) (
    input logic clk,

    // Source beats and pops
    input logic                  s_tvalid,
    input logic [SRC_USER_W-1:0] s_tuser,
    input logic                  s_tlast,
    input logic                  pop
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // verilog_format: off
  localparam int unsigned INSIDE_W = $clog2(FIFO_DEPTH + 1);
  // verilog_format: on

  // Sample data plays no part in the FIFO's control, so the beat carries one
  // data bit
  typedef struct packed {
    logic                    data;
    logic                    mark;
    logic [SECTION_ID_W-1:0] section_id;
    logic                    last;
  } beat_t;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic rst_n = 1'b0;
  logic settled_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_n     <= 1'b1;
    settled_q <= rst_n;
  end

  // ===========================================================================
  // Source port
  // ===========================================================================

  logic  s_tready;
  logic  head_valid;
  beat_t head;
  logic  busy;

  fhc_ru_ul_port #(
      .DEPTH (FIFO_DEPTH),
      .beat_t(beat_t)
  ) u_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_tvalid  (s_tvalid),
      .s_tready  (s_tready),
      .s_tdata   ('0),
      .s_tuser   (s_tuser),
      .s_tlast   (s_tlast),
      .head_valid(head_valid),
      .head      (head),
      .pop       (pop),
      .busy      (busy)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  // The aligner pops only a head beat, which the aligner proofs show
  always_comb begin
    assume (!pop || head_valid);
  end

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  // Beats accepted and not yet popped, wherever they are held
  logic                accept;
  logic [INSIDE_W-1:0] inside_q;

  assign accept = s_tvalid && s_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inside_q <= '0;
    end else begin
      inside_q <= inside_q + INSIDE_W'(accept) - INSIDE_W'(pop);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_ram_room :
  assert property (@(posedge clk) !rst_n || !u_port.write || 32'(u_port.ram_count_q) < FIFO_DEPTH);

  a_ram_filled :
  assert property (@(posedge clk) !rst_n || !u_port.read || u_port.ram_count_q != '0);

  a_port_hold :
  assert property (@(posedge clk) !rst_n || 32'(inside_q) <= FIFO_DEPTH);

  // TREADY rises at the first edge after release and then follows the count
  a_ready_rule :
  assert property (@(posedge clk) !settled_q || s_tready == (32'(inside_q) < FIFO_DEPTH));

  a_head_valid :
  assert property (@(posedge clk) !rst_n || !head_valid || inside_q != '0);

  // ===========================================================================
  // Covers
  // ===========================================================================

  c_full :
  cover property (@(posedge clk) rst_n && 32'(inside_q) == FIFO_DEPTH && s_tvalid && !s_tready);

  // A pop from a full port is followed by an accept in the next cycle
  logic full_pop_q = 1'b0;

  always_ff @(posedge clk) begin
    full_pop_q <= rst_n && 32'(inside_q) == FIFO_DEPTH && pop;
  end

  c_full_refill :
  cover property (@(posedge clk) rst_n && full_pop_q && accept);

  c_ram_deepest_write :
  cover property (@(posedge clk) rst_n && 32'(u_port.ram_count_q) == FIFO_DEPTH - 3 && u_port.write
                  && !u_port.read);

endmodule
