// =============================================================================
// tdbs_ram_1r1w.sv : 1R1W RAM wrapper, flops or tiled register files
// =============================================================================

// Read data appears the cycle after i_ren and is undefined in any other
// cycle. A read of the word written on the same edge returns undefined data,
// because the register file macro does not define it, and an assertion flags
// it. Arrays of up to 4,096 bits are flops. Larger arrays are tiled from the
// register file macro with the smallest cost, which is the footprint
// including the halo plus a charge per macro.
module tdbs_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // ===========================================================================
  // Macro table
  // ===========================================================================
  // Footprint is (width + 4 um) x (height + 4 um) in units of 0.01 um^2,
  // which counts the 2 um macro halo on every side. Every macro is charged
  // a further 300 um^2 for its straps and pin access, so that a few large
  // macros win over many small ones of nearly the same area.
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_CHARGE = 30000;
  localparam int unsigned NUM_MACROS = 3;

  function automatic int unsigned macro_depth(int unsigned index);
    case (index)
      0:       return 128;
      1:       return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0:       return 64;
      1:       return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_footprint(int unsigned index);
    case (index)
      0:       return 46474;
      1:       return 39552;
      default: return 20966;
    endcase
  endfunction

  function automatic int unsigned tiling_cost(int unsigned index);
    int unsigned banks;
    int unsigned slices;
    banks  = (DEPTH + macro_depth(index) - 1) / macro_depth(index);
    slices = (WIDTH + macro_width(index) - 1) / macro_width(index);
    return banks * slices * (macro_footprint(index) + MACRO_CHARGE);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best;
    best = 0;
    for (int unsigned index = 1; index < NUM_MACROS; index++) begin
      if (tiling_cost(index) < tiling_cost(best)) begin
        best = index;
      end
    end
    return best;
  endfunction

  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;

  // ===========================================================================
  // Flop array
  // ===========================================================================
  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

    // =========================================================================
    // Macro tiles
    // =========================================================================
  end else begin : g_macros
    localparam int unsigned MACRO = best_macro();
    localparam int unsigned TILE_DEPTH = macro_depth(MACRO);
    localparam int unsigned TILE_WIDTH = macro_width(MACRO);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned SLICES = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned PAD_W = SLICES * TILE_WIDTH;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [     BANK_W-1:0] wbank;
    logic [     BANK_W-1:0] rbank;
    logic [     BANK_W-1:0] rbank_r;
    logic [      PAD_W-1:0] wdata_pad;
    logic [      PAD_W-1:0] rdata_bank       [BANKS];
    logic [      PAD_W-1:0] rdata_pad;
    logic                   unused_rdata_pad;

    // address split
    if (BANKS > 1) begin : g_bank_select
      assign tile_waddr = i_waddr[TILE_ADDR_W-1:0];
      assign tile_raddr = i_raddr[TILE_ADDR_W-1:0];
      assign wbank      = i_waddr[ADDR_W-1:TILE_ADDR_W];
      assign rbank      = i_raddr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_bank
      assign tile_waddr = TILE_ADDR_W'(i_waddr);
      assign tile_raddr = TILE_ADDR_W'(i_raddr);
      assign wbank      = '0;
      assign rbank      = '0;
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        rbank_r <= rbank;
      end
    end

    assign wdata_pad = PAD_W'(i_wdata);

    // tiles
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        tdbs_ram_1r1w_tile #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_wen  (i_wen && wbank == BANK_W'(b)),
            .i_waddr(tile_waddr),
            .i_wdata(wdata_pad[s*TILE_WIDTH+:TILE_WIDTH]),
            .i_ren  (i_ren && rbank == BANK_W'(b)),
            .i_raddr(tile_raddr),
            .o_rdata(rdata_bank[b][s*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // read mux
    assign rdata_pad        = rdata_bank[rbank_r];
    assign o_rdata          = rdata_pad[WIDTH-1:0];
    assign unused_rdata_pad = ^rdata_pad;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // The wrapper has no reset, so a check starts from the second edge after
  // time zero, once the caller's enables have been reset. Verilator can see
  // an extra edge at time zero when the clock starts at a random value.
  a_no_same_word :
  assert property (@(posedge i_clk) ($time > 0 ##1 i_wen && i_ren) |-> i_waddr != i_raddr);

  if (2 ** ADDR_W != DEPTH) begin : g_range_check
    a_waddr_range :
    assert property (@(posedge i_clk) ($time > 0 ##1 i_wen) |-> i_waddr < ADDR_W'(DEPTH));

    a_raddr_range :
    assert property (@(posedge i_clk) ($time > 0 ##1 i_ren) |-> i_raddr < ADDR_W'(DEPTH));
  end
`endif

endmodule
