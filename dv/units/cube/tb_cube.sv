// =============================================================================
// tb_cube.sv : flat-port harness around tdbs_cube for cocotb
// =============================================================================

module tb_cube
  import tdbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // contexts, one field of every tag packed side by side
    input logic [      NUM_CTX*NL_W-1:0] i_ctx_loops,
    input logic [     NUM_CTX*NTX_W-1:0] i_ctx_ntx,
    input logic [      NUM_CTX*NS_W-1:0] i_ctx_samples,
    input logic [   NUM_CTX*LOG2N_W-1:0] i_ctx_log2_nr,
    input logic [   NUM_CTX*LOG2N_W-1:0] i_ctx_log2_nd,
    input logic [           NUM_CTX-1:0] i_ctx_buf,
    input logic [NUM_CTX*AXI_ADDR_W-1:0] i_ctx_base0,
    input logic [NUM_CTX*AXI_ADDR_W-1:0] i_ctx_base1,

    // {soft_reset, flush, start_tag, start, col_ready, ar_ready, w_ready, aw_ready, b_resp, b_valid}
    input logic [11:0] i_control,

    // {valid, sample, drop, last, bin, rx, tx, loop, tag, kind}
    input logic [59:0] i_bin_word,

    // {valid, err, last, slot, data}
    input logic [134:0] i_r_word,

    // {rd_idle, rd_done, cube_done, col_valid, ar_valid, w_valid, aw_valid, bin_ready}
    output logic [7:0] o_status,

    output logic [AXI_ADDR_W-1:0] o_aw_addr,
    output logic [BEAT_LEN_W-1:0] o_aw_len,
    output logic [AXI_DATA_W-1:0] o_w_data,
    output logic [AXI_STRB_W-1:0] o_w_strb,
    output logic                  o_w_last,
    output logic [     TAG_W-1:0] o_cube_done_tag,
    output logic                  o_cube_done_err,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,
    output logic [BEAT_LEN_W-1:0] o_ar_len,
    output logic [           3:0] o_ar_slot,
    output logic [     TAG_W-1:0] o_rd_done_tag,
    output logic                  o_rd_done_err,

    // {tag, col, loop, rsub, ch, first, last, lane1, lane0}
    output logic [87:0] o_col_word
);

  logic soft_reset;
  logic p1_flush;
  logic [TAG_W-1:0] p1_start_tag;
  logic p1_start_valid;
  logic col_ready;
  logic ar_ready;
  logic w_ready;
  logic aw_ready;
  logic [1:0] b_resp;
  logic b_valid;
  logic bin_valid;
  logic bin_ready;
  logic r_valid;
  logic aw_valid;
  logic w_valid;
  logic ar_valid;
  logic col_valid;
  logic cube_done_valid;
  logic rd_done_valid;
  logic rd_idle;

  assign {soft_reset, p1_flush, p1_start_tag, p1_start_valid, col_ready, ar_ready, w_ready,
          aw_ready, b_resp, b_valid} = i_control;
  assign bin_valid = i_bin_word[59];
  assign r_valid = i_r_word[134];
  assign o_status = {
    rd_idle, rd_done_valid, cube_done_valid, col_valid, ar_valid, w_valid, aw_valid, bin_ready
  };

  ctx_t     [NUM_CTX-1:0] ctx;
  rbin_t                  bin;
  dma_aw_t                aw;
  dma_w_t                 w;
  dma_ar_t                ar;
  dma_r_t                 r;
  col_smp_t               col;

  for (genvar i = 0; i < NUM_CTX; i++) begin : g_ctx
    always_comb begin
      ctx[i]                = '0;
      ctx[i].valid          = 1'b1;
      ctx[i].cfg.n_samples  = i_ctx_samples[i*NS_W+:NS_W];
      ctx[i].cfg.n_loops    = i_ctx_loops[i*NL_W+:NL_W];
      ctx[i].cfg.n_tx       = i_ctx_ntx[i*NTX_W+:NTX_W];
      ctx[i].cfg.cube_base0 = i_ctx_base0[i*AXI_ADDR_W+:AXI_ADDR_W];
      ctx[i].cfg.cube_base1 = i_ctx_base1[i*AXI_ADDR_W+:AXI_ADDR_W];
      ctx[i].log2_nr        = i_ctx_log2_nr[i*LOG2N_W+:LOG2N_W];
      ctx[i].log2_nd        = i_ctx_log2_nd[i*LOG2N_W+:LOG2N_W];
      ctx[i].cube_buf       = i_ctx_buf[i];
    end
  end

  always_comb begin
    bin.kind   = tok_e'(i_bin_word[1:0]);
    bin.tag    = i_bin_word[3:2];
    bin.loop   = i_bin_word[11:4];
    bin.tx     = i_bin_word[13:12];
    bin.rx     = i_bin_word[15:14];
    bin.bin    = i_bin_word[24:16];
    bin.last   = i_bin_word[25];
    bin.drop   = i_bin_word[26];
    bin.sample = i_bin_word[58:27];

    r.data     = i_r_word[127:0];
    r.slot     = i_r_word[131:128];
    r.last     = i_r_word[132];
    r.err      = i_r_word[133];
  end

  assign o_aw_addr = aw.addr;
  assign o_aw_len = aw.len;
  assign o_w_data = w.data;
  assign o_w_strb = w.strb;
  assign o_w_last = w.last;
  assign o_ar_addr = ar.addr;
  assign o_ar_len = ar.len;
  assign o_ar_slot = ar.slot;
  assign o_col_word = {
    col.tag, col.col, col.loop, col.rsub, col.ch, col.first, col.last, col.lane[1], col.lane[0]
  };

  tdbs_cube u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx            (ctx),
      .i_soft_reset     (soft_reset),
      .i_bin_valid      (bin_valid),
      .o_bin_ready      (bin_ready),
      .i_bin            (bin),
      .o_wr_aw_valid    (aw_valid),
      .i_wr_aw_ready    (aw_ready),
      .o_wr_aw          (aw),
      .o_wr_w_valid     (w_valid),
      .i_wr_w_ready     (w_ready),
      .o_wr_w           (w),
      .i_wr_b_valid     (b_valid),
      .i_wr_b_resp      (b_resp),
      .o_cube_done_valid(cube_done_valid),
      .o_cube_done_tag  (o_cube_done_tag),
      .o_cube_done_err  (o_cube_done_err),
      .i_p1_start_valid (p1_start_valid),
      .i_p1_start_tag   (p1_start_tag),
      .i_p1_flush       (p1_flush),
      .o_rd_ar_valid    (ar_valid),
      .i_rd_ar_ready    (ar_ready),
      .o_rd_ar          (ar),
      .i_rd_r_valid     (r_valid),
      .i_rd_r           (r),
      .o_col_valid      (col_valid),
      .i_col_ready      (col_ready),
      .o_col            (col),
      .o_rd_done_valid  (rd_done_valid),
      .o_rd_done_tag    (o_rd_done_tag),
      .o_rd_done_err    (o_rd_done_err),
      .o_rd_idle        (rd_idle)
  );

endmodule
