// =============================================================================
// tdbs_tb_top.sv : top-level testbench wrapper for tdbs_top
// =============================================================================

module tdbs_tb_top
  import tdbs_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [     TIME_W-1:0] time_base,
    input  logic [            7:0] stall_percent,
    input  logic [           31:0] stall_seed,
    output logic [     TIME_W-1:0] time_ns,
    output logic [           63:0] cycle,
    // ADC stream
    input  logic                   s_axis_tvalid,
    output logic                   s_axis_tready,
    input  logic [ AXI_DATA_W-1:0] s_axis_tdata,
    input  logic [    TUSER_W-1:0] s_axis_tuser,
    // AXI4-Lite slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    // AXI4 master
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [   AXI_ID_W-1:0] m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic [            2:0] m_axi_awsize,
    output logic [            1:0] m_axi_awburst,
    output logic [            3:0] m_axi_awcache,
    output logic [            2:0] m_axi_awprot,
    output logic                   m_axi_awlock,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    input  logic [   AXI_ID_W-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    output logic [   AXI_ID_W-1:0] m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic [            3:0] m_axi_arcache,
    output logic [            2:0] m_axi_arprot,
    output logic                   m_axi_arlock,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready,
    input  logic [   AXI_ID_W-1:0] m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    // Interrupt
    output logic                   irq
);

  // ===========================================================================
  // Cycle counter and time base
  // ===========================================================================
  // The counter runs through reset, so logged cycles stay monotonic.
  localparam logic [63:0] TIME_STEP_NS = 64'd3;

  logic [63:0] cycle_r = '0;

  always_ff @(posedge clk) begin
    cycle_r <= cycle_r + 64'd1;
  end

  assign cycle   = cycle_r;
  assign time_ns = time_base + cycle_r * TIME_STEP_NS;

  // ===========================================================================
  // Random stalls on every AXI4 channel
  // ===========================================================================
  // A stalled channel shows valid low to its sink and ready low to its source,
  // so no transfer happens in that cycle whichever side is the model.
  localparam int NUM_CHANNELS = 5;

  logic [NUM_CHANNELS-1:0][31:0] lfsr_r;
  logic [NUM_CHANNELS-1:0]       stall;
  logic                          dut_awvalid;
  logic                          dut_wvalid;
  logic                          dut_arvalid;
  logic                          dut_bready;
  logic                          dut_rready;

  function automatic logic [31:0] xorshift(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (cycle_r < 64'd2) begin
        lfsr_r[c] <= (stall_seed ^ (32'h9E37_79B9 * 32'(c + 1))) | 32'd1;
      end else begin
        lfsr_r[c] <= xorshift(lfsr_r[c]);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      stall[c] = (32'(lfsr_r[c][15:0]) * 32'd100) < (32'(stall_percent) << 16);
    end
  end

  assign m_axi_awvalid = dut_awvalid & ~stall[0];
  assign m_axi_wvalid  = dut_wvalid & ~stall[1];
  assign m_axi_arvalid = dut_arvalid & ~stall[2];
  assign m_axi_bready  = dut_bready & ~stall[3];
  assign m_axi_rready  = dut_rready & ~stall[4];

  // ===========================================================================
  // Device under test
  // ===========================================================================
  tdbs_top u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_time_ns        (time_ns),
      .i_s_axis_tvalid  (s_axis_tvalid),
      .o_s_axis_tready  (s_axis_tready),
      .i_s_axis_tdata   (s_axis_tdata),
      .i_s_axis_tuser   (s_axis_tuser),
      .i_s_axil_awvalid (s_axil_awvalid),
      .o_s_axil_awready (s_axil_awready),
      .i_s_axil_awaddr  (s_axil_awaddr),
      .i_s_axil_awprot  (s_axil_awprot),
      .i_s_axil_wvalid  (s_axil_wvalid),
      .o_s_axil_wready  (s_axil_wready),
      .i_s_axil_wdata   (s_axil_wdata),
      .i_s_axil_wstrb   (s_axil_wstrb),
      .o_s_axil_bvalid  (s_axil_bvalid),
      .i_s_axil_bready  (s_axil_bready),
      .o_s_axil_bresp   (s_axil_bresp),
      .i_s_axil_arvalid (s_axil_arvalid),
      .o_s_axil_arready (s_axil_arready),
      .i_s_axil_araddr  (s_axil_araddr),
      .i_s_axil_arprot  (s_axil_arprot),
      .o_s_axil_rvalid  (s_axil_rvalid),
      .i_s_axil_rready  (s_axil_rready),
      .o_s_axil_rdata   (s_axil_rdata),
      .o_s_axil_rresp   (s_axil_rresp),
      .o_m_axi_awvalid  (dut_awvalid),
      .i_m_axi_awready  (m_axi_awready & ~stall[0]),
      .o_m_axi_awid     (m_axi_awid),
      .o_m_axi_awaddr   (m_axi_awaddr),
      .o_m_axi_awlen    (m_axi_awlen),
      .o_m_axi_awsize   (m_axi_awsize),
      .o_m_axi_awburst  (m_axi_awburst),
      .o_m_axi_awcache  (m_axi_awcache),
      .o_m_axi_awprot   (m_axi_awprot),
      .o_m_axi_awlock   (m_axi_awlock),
      .o_m_axi_wvalid   (dut_wvalid),
      .i_m_axi_wready   (m_axi_wready & ~stall[1]),
      .o_m_axi_wdata    (m_axi_wdata),
      .o_m_axi_wstrb    (m_axi_wstrb),
      .o_m_axi_wlast    (m_axi_wlast),
      .i_m_axi_bvalid   (m_axi_bvalid & ~stall[3]),
      .o_m_axi_bready   (dut_bready),
      .i_m_axi_bid      (m_axi_bid),
      .i_m_axi_bresp    (m_axi_bresp),
      .o_m_axi_arvalid  (dut_arvalid),
      .i_m_axi_arready  (m_axi_arready & ~stall[2]),
      .o_m_axi_arid     (m_axi_arid),
      .o_m_axi_araddr   (m_axi_araddr),
      .o_m_axi_arlen    (m_axi_arlen),
      .o_m_axi_arsize   (m_axi_arsize),
      .o_m_axi_arburst  (m_axi_arburst),
      .o_m_axi_arcache  (m_axi_arcache),
      .o_m_axi_arprot   (m_axi_arprot),
      .o_m_axi_arlock   (m_axi_arlock),
      .i_m_axi_rvalid   (m_axi_rvalid & ~stall[4]),
      .o_m_axi_rready   (dut_rready),
      .i_m_axi_rid      (m_axi_rid),
      .i_m_axi_rdata    (m_axi_rdata),
      .i_m_axi_rresp    (m_axi_rresp),
      .i_m_axi_rlast    (m_axi_rlast),
      .o_irq            (irq)
  );

endmodule
