// =============================================================================
// tb_rfft.sv : flat-port harness around tdbs_rfft for cocotb
// =============================================================================

module tb_rfft
  import tdbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_reset,

    // context fields of every tag packed side by side
    input logic [       NUM_CTX*NS_W-1:0] i_ctx_samples,
    input logic [NUM_CTX*RFFT_STAGES-1:0] i_ctx_scale,
    input logic [            NUM_CTX-1:0] i_ctx_bank,

    input  logic             i_tbl_wr_valid,
    input  logic [      1:0] i_tbl_sel,
    input  logic             i_tbl_bank,
    input  logic [BIN_W-1:0] i_tbl_index,
    input  logic [     31:0] i_tbl_data,
    input  logic             i_refresh_valid,
    input  logic             i_refresh_bank,
    output logic             o_refresh_busy,

    input  logic              i_smp_valid,
    output logic              o_smp_ready,
    input  logic [       1:0] i_smp_kind,
    input  logic [ TAG_W-1:0] i_smp_tag,
    input  logic [LOOP_W-1:0] i_smp_loop,
    input  logic [  TX_W-1:0] i_smp_tx,
    input  logic [  RX_W-1:0] i_smp_rx,
    input  logic [  NS_W-1:0] i_smp_index,
    input  logic              i_smp_last,
    input  logic [CPLX_W-1:0] i_smp_sample,
    input  logic              i_smp_drop,

    output logic              o_bin_valid,
    input  logic              i_bin_ready,
    output logic [       1:0] o_bin_kind,
    output logic [ TAG_W-1:0] o_bin_tag,
    output logic [LOOP_W-1:0] o_bin_loop,
    output logic [  TX_W-1:0] o_bin_tx,
    output logic [  RX_W-1:0] o_bin_rx,
    output logic [ BIN_W-1:0] o_bin_bin,
    output logic              o_bin_last,
    output logic [CPLX_W-1:0] o_bin_sample,
    output logic              o_bin_drop,

    output logic             o_sat_valid,
    output logic [TAG_W-1:0] o_sat_tag,
    output logic [     15:0] o_sat_count
);

  ctx_t    [NUM_CTX-1:0] ctx;
  tbl_wr_t               tbl_wr;
  smp_t                  smp;
  rbin_t                 bin;

  always_comb begin
    for (int t = 0; t < NUM_CTX; t++) begin
      ctx[t]                = '0;
      ctx[t].valid          = 1'b1;
      ctx[t].cfg.n_samples  = i_ctx_samples[t*NS_W+:NS_W];
      ctx[t].cfg.rfft_scale = i_ctx_scale[t*RFFT_STAGES+:RFFT_STAGES];
      ctx[t].rwin_bank      = i_ctx_bank[t];
    end
  end

  assign tbl_wr.sel   = tbl_sel_e'(i_tbl_sel);
  assign tbl_wr.bank  = i_tbl_bank;
  assign tbl_wr.index = i_tbl_index;
  assign tbl_wr.data  = i_tbl_data;

  assign smp.kind     = tok_e'(i_smp_kind);
  assign smp.tag      = i_smp_tag;
  assign smp.loop     = i_smp_loop;
  assign smp.tx       = i_smp_tx;
  assign smp.rx       = i_smp_rx;
  assign smp.index    = i_smp_index;
  assign smp.last     = i_smp_last;
  assign smp.sample   = i_smp_sample;
  assign smp.drop     = i_smp_drop;

  tdbs_rfft u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ctx              (ctx),
      .i_soft_reset       (i_soft_reset),
      .i_tbl_wr_valid     (i_tbl_wr_valid),
      .i_tbl_wr           (tbl_wr),
      .i_tbl_refresh_valid(i_refresh_valid),
      .i_tbl_refresh_bank (i_refresh_bank),
      .o_tbl_refresh_busy (o_refresh_busy),
      .i_smp_valid        (i_smp_valid),
      .o_smp_ready        (o_smp_ready),
      .i_smp              (smp),
      .o_bin_valid        (o_bin_valid),
      .i_bin_ready        (i_bin_ready),
      .o_bin              (bin),
      .o_sat_valid        (o_sat_valid),
      .o_sat_tag          (o_sat_tag),
      .o_sat_count        (o_sat_count)
  );

  assign o_bin_kind   = bin.kind;
  assign o_bin_tag    = bin.tag;
  assign o_bin_loop   = bin.loop;
  assign o_bin_tx     = bin.tx;
  assign o_bin_rx     = bin.rx;
  assign o_bin_bin    = bin.bin;
  assign o_bin_last   = bin.last;
  assign o_bin_sample = bin.sample;
  assign o_bin_drop   = bin.drop;

endmodule
