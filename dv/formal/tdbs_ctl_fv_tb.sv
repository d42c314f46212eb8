// =============================================================================
// tdbs_ctl_fv_tb.sv : random simulation of the ctl formal harness
// =============================================================================

module tdbs_ctl_fv_tb
  import tdbs_pkg::*;
#(
    parameter int CYCLES     = 200000,
    parameter int SEED       = 1,
    parameter bit BOUNDED    = 1'b0,
    parameter bit DATA_ERR   = 1'b1,
    parameter bit RING_ERR   = 1'b1,
    parameter bit SOFT       = 1'b1,
    parameter int WAIT       = 2,
    parameter int START_GAP  = 0,
    parameter int LIVE_BOUND = 64
);

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              host_go;
  logic [       3:0] host_sel;
  logic [      31:0] host_data;
  logic              start_req;
  logic              end_req;
  logic              overflow_req;
  logic              missing_req;
  logic              cube_req;
  logic [ TAG_W-1:0] cube_tag;
  logic              claim_req;
  logic [ TAG_W-1:0] claim_tag;
  logic [       1:0] claim_code;
  logic              rd_req;
  logic              p1_req;
  logic              ego_req;
  logic              p2_req;
  logic              grid_req;
  logic              out_req;
  logic              idle_req;
  logic [       4:0] err_req;
  logic              rec_ready_req;
  logic              rec_done_req;
  logic [       2:0] refresh_req;
  logic              watch_req;
  logic [TIME_W-1:0] time_ns;

  tdbs_ctl_fv #(
      .WAIT      (WAIT),
      .BOUNDED   (BOUNDED),
      .DATA_ERR  (DATA_ERR),
      .RING_ERR  (RING_ERR),
      .SOFT      (SOFT),
      .START_GAP (START_GAP),
      .LIVE_BOUND(LIVE_BOUND)
  ) u_fv (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_host_go      (host_go),
      .i_host_sel     (host_sel),
      .i_host_data    (host_data),
      .i_start_req    (start_req),
      .i_end_req      (end_req),
      .i_overflow_req (overflow_req),
      .i_missing_req  (missing_req),
      .i_cube_req     (cube_req),
      .i_cube_tag     (cube_tag),
      .i_claim_req    (claim_req),
      .i_claim_tag    (claim_tag),
      .i_claim_code   (claim_code),
      .i_rd_req       (rd_req),
      .i_p1_req       (p1_req),
      .i_ego_req      (ego_req),
      .i_p2_req       (p2_req),
      .i_grid_req     (grid_req),
      .i_out_req      (out_req),
      .i_idle_req     (idle_req),
      .i_err_req      (err_req),
      .i_rec_ready_req(rec_ready_req),
      .i_rec_done_req (rec_done_req),
      .i_refresh_req  (refresh_req),
      .i_watch_req    (watch_req),
      .i_time_ns      (time_ns)
  );

  always #1 clk = !clk;

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic logic chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Staged values are mostly legal so that frames get through
  function automatic logic [31:0] host_value(input logic [3:0] sel);
    logic [31:0] value;
    value = $urandom;
    unique case (sel)
      4'd0: begin
        value    = 32'h1;
        value[1] = chance(30);
        value[2] = chance(1) && chance(20);
        value[3] = chance(30);
        value[0] = chance(90);
      end
      4'd1: value = $urandom % 6;
      4'd3:
      if (chance(80))
        value = {
          2'd0, 2'(1 + $urandom % 3), 3'd0, 9'(32 + $urandom % 225), 6'd0, 10'(128 + $urandom % 385)
        };
      4'd4: value = chance(50) ? 32'(4 + $urandom % 40) : 32'h0040_0000;
      4'd5: if (chance(80)) value[7:0] = '0;
      4'd6: if (chance(80)) value = 32'(16 + $urandom % 100);
      4'd7: if (chance(80)) value = 32'(1 + $urandom % 24);
      4'd11: if (chance(80)) value[6:0] = '0;
      4'd12: if (chance(80)) value[31:16] = 16'(value[31:16] % 16'h8001);
      default: ;
    endcase
    return value;
  endfunction

  // A ring that is not set up is set up first, with frames disabled
  logic [1:0] setup_step = '0;

  always @(negedge clk) begin
    logic        go;
    logic [ 3:0] sel;
    logic [31:0] data;
    go   = chance(12);
    sel  = 4'($urandom);
    data = host_value(sel);
    if (sel == 4'd1) begin
      data = chance(85) ? 32'(1 + $urandom % (u_fv.host_owned + 1)) : 32'($urandom % 8);
    end
    // A ring error, or frames queued on an empty ring, wait for a soft reset
    if (SOFT && !u_fv.soft_active && chance(
            5
        ) && (u_fv.u_ctl.ring_error ||
              ((u_fv.size_r == '0) && (u_fv.u_ctl.queue_live || (u_fv.u_ctl.live_count != '0))))
            ) begin
      go   = 1'b1;
      sel  = 4'd0;
      data = 32'h5;
    end
    if ((u_fv.size_r == '0) && !u_fv.soft_active && !BOUNDED && !u_fv.u_ctl.queue_live &&
        (u_fv.u_ctl.live_count == '0)) begin
      go = 1'b1;
      unique case (setup_step)
        2'd0: begin
          sel  = 4'd2;
          data = 32'(1 + $urandom % 4);
        end
        2'd1: begin
          sel  = 4'd0;
          data = 32'h8;
        end
        2'd2: begin
          sel  = 4'd0;
          data = 32'h1;
        end
        // A misaligned ring base would refuse every setup, and with chirps
        // no longer queueing frames before the ring, nothing else ends it
        default: begin
          sel  = 4'd11;
          data = 32'h0;
        end
      endcase
    end
    host_go       <= go;
    host_sel      <= sel;
    host_data     <= data;

    start_req     <= chance(4);
    end_req       <= chance(8);
    overflow_req  <= chance(1);
    missing_req   <= chance(10);
    cube_req      <= chance(30);
    cube_tag      <= TAG_W'($urandom);
    claim_req     <= chance(30);
    claim_tag     <= TAG_W'($urandom);
    claim_code    <= chance(5) ? 2'd1 : (chance(1) ? 2'd2 : 2'd0);
    rd_req        <= chance(25);
    p1_req        <= chance(25);
    ego_req       <= chance(25);
    p2_req        <= chance(25);
    grid_req      <= chance(25);
    out_req       <= chance(25);
    idle_req      <= chance(30);
    err_req       <= {chance(1), chance(1), chance(1), chance(1), chance(1)};
    rec_ready_req <= chance(50);
    rec_done_req  <= chance(30);
    refresh_req   <= {chance(25), chance(25), chance(25)};
    watch_req     <= chance(50);
    time_ns       <= time_ns + 64'd3;
  end

  always @(posedge clk) begin
    if (u_fv.bvalid) setup_step <= (u_fv.size_r == '0) ? setup_step + 2'd1 : 2'd0;
  end

  // ===========================================================================
  // Activity counts
  // ===========================================================================
  int starts = 0;
  int claims = 0;
  int returns = 0;
  int applies = 0;
  int setups = 0;
  int soft_clears = 0;
  int table_writes = 0;
  int watched = 0;
  int max_age = 0;

  always @(posedge clk) begin
    if (u_fv.checking) begin
      starts <= starts + int'(u_fv.frame_start);
      claims <= claims + int'(u_fv.claim_now);
      returns <= returns + int'(u_fv.ret_ok);
      applies <= applies + int'(u_fv.applied);
      setups <= setups + int'(u_fv.setup_ok);
      soft_clears <= soft_clears + int'(u_fv.soft_clear);
      table_writes <= table_writes + int'(u_fv.tbl_wr_valid);
      watched      <= watched + int'(u_fv.watch_r && u_fv.rec_valid && (u_fv.rec.seq == u_fv.watch_seq_r));
      if (u_fv.watch_r && (int'(u_fv.watch_age_r) > max_age)) max_age <= int'(u_fv.watch_age_r);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    time_ns = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display(
        "starts %0d claims %0d returns %0d applies %0d setups %0d soft %0d tables %0d watched %0d age %0d",
        starts, claims, returns, applies, setups, soft_clears, table_writes, watched, max_age);
    if (returns < 100 || claims < 100 || applies < 20 || table_writes < 20 || (BOUNDED && watched < 20)) begin
      $fatal(1, "stimulus too weak to exercise the properties");
    end
    if (!BOUNDED && (setups < 5 || (SOFT && soft_clears < 2))) begin
      $fatal(1, "stimulus reached too few ring setups or soft resets");
    end
    $display("PASS");
    $finish;
  end

endmodule
