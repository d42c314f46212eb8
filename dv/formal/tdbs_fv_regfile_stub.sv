// =============================================================================
// tdbs_fv_regfile_stub.sv : data-free register file macros for control proofs
// =============================================================================

// Control proofs never look at read data, so the macros keep no contents.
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
  assign rdata_out = '0;
  logic unused;
  assign unused = ^{rclk, ren_in, raddr_in, wclk, wen_in, waddr_in, wdata_in, wmask_in};
endmodule
