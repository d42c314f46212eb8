// =============================================================================
// tdbs_ram_1r1w_tile.sv : one ASAP7 1R1W register file macro
// =============================================================================

module tdbs_ram_1r1w_tile #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // Full-word writes only
  localparam logic [WIDTH-1:0] WRITE_MASK = '1;

  if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_ren),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wclk     (i_clk),
        .wen_in   (i_wen),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (WRITE_MASK)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_ren),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wclk     (i_clk),
        .wen_in   (i_wen),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (WRITE_MASK)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .ren_in   (i_ren),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wclk     (i_clk),
        .wen_in   (i_wen),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (WRITE_MASK)
    );
  end else begin : g_no_macro
    $error("tdbs_ram_1r1w_tile: no register file macro of this size");
  end

endmodule
