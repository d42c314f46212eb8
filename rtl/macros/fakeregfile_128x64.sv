// =============================================================================
// fakeregfile_128x64.sv : behavioural model of the ASAP7 1R1W register file macro
// =============================================================================

// Read data is X after an idle read cycle, and also when the same word is
// written on the same edge, because the liberty view defines neither.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem_r[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (mem_r[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem_r[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
