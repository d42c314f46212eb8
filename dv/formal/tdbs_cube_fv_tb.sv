// =============================================================================
// tdbs_cube_fv_tb.sv : random simulation of the cube formal harness
// =============================================================================

module tdbs_cube_fv_tb
  import tdbs_pkg::*;
#(
    parameter int FRAMES = 6,
    parameter int SEED   = 1
);

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic                     start_req;
  logic [              1:0] ntx;
  logic [MAX_PAIRS/8*3-1:0] written;
  logic                     flush_req;
  logic                     ar_ready;
  logic                     r_go;
  logic [              3:0] r_slot;
  logic                     col_ready;

  tdbs_cube_fv u_fv (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_start_req(start_req),
      .i_ntx      (ntx),
      .i_written  (written),
      .i_flush_req(flush_req),
      .i_ar_ready (ar_ready),
      .i_r_go     (r_go),
      .i_r_slot   (r_slot),
      .i_col_ready(col_ready)
  );

  always #1 clk = !clk;

  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  // The memory picks among outstanding IDs at random, so bursts interleave
  always @(negedge clk) begin
    logic [3:0] pick;
    start_req <= chance(20);
    ntx       <= 2'($urandom);
    for (int i = 0; i < $bits(written); i++) written[i] <= chance(85);
    flush_req <= chance(1) && chance(3);
    ar_ready  <= chance(70);
    r_go      <= chance(80);
    pick = 4'($urandom);
    for (int k = 0; k < 16; k++) begin
      if (!u_fv.out_r[pick]) pick = pick + 4'd1;
    end
    r_slot    <= pick;
    col_ready <= chance(75);
  end

  // ===========================================================================
  // Activity counts
  // ===========================================================================
  int frames = 0;
  int flushes = 0;
  int reuses = 0;
  int samples = 0;
  int max_out = 0;

  always @(posedge clk) begin
    if (u_fv.checking) begin
      frames  <= frames + int'(u_fv.done_valid && !u_fv.flush_r);
      flushes <= flushes + int'(u_fv.flush_r && u_fv.rd_idle);
      reuses  <= reuses + int'(u_fv.rob_alloc && u_fv.done_r[u_fv.alloc_slot]);
      samples <= samples + int'(u_fv.col_take);
      if ($countones(u_fv.out_r) > max_out) max_out <= $countones(u_fv.out_r);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (frames < FRAMES) begin
      @(posedge clk);
      if ($time > 4000000) $fatal(1, "frames stopped completing");
    end
    $display("frames %0d flushes %0d slot reuses %0d samples %0d most outstanding %0d", frames,
             flushes, reuses, samples, max_out);
    if (reuses < 100 || samples < 10000 || max_out < 8) begin
      $fatal(1, "stimulus too weak to exercise the properties");
    end
    $display("PASS");
    $finish;
  end

endmodule
