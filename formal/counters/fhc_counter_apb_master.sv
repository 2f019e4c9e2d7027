// =============================================================================
// fhc_counter_apb_master.sv : APB master starting accesses on request
// =============================================================================

module fhc_counter_apb_master #(
    parameter logic [3:0][11:0] ADDRESSES = '0
) (
    input logic clk,
    input logic rst_n,

    input logic        start,
    input logic        write,
    input logic [ 1:0] pick,
    input logic [31:0] wdata,
    input logic [ 3:0] strb,

    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    input  logic        pready
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psel    <= 1'b0;
      penable <= 1'b0;
      pwrite  <= 1'b0;
      paddr   <= '0;
      pwdata  <= '0;
      pstrb   <= '0;
    end else if (!psel) begin
      if (start) begin
        psel   <= 1'b1;
        pwrite <= write;
        paddr  <= ADDRESSES[pick];
        pwdata <= wdata;
        pstrb  <= write ? strb : '0;
      end
    end else if (!penable) begin
      penable <= 1'b1;
    end else if (pready) begin
      psel    <= 1'b0;
      penable <= 1'b0;
    end
  end

endmodule
