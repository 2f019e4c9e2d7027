// =============================================================================
// fhc_egress_fifo.sv : egress beat FIFO and AXI4-Stream master
// =============================================================================

module fhc_egress_fifo
  import fhc_pkg::*;
#(
    parameter fhc_cfg_t    CFG       = FHC_CFG_DEFAULT,
    parameter int unsigned BUS_BYTES = EGRESS_BYTES,
    parameter int unsigned COUNT_W   = KEEP_COUNT_W,
    parameter int unsigned LEVEL_W   = FIFO_LEVEL_W
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Beats from the packer
    input  logic                   wr_valid,
    input  logic [8*BUS_BYTES-1:0] wr_data,
    input  logic [    COUNT_W-1:0] wr_count,
    input  logic                   wr_last,
    output logic [    LEVEL_W-1:0] level,

    // Egress
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [8*BUS_BYTES-1:0] m_axis_tdata,
    output logic [  BUS_BYTES-1:0] m_axis_tkeep,
    output logic                   m_axis_tlast,

    output logic busy
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned DEPTH = CFG.egress_fifo_depth;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned DATA_W = 8 * BUS_BYTES;
  localparam int unsigned ENTRY_W = DATA_W + COUNT_W + 1;

  typedef struct packed {
    logic               last;
    logic [COUNT_W-1:0] count;
    logic [DATA_W-1:0]  data;
  } entry_t;

  typedef struct packed {
    logic                 last;
    logic [BUS_BYTES-1:0] keep;
    logic [DATA_W-1:0]    data;
  } beat_t;

  function automatic logic [BUS_BYTES-1:0] keep_of(input logic [COUNT_W-1:0] count);
    logic [BUS_BYTES-1:0] keep;
    for (int b = 0; b < BUS_BYTES; b++) begin
      keep[b] = 32'(count) > b;
    end
    return keep;
  endfunction

  // ===========================================================================
  // Pointers and level
  // ===========================================================================

  logic   [ADDR_W-1:0] wr_ptr_q;
  logic   [ADDR_W-1:0] rd_ptr_q;
  logic                rd_en;
  logic                inflight_q;
  entry_t              wr_entry;
  entry_t              rd_entry;

  function automatic logic [ADDR_W-1:0] next_ptr(input logic [ADDR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level    <= '0;
    end else begin
      if (wr_valid) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (rd_en) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      level <= level + LEVEL_W'(wr_valid) - LEVEL_W'(rd_en);
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  assign wr_entry = '{last: wr_last, count: wr_count, data: wr_data};

  fhc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_valid),
      .wr_addr(wr_ptr_q),
      .wr_data(wr_entry),
      .rd_en  (rd_en),
      .rd_addr(rd_ptr_q),
      .rd_data(rd_entry)
  );

  // ===========================================================================
  // Output register and skid
  // ===========================================================================

  // A read is issued only when the output register and skid can hold its
  // data in the next cycle even if TREADY stays low.
  logic skid_valid_q;
  beat_t skid_q;
  beat_t ram_beat;
  logic take;
  logic out_free;
  logic [1:0] held;

  assign take     = m_axis_tvalid & m_axis_tready;
  assign out_free = ~m_axis_tvalid | m_axis_tready;
  assign held     = 2'(m_axis_tvalid) + 2'(skid_valid_q) + 2'(inflight_q) - 2'(take);
  assign rd_en    = (level != '0) && (held <= 2'd1);

  assign ram_beat = '{last: rd_entry.last, keep: keep_of(rd_entry.count), data: rd_entry.data};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q    <= 1'b0;
      m_axis_tvalid <= 1'b0;
      skid_valid_q  <= 1'b0;
    end else begin
      inflight_q <= rd_en;
      if (out_free) begin
        m_axis_tvalid <= skid_valid_q | inflight_q;
        skid_valid_q  <= skid_valid_q & inflight_q;
      end else if (inflight_q) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  beat_t out_next;
  logic  out_load;

  assign out_load = out_free & (skid_valid_q | inflight_q);
  assign out_next = skid_valid_q ? skid_q : ram_beat;

  logic [   DATA_W-1:0] out_data_q;
  logic [BUS_BYTES-1:0] out_keep_q;
  logic                 out_last_q;

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_data_q <= out_next.data;
    end
    if (inflight_q && (skid_valid_q || !out_free)) begin
      skid_q <= ram_beat;
    end
  end

  // TKEEP and TLAST are reset so that they are known from reset on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_keep_q <= '0;
      out_last_q <= 1'b0;
    end else if (out_load) begin
      out_keep_q <= out_next.keep;
      out_last_q <= out_next.last;
    end
  end

  assign m_axis_tdata = out_data_q;
  assign m_axis_tkeep = out_keep_q;
  assign m_axis_tlast = out_last_q;

  assign busy = (level != '0) | inflight_q | m_axis_tvalid | skid_valid_q;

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

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    wr_valid |-> 32'(level) < DEPTH)
  else $error("egress FIFO overflow");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) rd_en |-> level != '0)
  else $error("egress FIFO underflow");

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on) 32'(level) <= DEPTH)
  else $error("egress FIFO level out of range");

  a_skid_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    inflight_q && skid_valid_q |-> out_free)
  else $error("egress skid register overflow");

  a_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ))
  else $error("egress beat changed under backpressure");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    m_axis_tvalid |-> m_axis_tkeep[0] && ((m_axis_tkeep & (m_axis_tkeep + 1'b1)) == '0))
  else $error("egress TKEEP not contiguous from byte 0");

  a_partial_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on)
    wr_valid |-> wr_count != '0 && 32'(wr_count) <= BUS_BYTES)
  else $error("egress beat with no bytes or too many");
`endif

endmodule
